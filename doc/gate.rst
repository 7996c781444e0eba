Gate-level test
===============

``make gate`` synthesizes the whole design in the layout configuration
(``CZF_LAYOUT``: two cores, ``Z_MAX`` 64) to a netlist of Yosys generic gates
and runs two checks on it. The first starts the netlist from X in Icarus and
checks that the control outputs are known once reset is released. The second
runs the transmit-to-receive case ``e2e_layout_z64`` of the top-level
testbench on the netlist with Verilator, against the C++ reference model. The
target runs outside CI.

Netlist
-------

``dv/gate/synth.tcl`` reads ``rtl/czf.f`` with ``read_slang`` and keeps the
hierarchy, so the two cores share one synthesized module. The netlist is not
mapped to ASAP7, because a flat mapped netlist of the whole layout
configuration does not fit this machine or simulate in reasonable time.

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
     - ``build/gate/synth/netlist.v``, plain Verilog, with the cell counts in
       ``cells.txt``

The flow is shorter than the synthesis in ``make synth``, because its
``opt`` and ``abc`` steps take hours on the encoder and the receive framer and
a simulation netlist needs no area optimization. The wrapper's local
parameter ``ADDR_W`` is removed from the black-box instances, because Icarus
refuses to override a local parameter.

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
is low.

Transmit to receive
-------------------

The top-level testbench is built a second time in ``build/gate/top_tb/`` with
the netlist and the RAM wrapper model in place of ``rtl/czf.f``, with the same
Verilator options as the layout build (``--x-initial unique``, random
power-up values). The bound simulation twins of the formal properties are
left out, because they refer to signals inside the units that the netlist
does not keep. ``GATE_CASES`` lists the cases that run (``e2e_layout_z64`` by
default). That case loads a profile with Z = 64, runs 8 superframes through
the transmit side and the line model at 3.8 dB and checks the transmit line,
the decoded payload and the statistics against the model.

Unit netlists in the RTL top
----------------------------

``make gate-units`` is a smaller variant for a machine that cannot build or
simulate the whole netlist. The units in ``GATE_UNITS`` are synthesized one at
a time with the same script and replace their RTL in the layout top, and the
rest of the design stays RTL. By default these are ``czf_reset_sync``,
``czf_regs``, ``czf_profile``, ``czf_dispatch`` and ``czf_output``, which
cover the APB side, the profile table and loader, the codeword dispatch and
the in-order release. The cores, the transmit side and the receive framer
stay RTL. Each of them is too large to synthesize here outside a shared run.

The netlists have no parameters, so the overrides of ``CFG`` and the type
parameters in ``czf_top`` are waived with ``-Wno-PINNOTFOUND``. Each unit is
synthesized with the defaults of the layout configuration, which are the
values ``czf_top`` passes. ``dv/gate/expand_list.py`` writes the RTL file
list without the replaced units' own files and fails when one of them is not
in the list.

Running
-------

You run the whole test from the repository root:

.. code-block:: sh

   make gate

``make gate-synth``, ``make gate-reset`` and ``make gate-top`` run the steps
one at a time. The synthesis and the netlist build each need several GB, and
``GATE_WRAP`` sets a command placed in front of both (for example a lock
shared with other large jobs).
