Layout
======

``make pnr`` lays out parts of the design in the layout configuration (two
cores, ``Z_MAX`` 64) with the stock OpenROAD flow on ASAP7, one unit at a time,
and then checks the flow's reports. It runs outside CI. You need the flow
installed in ``$FLOW_HOME``, and each layout writes its results, reports and
logs under ``build/pnr/``, with the flow's output in ``build/pnr/<unit>.log``.
A single unit is laid out with ``make pnr-<unit>``, and ``make pnr`` lays out
every unit in ``PNR_UNITS`` and ends with the check.

Flow settings
-------------

Every layout uses the same ``syn/pnr/config.mk`` and ``syn/pnr/czf.sdc``, and
the unit is chosen with ``CZF_UNIT``.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang``, with ``CZF_LAYOUT`` defined
   * - Synthesis
     - ``SYNTH_ARGS = -noabc`` (the flow's own mapped ``abc`` still runs), no
       adder map file
   * - Corners
     - ``WC`` (SS, 0.63 V, 100 C) for the flow, ``WC`` and ``BC`` (FF, 0.77 V,
       25 C) for every timing report
   * - Floorplan
     - 40% core utilization, square core, 2 um margin, placement density 0.60,
       except ``czf_qsn_stage``, ``czf_funnel_stage`` and ``czf_output_half``
       at 25% and 0.45
   * - Timing repair
     - The flow's own, with its default buffer limit and no setup margin, and
       a hold margin of 40 ps in ``czf_core_ctrl`` from its second attempt on
   * - Macros
     - ``fakeregfile_128x64`` with a halo of 2 um, empty GDS allowed
   * - Clock
     - ``clk`` at 1875 ps
   * - Ports
     - Input and output delays of 400 ps (maximum) and 50 ps (minimum) on every
       port except ``clk``, including ``rst_n``, against the virtual clock
       ``port_clk`` (1875 ps, 230 ps source latency)

The constraints have no timing exception. The reset is timed like any other
input, so the recovery and removal checks of the asynchronous resets are part
of the slacks below.

The port delays stand for the registers on the far side of each port. In a
chip those registers sit behind a clock tree like the one of the unit, so the
virtual clock ``port_clk`` carries a source latency of 230 ps, the insertion
delay that the flow's clock tree gave ``czf_core_ctrl`` at ``WC``. The same
figure is used for every layout and both corners. With the delays counted from
the ideal clock instead, every input that ends in a flop needed a chain of
about ten hold buffers after clock tree synthesis (about a fifth of the cells
of ``czf_qsn_stage`` and ``czf_core_ctrl``), and every output path lost the
insertion delay from its 1475 ps.

The clock ``clk`` stays ideal until clock tree synthesis, while ``port_clk``
has its latency from the start. The slacks of the floorplan and placement
steps therefore count an input path 230 ps short and an output path 230 ps
long, and show hold violations of about 140 ps at the outputs that the clock
tree removes. Only the slacks from clock tree synthesis on compare with the
final ones.

The clock tree of ``czf_core_ctrl`` from its first attempt with ``port_clk``
(``make pnr-czf_core_ctrl``) has the insertion delays below at the flops'
clock pins, for a rising edge. The figures after clock tree synthesis were
read from ``4_cts.odb`` with the placement parasitics, using
``report_clock_latency``. The final figures come from the extracted
parasitics, and ``syn/pnr/corners.tcl`` now keeps them for every layout in
``6_czf_latency_WC.rpt`` and ``6_czf_latency_BC.rpt``.

.. list-table::
   :header-rows: 1

   * - Step
     - Corner
     - Shortest
     - Longest
     - Skew
   * - Clock tree synthesis
     - ``WC``
     - 217.0 ps
     - 276.0 ps
     - 59.0 ps
   * - Clock tree synthesis
     - ``BC``
     - 140.6 ps
     - 191.5 ps
     - 50.9 ps
   * - Final
     - ``WC``
     - 174.0 ps
     - 213.9 ps
     - 39.9 ps
   * - Final
     - ``BC``
     - 102.7 ps
     - 131.4 ps
     - 28.6 ps

At ``BC`` the virtual clock is therefore 40 to 90 ps later than the unit's own
flops at clock tree synthesis, and 100 to 130 ps later in the routed layout.
This tightens hold at the outputs and eases it at the inputs, and the worst
hold paths at ``BC`` run to output ports.

RAM macros
----------

A store behind ``czf_ram_1r1w`` with more than 4,096 bits is too large for the
flow as flops. In a unit that needs macros the layout reads
``syn/pnr/czf_ram_1r1w.sv`` in place of the RTL wrapper. It tiles such a store
with ``fakeregfile_128x64`` macros (one write and one read port, 128 words of
64 bits), in banks of 128 words and columns of 64 bits, and keeps smaller stores
in flops. The read data comes straight from the macro through the bank select,
and a write-through store forwards the write data from a register of its own.

The macro has a LEF and a Liberty view only, so ``syn/pnr/fakeregfile_128x64.sv``
is the simulation model. It takes both enables as active high, returns the old
word when a row is read and written in the same cycle, and holds its read data
between reads. ``make pnr-ram-check`` runs the layout wrapper with this model
against the RTL wrapper for 20,000 cycles of mixed reads and writes on four
shapes (512 x 15, 9 x 652 with write-through, 300 x 100 with write-through and
8 x 64 in flops) and fails on any difference in the read data.

Checks
------

After the final report of each layout the flow runs ``syn/pnr/corners.tcl``,
which writes the worst setup and hold slack of each corner with the extracted
parasitics, the number of signal nets that have two or more pins and no wire,
and the number of macros to ``6_czf_corners.rpt``. It also keeps the worst setup
and hold path and the clock insertion delay of each corner beside it. ``syn/pnr/check.py`` then reads that
file, the router's violation count from ``5_2_route.json`` and the cell count
from ``6_report.json``. It fails a unit on any of these:

* an unrouted net,
* a violation left by the detailed router,
* a negative setup or hold slack at ``WC`` or ``BC``,
* a report or a figure that is missing or cannot be parsed.

Units
-----

The whole top is far past the 40,000 cells that one layout may have, so the
layouts go unit by unit. The cell counts at the layout size come from
``make synth`` (see Synthesis and timing, Layout cell counts). A layout of
60,000 cells needs about 18 GB of memory, which the build machines cannot give
beside their other jobs, so a layout here is kept to about 30,000 cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the layout size
     - Layout
   * - ``czf_regs``
     - 9,149
     - Whole (``make pnr-czf_regs``)
   * - ``czf_profile``
     - 173,351 with its four 512 x 15 profile tables in flops (30,720 of its
       32,622 flops), and 17,720 cells with the tables in 16 macros (the
       synthesis step of ``make pnr-czf_profile``)
     - Whole with macros (``make pnr-czf_profile``)
   * - ``czf_core`` (one core)
     - 368,971 of logic outside the stores, 26,030 for the stage A slice and
       27,083 for the core control (the synthesis steps of
       ``make pnr-czf_qsn_stage`` and ``make pnr-czf_core_ctrl``)
     - One lane of stage A, the QSN at ``Z_MAX`` 64 between registers
       (``make pnr-czf_qsn_stage``), and ``czf_core_ctrl`` whole
       (``make pnr-czf_core_ctrl``)
   * - ``czf_output``
     - 41,036, and 42,513 in the synthesis step of ``make pnr-czf_output``,
       33,301 with 128-bit lines (the synthesis step of
       ``make pnr-czf_output_half``)
     - Whole at half the line width (``make pnr-czf_output_half``)
   * - ``czf_dispatch``
     - 245,748, and 38,080 for one lane funnel between registers (the
       synthesis step of ``make pnr-czf_funnel_stage``)
     - One lane funnel, 512 LLRs in and 64 out (``make pnr-czf_funnel_stage``)
   * - ``czf_rx_framer``
     - 379,374
     - None
   * - ``czf_tx``
     - Not measured
     - None

``czf_qsn_stage`` (``syn/pnr/czf_qsn_stage.sv``) registers the header ``z``,
the rotation and the APP word in front of ``czf_qsn`` and the rotated word
behind it, as ``czf_core_dp`` does around each of its eight rotators.
``czf_funnel_stage`` (``syn/pnr/czf_funnel_stage.sv``) puts one
``czf_rx_funnel`` between a two-beat window register and a register for the
lane's block, as ``czf_dispatch`` does for each of its eight lanes. Its window
is shifted in one LLR per cycle, because under the earlier port constraints
every input that ended in a flop needed hold buffers. The funnel itself has no
flops, so 2,889 of its cells are the registers of the slice.

``czf_output`` has no submodule other than its FIFO, and its pipeline (read
group assembly, trim, accumulator and FIFO) cannot be cut between registers
without copying its RTL. Its widths come from the configuration instead. The
read group and the accumulator follow the line width (``LINE_W``), and the
assembly of the lane words follows ``Z_MAX`` and the lane count. With a
wrapper that was not kept, run once with one thread, halving ``Z_MAX`` gave
36,434 cells and halving the line width 30,073, against 42,513 for the whole
unit. ``czf_output_half`` (``syn/pnr/czf_output_half.sv``)
therefore lays out ``czf_output`` from its own RTL with 128-bit lines and the
other settings of the layout configuration. Its registers stay where the
unit has them: the result and the read data go into registers, and the beats
leave from the FIFO. The package's ``LINE_COUNT_W`` and ``LINE_OFFSET_W``
stay those of 256-bit lines, so the cut keeps the sideband of the full unit
and takes the payload tail modulo 256. It stands for the layout of the unit
and is not a working 128-bit output unit. The cell counts above come from the
synthesis step of the flow, which is the ORFS ``synth`` target with the
``DESIGN_CONFIG`` and ``CZF_UNIT`` of the make target. The count of that step
is not exactly repeatable: the kept wrapper, with the same logic as the
throwaway one, came out at 33,301 cells in a run with two threads.

Results
-------

Slacks are in picoseconds, from the extracted parasitics of the final layout
with propagated clocks. The cell count is the flow's count of standard cells
after the final report, buffers and tap cells included. The layouts of
``czf_regs``, ``czf_profile`` and ``czf_qsn_stage`` ran under the earlier port
constraints, with the port delays counted from the ideal clock and no virtual
clock. They have not been run again with ``port_clk``, so their slacks at the
ports and the hold buffers of ``czf_qsn_stage`` belong to those constraints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Configuration
     - Cells
     - Macros
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router DRC
     - Result
     - Target
   * - ``czf_regs``
     - Whole, layout configuration, earlier port constraints
     - 12,794 (9,686 after synthesis)
     - 0
     - 260.5
     - 37.4
     - 691.2
     - 26.0
     - 0
     - Pass, every net routed
     - ``make pnr-czf_regs``
   * - ``czf_profile``
     - Whole, layout configuration, 16 macros, earlier port constraints
     - 24,074 (17,720 after synthesis, macros included)
     - 16
     - 20.7
     - 74.4
     - 560.7
     - 33.2
     - 0
     - Pass, every net routed
     - ``make pnr-czf_profile``
   * - ``czf_qsn_stage``
     - One lane of stage A at ``Z_MAX`` 64, 25% utilization, earlier port
       constraints
     - 31,756 (26,030 after synthesis)
     - 0
     - 402.6
     - 81.4
     - 1,109.9
     - 38.9
     - 0
     - Pass, every net routed
     - ``make pnr-czf_qsn_stage``
   * - ``czf_core_ctrl``
     - Whole, layout configuration, first attempt with ``port_clk``
     - 30,751 (27,083 after synthesis)
     - 0
     - 30.7
     - 54.8
     - 559.8
     - -10.4
     - 0
     - Fail, hold at ``BC`` on 37 outputs, every net routed
     - ``make pnr-czf_core_ctrl``
   * - ``czf_output_half``
     - ``czf_output`` with 128-bit lines, otherwise the layout configuration,
       25% utilization
     - 33,301 after synthesis, not laid out
     - 0
     - 
     - 
     - 
     - 
     - 
     - Not run, queued for a layout slot
     - ``make pnr-czf_output_half``
   * - ``czf_funnel_stage``
     - One lane funnel of the dispatcher
     - 38,080 after synthesis, not laid out
     - 0
     - 
     - 
     - 
     - 
     - 
     - Not run
     - ``make pnr-czf_funnel_stage``

The worst setup path of ``czf_regs`` at ``WC`` runs from ``paddr[3]`` to
``prdata[14]``, through the read decode between the two port delays. Its worst
hold path at ``BC`` runs from ``pwdata[9]`` to a ``ctrl`` register, and the
reset's worst removal check at ``BC`` has 33.6 ps.
The detailed router took four iterations (2,504, 171, 72 and 0 violations) and
96 minutes on a machine shared with other jobs.

Both runs of ``czf_profile`` used the earlier port constraints. The first run of
``czf_profile`` was stopped after detailed placement with
23,730 standard cells besides its 16 macros. The second run went on through
clock tree synthesis and global routing without an error, so that stop did not
come back and the layout passed. Its figures before detailed routing are below
in picoseconds, as the flow reports them over both corners.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Detailed placement (ideal clocks)
     - 23,107
     - 155.6
     - 22.9
   * - Clock tree synthesis
     - 24,074
     - 10.9
     - -15.4
   * - Global routing, after the flow's repair
     - 24,074
     - 26.9
     - 27.6

The hold repair of clock tree synthesis starts from 2,507 violating endpoints,
the worst a reset removal check at -285.0 ps, and leaves one of -15.4 ps at
``u_switch.pending_valid[1]``. With the parasitics of global routing no hold
violation is left, and the flow's repair resizes five cells on the
``prof_rsp`` outputs, which had up to -32.8 ps of setup slack there.
The detailed router took seven iterations (6,003, 768, 552, 17, 4, 4 and 0
violations) and 88 minutes on a machine shared with other jobs. The worst setup
path of the final layout at ``WC`` runs from ``prof_req[42]`` to
``prof_rsp[27]`` between the two port delays, and the worst hold path at ``BC``
runs from ``u_switch.first_read`` to ``u_switch.tag_first``.

Stage A slice
~~~~~~~~~~~~~

Both runs of ``czf_qsn_stage`` used the earlier port constraints, so its hold
buffers below come from inputs counted against the ideal clock. The first run
of ``czf_qsn_stage`` used the shared floorplan (40% and 0.60) and
was stopped after the first iteration of the detailed router with 15,021
violations left. The second run uses 25% utilization and a placement density
of 0.45. Its figures before detailed routing are below, as the flow reports
them over both corners.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Floorplan (ideal clocks)
     - 26,030
     - 1,146.3
     - 32.6
   * - Detailed placement (ideal clocks)
     - 26,482
     - 514.6
     - 53.5
   * - Clock tree synthesis
     - 31,755
     - 510.5
     - 0.0
   * - Global routing, after the flow's repair
     - 31,756
     - 413.4
     - 29.2

The hold repair of clock tree synthesis starts from 525 violating endpoints,
the inputs of the APP register with up to -226.7 ps, and clears them with
5,124 buffers. Global routing ends without overflow, at 23.7% of the routing
resources, and its repair finds no setup or hold violation.
The detailed router took ten iterations (13,282, 3,065, 2,530, 91, 9, 8, 6,
5, 5 and 0 violations) and 2 hours 39 minutes on a machine shared with other
jobs, and its memory peaked at 11.9 GB. The worst setup path of the final
layout at ``WC`` runs from ``shift_a[0]`` to ``data_out[371]`` through the
rotator, and the worst hold path at ``BC`` runs from the input port
``data_in[410]`` to ``source_a[410]``.

Core control
~~~~~~~~~~~~

Two earlier runs of ``czf_core_ctrl`` used the earlier port constraints. The
first stopped in clock tree synthesis, when its hold repair reached the flow's
limit of 6,146 buffers with -75.8 ps left (``RSZ-0060``). It had started from
1,820 violating endpoints, mostly the row registers (``layer_word``,
``layer_shift``, ``layer_edge``) behind their input ports. The second raised
the buffer limit to half the instance count and repaired setup to a margin of
20 ps. Its hold repair added 7,193 buffers, and it ended global routing at
37,922 cells with +11.7 ps of setup and +17.6 ps of hold slack. It was not
taken on to detailed routing.

The third run is the first with ``port_clk`` and uses the flow's own repair.
Its figures are below, as the flow reports them over both corners. The slacks
of the first two steps count the port paths with an ideal ``clk`` (see Flow
settings).

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Floorplan (ideal clocks)
     - 28,673
     - 184.2
     - -143.6
   * - Detailed placement (ideal clocks)
     - 30,553
     - 39.7
     - -121.3
   * - Clock tree synthesis
     - 30,752
     - 5.4
     - 16.6
   * - Global routing, after the flow's repair
     - 30,751
     - 4.0
     - 16.0
   * - Final, extracted parasitics
     - 30,751
     - 30.7
     - -10.4

Clock tree synthesis adds 109 clock buffers, and its repair finds no setup or
hold violation, so no hold buffer is added. The unit ends clock tree synthesis
with 7,159 cells fewer than the second run and at 43% utilization instead of
50%. Global routing ends without overflow, at 18.5% of the routing resources.
Its repair starts from three setup violations at the ``issue_rotation``
outputs, the worst -24.3 ps, and clears them by removing one buffer and sizing
up two cells. The worst setup path is then the path from the input ``z[0]`` to
the output ``issue_rotation[33]`` at ``WC``, which has no flop and takes
1071 ps of the 1075 ps that the two port delays leave. The ``z`` input feeds
the rotation of every slot in every lane, and its input buffer, an inverter and
two placement buffers take about 430 ps of that. The worst hold path runs from ``unload_desc[2]`` to its output
port at ``BC``, with 16.0 ps.

The detailed router took seven iterations (8,818, 991, 768, 12, 1, 1 and 0
violations) and 59 minutes, and its memory peaked at 9.1 GB. The whole run
took 81 minutes on a machine shared with other jobs. The final layout passes
every check except hold at ``BC``, which it misses by up to 10.4 ps at 37
output ports, the worst ``unload_desc[3]``. These outputs come from a flop
through an inverter and an output buffer, about 60 ps at ``BC``. With the
extracted parasitics the clock tree reaches the flops after 102.7 to 131.4 ps
at ``BC`` and 174.0 to 213.9 ps at ``WC`` (rising edge), 40 to 60 ps sooner
than the placement estimate at clock tree synthesis. The minimum output delay
against the 230 ps of ``port_clk`` needs the data at the port at 180 ps, so a
flop clocked at 109 ps with a 60 ps path misses by 10 ps. The flow repairs
hold only in clock tree synthesis and global routing, where these outputs had
16 ps or more. At ``BC`` 158 endpoints of the final layout have less than
30 ps of hold slack, 136 of them output ports. The worst setup path at ``WC``
runs from the input ``changed_word[9]`` to the output ``c_write[7]`` with
30.7 ps, and the worst setup slack at ``BC`` is 559.8 ps.

The second attempt repairs hold to a margin of 40 ps in clock tree synthesis
and global routing (``HOLD_SLACK_MARGIN``, set for this unit in
``syn/pnr/config.mk``), which covers the 27 ps that the outputs lost after
global routing. It starts from the placement of the first attempt, and its
figures so far are below.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Clock tree synthesis
     - 30,983
     - 5.4
     - 40.0
   * - Global routing, after the flow's repair
     - 31,101
     - 4.0
     - 39.9

The hold repair of clock tree synthesis adds 231 buffers for 197 endpoints
below the margin, and that of global routing 119 buffers for 85 more. Global
routing again ends without overflow, at 18.5% of the routing resources, and
its setup repair is the same as in the first attempt. The layout slot for this
attempt came free at 05:40 UTC, and its detailed routing was still running
when this was written, so it has no final figures and no check result yet.

Known limits
------------

* ``czf_core_ctrl`` misses hold at ``BC`` by 10.4 ps on its first attempt with
  ``port_clk`` and is left out of ``PNR_UNITS``. Its second attempt, with a
  hold margin of 40 ps, ended global routing with +4.0 ps of setup and
  +39.9 ps of hold slack and was in detailed routing when this was written
  (see Core control).
* ``port_clk`` carries 230 ps of source latency at both corners, the insertion
  delay of ``czf_core_ctrl`` at ``WC`` as clock tree synthesis estimates it.
  The routed clock tree of that unit is faster (103 to 131 ps at ``BC``), so at
  ``BC`` the output hold checks are about 100 ps stricter, and the input hold
  checks about 100 ps looser, than a clock tree of the same kind on the far
  side would make them.
* The layouts of ``czf_regs``, ``czf_profile`` and ``czf_qsn_stage`` ran under
  the earlier port constraints and have not been run again with ``port_clk``.
* ``czf_output`` (42,513 cells after the flow's synthesis) is past the size
  of a layout here. Its cut ``czf_output_half`` (128-bit lines, 33,301 cells
  after synthesis) has not been laid out. It is queued behind the second
  attempt of ``czf_core_ctrl`` in the same layout slot.
* ``czf_funnel_stage`` is set up but has not been laid out, and no layout
  covers ``czf_tx`` or ``czf_rx_framer``.
* The FF libraries of the platform carry XOR and XNOR timing arcs that the SS
  libraries lack, and OpenSTA warns about them (``STA-1111``) when it links the
  two corners. The slacks at ``BC`` are taken as the flow reports them.
