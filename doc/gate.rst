Gate-level test
===============

``make gate`` synthesizes the whole design in the layout configuration
(``CZF_LAYOUT``: two cores, ``Z_MAX`` 64) to a netlist of Yosys generic gates
and runs two checks on it. The first starts the netlist from X in Icarus and
checks that the control outputs are known once reset is released. The second
runs the transmit-to-receive case ``e2e_layout_z64`` of the top-level
testbench on the netlist with Verilator, against the C++ reference model.
``make gate-units`` runs the same cases with netlists of single units placed
in the RTL top, for a machine that cannot build the whole netlist. Both
targets run outside CI.

Netlist
-------

``dv/gate/synth.tcl`` reads ``rtl/czf.f`` with ``read_slang`` and keeps the
hierarchy. The frontend gives every instance its own module, so the two cores
are synthesized twice. The netlist is not mapped to ASAP7, because a flat
mapped netlist of the whole layout configuration does not fit this machine or
simulate in reasonable time.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - ``read_slang`` with ``CZF_LAYOUT`` and ``SYNTHESIS`` defined,
       ``--keep-hierarchy``
   * - RAM wrapper
     - ``czf_ram_1r1w`` is a black box in the netlist and its behavioural
       model is simulated with it, as a RAM macro would be in a real build
   * - Logic
     - ``proc``, ``wreduce``, ``alumacc``, ``memory``, ``techmap`` to Yosys
       gates (``$_AND_``, ``$_MUX_`` and the like), ``abc`` with
       ``strash; map``
   * - Flops
     - Kept as word-level Yosys flop cells, written as one process per
       register
   * - Output
     - ``netlist.v`` (plain Verilog) and the cell counts in ``cells.txt``

The flow is shorter than the synthesis of ``make synth``, because the ``opt``
and ``abc`` steps of that flow take hours on the encoder and the receive
framer, and a simulation netlist needs no area optimization. The script fails
when a word-level cell other than a flop is left.

Two steps differ from a usual Yosys run. The ``hierarchy`` pass is left out,
because the frontend declares the RAM black box once with the ports of the
first wrapper shape it meets, and the pass would cut the ports of every other
instance to that shape. The make rule fails if the log shows a resized port.
The wrapper's local parameter ``ADDR_W`` is removed from the black-box
instances, because Icarus refuses to override a local parameter.

Reset check
-----------

``dv/gate/gate_reset_tb.v`` holds ``rst_n`` low for 8 cycles from an
all-X start, releases it and idles the block for 1,000 cycles with every
stream input idle, ``m_axis_pay_tready`` and ``m_axis_txc_tready`` high and
no APB access. It checks the outputs below on every cycle after the release.
It then reads ``ID`` and ``STATUS`` and compares them with the values of the
interface specification (``0x435A4601`` and ``0x00060098``, the layout
configuration after reset).

.. list-table::
   :header-rows: 1

   * - Output
     - Check
   * - ``pready``, ``pslverr``, ``irq``
     - Never X or Z after the release
   * - ``s_axis_llr_tready``, ``s_axis_txp_tready``
     - Never X or Z after the release, and ``s_axis_llr_tready`` rises
       within the 1,000 cycles
   * - ``m_axis_pay_tvalid``, ``m_axis_pay_tlast``, ``m_axis_txc_tvalid``
     - Never X or Z after the release
   * - ``prdata``
     - Known and as specified for the two reads, which must complete with
       ``pslverr`` low

Data outputs (``m_axis_pay_tdata``, ``m_axis_txc_tdata``) and the ``tuser``
fields are not checked, because they carry no meaning while their ``tvalid``
is low. The check needs the whole netlist, because Icarus cannot read the
RTL.

Transmit to receive
-------------------

The top-level testbench is built a second time in ``build/gate/top_tb/`` with
the netlist and the RAM wrapper model in place of ``rtl/czf.f``, with the
Verilator options of the layout build (``--x-initial unique``, random
power-up values). The bound simulation twins of the formal properties are
left out, because they refer to signals inside the units that the netlist
does not keep. The generated code is compiled at ``-O0``, because at ``-O1``
it takes far longer to compile than the cases take to run. ``GATE_CASES``
lists the cases that run (``e2e_layout_z64`` by default). That case loads a
profile with Z = 64, runs 8 superframes through the transmit side and the
line model at 3.8 dB and checks the transmit line, the decoded payload and
the statistics against the model.

Unit netlists in the RTL top
----------------------------

``make gate-units`` synthesizes the units in ``GATE_UNITS`` one at a time with
the same script and places their netlists in the layout top, and the rest of
the design stays RTL.

.. list-table::
   :header-rows: 1

   * - Area
     - Units as netlists
     - Units left in RTL
   * - Registers and profiles
     - ``czf_reset_sync``, ``czf_regs``, ``czf_profile``
     -
   * - Transmit
     - ``czf_tx_framer``, ``czf_tx_gearbox``
     - ``czf_encoder``, ``czf_tx_short_encoder``, ``czf_tx``
   * - Receive
     - ``czf_rx_align``, ``czf_rx_check``, ``czf_dispatch``, ``czf_output``
     - ``czf_hunt``, ``czf_rx_framer``
   * - Cores
     - ``czf_core_ctrl``, ``czf_cnu``
     - ``czf_qsn``, ``czf_core_sched``, ``czf_core_dp``, ``czf_core_unload``,
       ``czf_core_check``, ``czf_core``

``czf_encoder`` and ``czf_hunt`` stay RTL because of their size (484,469 and
251,439 cells in the discarded whole netlist). ``czf_qsn`` has more than one
parameter set in the design, and it cannot be listed, because every instance
of a listed module is replaced. The other units left in RTL have not been
tried as netlists.

The netlists have no parameters, so the overrides of ``CFG`` and the type
parameters are waived with ``-Wno-PINNOTFOUND``. Each unit is synthesized
with its defaults in the layout configuration, so a unit can only be listed
where its parent passes those defaults. ``dv/gate/expand_list.py`` writes the RTL file list without
the replaced units' own files and fails when one of them is not in the list.

``make gate-units`` also runs ``dv/gate/gate_regs_reset_tb.v`` in Icarus
(``make gate-units-reset``). It connects the netlists of ``czf_reset_sync``,
``czf_regs`` and ``czf_profile`` as ``czf_top`` does, ties the transmit,
receive and core inputs to idle (both cores idle with a free input buffer,
no held side, the receive side off) and runs the reset sequence of the
reset check from an all-X start. It checks ``pready``, ``pslverr`` and
``irq`` on every cycle after the release and reads ``ID`` and ``STATUS``. The
stream outputs are not part of this check, because their units stay RTL.

Running
-------

You run the whole test from the repository root:

.. code-block:: sh

   make gate

``make gate-synth``, ``make gate-reset`` and ``make gate-top`` run the steps
one at a time, and ``make gate-units`` runs the unit variant. The synthesis,
the Icarus run and the netlist build each need several GB, and ``GATE_WRAP``
sets a command placed in front of each of them (for example a lock shared
with other large jobs). The outputs are placed in ``build/gate/``.

Results
-------

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Requirement
   * - Whole netlist (``make gate-synth``)
     - Not produced. The run with the ``hierarchy`` pass ended after 2,668 s
       with 1,906,384 cells, but the RAM black-box ports were cut and the
       netlist was discarded. The next run was stopped by the machine's
       out-of-memory handler after about 30 minutes, in ``abc`` on
       ``czf_encoder`` (Yosys 7.4 GB, ABC 6 GB)
     - Netlist written
   * - Reset check (``make gate-reset``)
     - Not run, because there is no whole netlist
     - Control outputs known after reset
   * - ``e2e_layout_z64`` on the whole netlist (``make gate-top``)
     - Not run, because there is no whole netlist
     - Pass against the model
   * - ``e2e_layout_z64`` with eleven unit netlists (``make gate-units``)
     - Pass, 4,373 cycles, 9 superframes, 48 codewords
     - Pass against the model
   * - APB reset check of the register and profile netlists
       (``make gate-units-reset``)
     - Pass, 1,026 cycles checked, ``ID`` and ``STATUS`` as specified
     - Control outputs known after reset
   * - Every layout case (9) with the same build, run directly
       (``build/gate/units_tb/Vtop +verilator+rand+reset+2``)
     - 9 passed, 0 failed, 343 s
     - Pass against the model

The unit netlists of ``make gate-units`` hold 465,840 cells in all, counting
every Yosys gate and every word-level flop as one cell. The largest are
``czf_dispatch`` (175,572), ``czf_tx_gearbox`` (90,590) and ``czf_cnu``
(55,259). The Verilator build of the layout top with them took 646 s on the
shared machine (398 s of it in Verilator, which peaked at 3.4 GB).

Known issues
------------

* The whole netlist has not been produced on this machine, so the reset
  check and the whole-netlist run of ``e2e_layout_z64`` have not run. The
  reset state of the stream outputs (``tready``, ``tvalid``, ``tlast``) has
  not been checked at gate level. The
  synthesis needs at least 13 GB at its peak, and it shares the machine
  with other large jobs.
* ``make gate-units`` covers eleven units. The encoders, the hunt, the
  receive framer, the transmit top and most of each core run as RTL.
* Only the port widths of the first five units (``czf_reset_sync`` to
  ``czf_output``) were checked against the RTL top with a Verilator lint
  run, which showed no width warning at ``czf_top``. The lint run of the
  eleven-unit set was stopped for lack of memory.
* The whole-design reset bench was run only against a behavioural stand-in
  for ``czf_top``, to check that it reports an X on a control output.
