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
       at 25% and 0.45, and ``czf_output`` at 30% and 0.45
   * - Timing repair
     - The flow's own, with its default buffer limit and no setup or hold
       margin
   * - Macros
     - ``fakeregfile_128x64`` with a halo of 2 um, empty GDS allowed
   * - Clock
     - ``clk`` at 1875 ps
   * - Ports
     - Input and output delays of 400 ps (maximum) and 50 ps (minimum) on every
       port except ``clk``, including ``rst_n``, against ``clk`` with the clock
       pin of the unit's first flop in name order as reference pin

The constraints have no timing exception. The reset is timed like any other
input, so the recovery and removal checks of the asynchronous resets are part
of the slacks below.

The port delays stand for the registers on the far side of each port, which in
a chip sit behind a clock tree like the one of the unit. They are therefore
counted from the clock arrival at one flop of the unit (``-reference_pin`` of
``set_input_delay`` and ``set_output_delay``). Before clock tree synthesis that
arrival is the ideal clock, so the slacks of the floorplan and placement steps
count the ports like every other path. From clock tree synthesis on it is the
insertion delay of that flop at each corner, so the far side of every port
sees the tree of its own corner. ``syn/pnr/czf.sdc`` picks the flop when the
flow reads the constraints after synthesis, and the flow writes the pin into
the SDC of every later step (``1_synth.sdc`` to ``6_final.sdc`` in
``build/pnr/results/asap7/<unit>/base/``). The RAM macros are not flops to
OpenSTA, so a unit whose clock pins were all on macros would count its ports
from the clock port, as a unit without flops does. Every unit laid out here
has flops.

The reference is one sink of the tree, so a port check against another flop
is stricter or looser than its budget by the difference of their insertion
delays, which is at most the skew of the tree. An input that feeds a flop
clocked later than the reference loses that difference from its 50 ps of
hold, and an output driven from such a flop gains it. The far side is also
taken to have a tree as fast as the unit's own, which for a small unit is
faster than that of a large neighbour would be. The trees of the units laid
out with these constraints are below, from ``6_czf_latency_WC.rpt`` and
``6_czf_latency_BC.rpt`` (rising edge, extracted parasitics), which
``syn/pnr/corners.tcl`` keeps for every layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - WC shortest
     - WC longest
     - BC shortest
     - BC longest
   * - ``czf_reset_sync``
     - 44.4 ps
     - 47.1 ps
     - 22.2 ps
     - 23.2 ps
   * - ``czf_tx_short_plan``
     - 112.0 ps
     - 124.8 ps
     - 57.2 ps
     - 64.8 ps
   * - ``czf_rx_check``
     - 101.6 ps
     - 121.8 ps
     - 49.9 ps
     - 56.9 ps
   * - ``czf_rx_align``
     - 129.1 ps
     - 186.2 ps
     - 74.7 ps
     - 121.8 ps
   * - ``czf_hunt_group``
     - 123.0 ps
     - 145.1 ps
     - 70.0 ps
     - 86.6 ps
   * - ``czf_cnu_stage``
     - 148.2 ps
     - 182.0 ps
     - 83.7 ps
     - 103.4 ps
   * - ``czf_core_reduced_shell``
     - 141.0 ps
     - 171.1 ps
     - 78.8 ps
     - 97.0 ps
   * - ``czf_regs``
     - 149.5 ps
     - 172.9 ps
     - 83.8 ps
     - 98.4 ps
   * - ``czf_profile``
     - 191.0 ps
     - 270.9 ps
     - 112.5 ps
     - 169.0 ps

RAM macros
----------

A store behind ``czf_ram_1r1w`` with more than 4,096 bits is too large for the
flow as flops. In a unit that needs macros the layout reads
``syn/pnr/czf_ram_1r1w.sv`` in place of the RTL wrapper. It tiles such a store
with ``fakeregfile_128x64`` macros (one write and one read port, 128 words of
64 bits), in banks of 128 words and columns of 64 bits, and keeps smaller stores
in flops. A unit can lower that limit with ``CZF_RAM_FLOP_BITS_<unit>`` in
``syn/pnr/config.mk``, which the flow passes to the wrapper as the define
``CZF_RAM_FLOP_BITS_MAX``. Only ``czf_core_reduced`` sets it, to 0, so that
every one of its stores is in macros. The read data comes straight from the
macro through the bank select, and a write-through store forwards the write
data from a register of its own.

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
     - 368,971 of logic outside the stores, 26,030 for the stage A slice,
       27,083 for the core control and 69,357 for the check-node unit between
       registers (the synthesis steps of ``make pnr-czf_qsn_stage``,
       ``make pnr-czf_core_ctrl`` and ``make pnr-czf_cnu_stage``, the last with
       all 64 rows). In the reduced configuration the whole core has 57,836,
       or 31,744 with every store in macros, and the core without its
       datapath 9,760 (the synthesis steps of ``make pnr-czf_core_reduced``
       and ``make pnr-czf_core_reduced_shell``).
     - One lane of stage A, the QSN at ``Z_MAX`` 64 between registers
       (``make pnr-czf_qsn_stage``), ``czf_core_ctrl`` whole
       (``make pnr-czf_core_ctrl``), 8 rows of the check-node unit between
       registers (``make pnr-czf_cnu_stage``, 9,210 cells), the reduced
       core without its datapath (``make pnr-czf_core_reduced_shell``), and
       the whole reduced core with its stores in macros
       (``make pnr-czf_core_reduced``, stopped in clock tree synthesis in
       both runs)
   * - ``czf_output``
     - 41,036, and 43,776 in the synthesis step of ``make pnr-czf_output``
       (42,513 in an earlier run of that step), 33,301 with 128-bit lines (the
       synthesis step of ``make pnr-czf_output_half``)
     - Whole (``make pnr-czf_output``) and whole at half the line width
       (``make pnr-czf_output_half``), both set up and not laid out
   * - ``czf_dispatch``
     - 245,748, 38,080 for one lane funnel between registers and 23,759
       without its lane funnels (the synthesis steps of
       ``make pnr-czf_funnel_stage`` and ``make pnr-czf_dispatch_shell``)
     - One lane funnel, 512 LLRs in and 64 out (``make pnr-czf_funnel_stage``),
       and the dispatcher without its lane funnels
       (``make pnr-czf_dispatch_shell``)
   * - ``czf_rx_framer``
     - 379,374, and 51,209 without its correlators, late check and delivery
       stage (the synthesis step of ``make pnr-czf_rx_framer_pipeline``)
     - None
   * - ``czf_tx``
     - 3,618 for the short plan, over 30,000 for each other transmit module
       (see Transmit side)
     - ``czf_tx_short_plan`` whole (``make pnr-czf_tx_short_plan``)

``czf_qsn_stage`` (``syn/pnr/czf_qsn_stage.sv``) registers the header ``z``,
the rotation and the APP word in front of ``czf_qsn`` and the rotated word
behind it, as ``czf_core_dp`` does around each of its eight rotators.
``czf_funnel_stage`` (``syn/pnr/czf_funnel_stage.sv``) puts one
``czf_rx_funnel`` between a two-beat window register and a register for the
lane's block, as ``czf_dispatch`` does for each of its eight lanes. Its window
is shifted in one LLR per cycle, because with the port delays counted from the
ideal clock every input that ended in a flop needed hold buffers. The funnel itself has no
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

``czf_output`` is also set up for a layout of the whole unit, although at
43,776 cells it is well past the 30,000 cells that a layout is kept to here.
Its read group assembly, trim and accumulator are wide shifters like the
rotator of ``czf_qsn_stage``, and its cell area after synthesis (5,173 um2,
27% of it in flops) is 1.8 times that slice's. It keeps the slice's placement
density of 0.45, which sets the pin density that the detailed router meets,
and takes 30% utilization instead of 25%, so that its die is about 1.5 times
the slice's and not 1.8 times, to hold down the router's memory. Its
synthesis step has run (43,776 cells in a run with two threads), and the
layout itself has not been started, because the one layout slot of the
machine was taken by ``czf_qsn_stage`` and other layouts.

Results
-------

Slacks are in picoseconds, from the extracted parasitics of the final layout
with propagated clocks. The cell count is the flow's count of standard cells
after the final report, buffers and tap cells included. Rows marked "current
constraints" were laid out with the port constraints of Flow settings. The
other rows are of earlier constraints and were not run again. Most of them
counted the port delays from a virtual clock ``port_clk`` with a source
latency of 230 ps at both corners, the insertion delay of ``czf_core_ctrl`` at
``WC``. Against the faster trees at ``BC`` (about 100 to 130 ps in
``czf_core_ctrl``) that made every input hold check at ``BC`` about 100 ps
looser than the 50 ps of minimum input delay, and every output hold check as
much stricter, which is why those runs repaired hold to a margin of 30 to
60 ps. The pass of ``czf_qsn_stage`` is of the constraints before that, with
the port delays counted from the ideal clock.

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
     - Whole, layout configuration, current constraints
     - 12,307 (9,706 after synthesis)
     - 0
     - 249.8
     - 37.3
     - 691.4
     - 39.8
     - 0
     - Pass, every net routed
     - ``make pnr-czf_regs``
   * - ``czf_profile``
     - Whole, layout configuration, 16 macros, current constraints
     - 23,372 (17,720 after synthesis, macros included)
     - 16
     - 91.4
     - 54.8
     - 573.8
     - 32.8
     - 0
     - Pass, every net routed
     - ``make pnr-czf_profile``
   * - ``czf_qsn_stage``
     - One lane of stage A at ``Z_MAX`` 64, 25% utilization, port delays
       from the ideal clock
     - 31,756 (26,030 after synthesis)
     - 0
     - 402.6
     - 81.4
     - 1,109.9
     - 38.9
     - 0
     - Pass, every net routed
     - ``make pnr-czf_qsn_stage``
   * - ``czf_qsn_stage``
     - One lane of stage A at ``Z_MAX`` 64, 25% utilization, first run with
       ``port_clk``, hold margin of 40 ps
     - 28,011 after global routing (26,030 after synthesis)
     - 0
     - 
     - 
     - 
     - 
     - 
     - Not finished, in detailed routing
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
   * - ``czf_core_ctrl``
     - Second attempt, hold repaired to 40 ps
     - 31,101
     - 0
     - 35.7
     - 75.7
     - 566.0
     - 10.2
     - 0
     - Pass, every net routed
     - ``make pnr-czf_core_ctrl``
   * - ``czf_output``
     - Whole, layout configuration, 30% utilization
     - 43,776 after synthesis, not laid out
     - 0
     - 
     - 
     - 
     - 
     - 
     - Not run, waiting for a layout slot
     - ``make pnr-czf_output``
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
   * - ``czf_rx_check``
     - Whole, layout configuration, current constraints
     - 7,119 (6,603 after synthesis)
     - 0
     - 369.3
     - 24.7
     - 925.0
     - 39.6
     - 0
     - Pass, every net routed
     - ``make pnr-czf_rx_check``
   * - ``czf_rx_align``
     - Whole, layout configuration, 4% utilization, current
       constraints
     - 8,995 (3,869 after synthesis)
     - 0
     - 247.2
     - 21.2
     - 652.4
     - 30.1
     - 0
     - Pass, every net routed
     - ``make pnr-czf_rx_align``
   * - ``czf_hunt_group``
     - ``czf_hunt`` at 8 start positions, layout configuration,
       current constraints
     - 10,970 (10,175 after synthesis)
     - 0
     - 857.2
     - 37.2
     - 1,409.1
     - 41.3
     - 0
     - Pass, every net routed
     - ``make pnr-czf_hunt_group``
   * - ``czf_tx_short_plan``
     - Whole, layout configuration, current constraints
     - 4,292 (3,618 after synthesis)
     - 0
     - 119.8
     - 50.2
     - 640.9
     - 36.4
     - 0
     - Pass, every net routed
     - ``make pnr-czf_tx_short_plan``
   * - ``czf_core_reduced``
     - Whole core, reduced configuration, every store in macros, 35%
       utilization, hold margin of 40 ps, first run
     - 37,892 after detailed placement (31,744 after synthesis, macros
       included)
     - 29
     - 
     - 
     - 
     - 
     - 
     - Stopped in clock tree synthesis at the flow's buffer limit
       (``RSZ-0060``)
     - ``make pnr-czf_core_reduced``
   * - ``czf_core_reduced``
     - Second run, macro clusters of two in the clock tree, buffer
       allowance of half the instance count
     - 38,995 after the hold repair of clock tree synthesis
     - 29
     - 
     - 
     - 
     - 
     - 
     - Stopped in clock tree synthesis, 16 hold buffers could not be placed
       (``DPL-0036``)
     - ``make pnr-czf_core_reduced``
   * - ``czf_core_reduced_shell``
     - Core without its datapath, reduced configuration, current
       constraints
     - 10,760 (9,760 after synthesis)
     - 0
     - 277.5
     - 41.8
     - 711.5
     - 29.1
     - 0
     - Pass, every net routed
     - ``make pnr-czf_core_reduced_shell``
   * - ``czf_cnu_stage``
     - 8 rows of the check-node unit, layout configuration, 25% utilization,
       current constraints
     - 10,320 (9,210 after synthesis)
     - 0
     - 279.1
     - 25.5
     - 1,151.4
     - 34.0
     - 0
     - Pass, every net routed
     - ``make pnr-czf_cnu_stage``
   * - ``czf_reset_sync``
     - Whole, default two stages, current constraints
     - 82 (5 after synthesis)
     - 0
     - 1,338.8
     - 36.3
     - 1,413.4
     - 33.8
     - 0
     - Pass, every net routed
     - ``make pnr-czf_reset_sync``
   * - ``czf_dispatch_shell``
     - ``czf_dispatch`` without its lane funnels, layout configuration, 6%
       utilization, hold margin of 40 ps, first run
     - 38,624 after placement (23,759 after synthesis)
     - 0
     - 
     - 
     - 
     - 
     - 
     - Stopped in clock tree synthesis at the flow's buffer limit
       (``RSZ-0060``), 7,874 hold buffers with -263.5 ps left
     - ``make pnr-czf_dispatch_shell``
   * - ``czf_dispatch_shell``
     - Second run, pins on two layer pairs, 20% utilization
     - 34,699 after placement
     - 0
     - 
     - 
     - 
     - 
     - 
     - Stopped in clock tree synthesis at the flow's buffer limit
       (``RSZ-0060``), 7,076 hold buffers with -9.8 ps left, miss listed
       after two attempts
     - ``make pnr-czf_dispatch_shell``
   * - ``czf_rx_framer_pipeline``
     - ``czf_rx_framer`` without its correlators, late check and delivery
       stage, layout configuration
     - 51,209 after synthesis, not laid out
     - 0
     - 
     - 
     - 
     - 
     - 
     - Not run, over the cell limit
     - ``make pnr-czf_rx_framer_pipeline``
   * - ``czf_fifo``
     - Whole, default eight bits and four entries, first run
     - not kept
     - 0
     - 1,025.0
     - 105.6
     - 1,153.9
     - -4.0
     - 0
     - Fail, hold at ``BC``, every net routed
     - ``make pnr-czf_fifo``
   * - ``czf_fifo``
     - Second run, hold repaired to 40 ps
     - 
     - 
     - 
     - 
     - 
     - 
     - 
     - Stopped in clock tree synthesis at the flow's buffer limit
       (``RSZ-0060``)
     - ``make pnr-czf_fifo``

Register and profile units
~~~~~~~~~~~~~~~~~~~~~~~~~~

``czf_regs`` passes with the shared flow settings and the current
constraints. The flow's repair finds no hold violation after clock tree
synthesis or global routing, so it has no hold buffers. The worst setup
path at ``WC`` runs from ``paddr[10]`` to ``prdata[20]`` through the read
decode, between the two port delays, and the worst hold path at both corners
from a ``cw_event`` input to its register in the statistics block. Global
routing used 10.8% of the routing resources without overflow. The run went in
two steps, to global routing (13 minutes) and from there to the end
(42 minutes). The detailed router took six iterations (2,433, 157, 60, 1, 1
and 0 violations) and 39 minutes, with a peak of 4.1 GB, on a machine shared
with other jobs. The second step and the router's time include about a
minute in which the router was held stopped to keep the machine's memory free
for other layouts.

``czf_profile`` keeps the shared floorplan and the flow's own hold repair, and
it passes with the current constraints. Its figures are below, as the flow
reports them over both corners, with the final slacks of each corner from the
check.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Floorplan (ideal clock)
     - 21,354
     - 344.6
     - 0.0
   * - Detailed placement (ideal clock)
     - 23,107
     - 155.6
     - 22.9
   * - Clock tree synthesis
     - 23,372
     - 154.6
     - 31.1
   * - Global routing, after the flow's repair
     - 23,372
     - 103.4
     - 28.3
   * - Final, ``WC``
     - 23,372
     - 91.4
     - 54.8
   * - Final, ``BC``
     - 23,372
     - 573.8
     - 32.8

The flow's repair finds no hold violation after clock tree synthesis or
global routing, so the unit has no hold buffers. Global routing used 11.8% of
the routing resources without overflow. The routed clock tree reaches the
flops after 191.0 to 270.9 ps at ``WC`` and 112.5 to 169.0 ps at ``BC``
(rising edge), the largest skew of the units laid out here, because the 16
macros spread the flops over the die. The worst setup path at ``WC`` runs from
the input ``prof_req[45]`` to the output ``prof_rsp[23]`` between the two port
delays, and the worst hold path at ``BC`` from ``u_switch.first_read`` to
``u_switch.tag_first``. The macro placement took 3 minutes. The detailed router
took five iterations (5,870, 769, 519, 10 and 0 violations) and 85 minutes,
with a peak of 8.9 GB, and the whole run took 114 minutes on a machine shared
with other jobs. Both figures include 4 minutes in which the router was held
stopped to keep the machine's memory free for another layout.

Stage A slice
~~~~~~~~~~~~~

``czf_qsn_stage`` has not been laid out with the current port constraints.
Its first two runs counted the port delays from the ideal clock, so their hold
buffers come from inputs counted against that clock. The first run used the
shared floorplan (40% and 0.60) and was stopped after the first iteration of the detailed router with 15,021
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

The third run is the first with ``port_clk``. It keeps 25% and 0.45 and
repairs hold to a margin of 40 ps. The inputs of the APP register no longer
need hold buffers, so the unit ends clock tree synthesis with 26,947 cells
instead of 31,755. Its figures before detailed routing are below, as the flow
reports them over both corners.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Floorplan (ideal clocks)
     - 26,030
     - 1,146.3
     - -136.8
   * - Detailed placement (ideal clocks)
     - 26,482
     - 514.6
     - -124.4
   * - Clock tree synthesis
     - 26,947
     - 510.5
     - 40.0
   * - Global routing, after the flow's repair
     - 28,011
     - 419.7
     - 39.0

The hold repair adds 316 buffers after clock tree synthesis for 306 endpoints
below the margin, and 1,063 after global routing for 508. Global routing
ends without overflow, at 23.0% of the routing resources. The first iteration
of the detailed router left 13,024 violations (13,282 in the earlier run), and
the machine's out-of-memory handler stopped the router in its second
iteration at 10.6 GB, while other jobs held the rest of the memory. A second
start from global routing was stopped in its first iteration to leave the
memory to the register and profile layouts, and a third start from global
routing was stopped in its first iteration after 16 minutes at 8.4 GB, to
leave the machine to CI. This run therefore has no final figures.

Core control
~~~~~~~~~~~~

``czf_core_ctrl`` has not been laid out with the current port constraints, so
every run below is of earlier ones. The first two runs counted the port
delays from the ideal clock. The first stopped in clock tree synthesis, when its hold repair reached the flow's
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
and global routing (the flow's ``HOLD_SLACK_MARGIN``), which covers the 27 ps
that the outputs lost after global routing. It starts from the placement of
the first attempt, and its figures are below.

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
   * - Final
     - 31,101
     - 35.7
     - 10.2

The hold repair of clock tree synthesis adds 231 buffers for 197 endpoints
below the margin, and that of global routing 119 buffers for 85 more. Global
routing again ends without overflow, at 18.5% of the routing resources, and
its setup repair is the same as in the first attempt. The detailed router took
seven iterations (8,642, 1,039, 706, 21, 2, 2 and 0 violations), and the
layout passes the check with WC +35.7/+75.7 ps and BC +566.0/+10.2 ps
(setup/hold). The worst setup path at ``WC`` runs from the input
``changed_word[9]`` to the output ``c_write[7]``, and the worst hold path at
``BC`` from the ``layer_edge[39]`` register to the output ``issue_edge[40]``,
so the margin of 40 ps again lost about 30 ps between global routing and the
extracted parasitics.

Reduced core and check-node slice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The core is also set up for layout in the reduced configuration of
``syn/pnr/czf_reduced_pkg.sv`` (two lanes, ``Z_MAX`` 16, ``NB_MAX`` 8,
``MB_MAX`` 4, see Decoder core, Reduced core test), which
``make test-core-reduced`` runs against the model on the same top. It is the
smallest core on which a valid profile can run. No store of it has more than
4,096 bits, so the shell keeps its stores in flops. The whole core puts every
store in ``fakeregfile_128x64`` macros, because in flops they take about half
of its cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top
     - Contents
     - Cells after synthesis
   * - ``czf_core_reduced``
     - ``syn/pnr/czf_core_reduced.sv``
     - The whole reduced core, every store in macros
     - 31,744, of them 2,652 flops and 29 macros (57,836 with the stores in
       flops, of them 8,010 flops)
   * - ``czf_core_reduced_shell``
     - ``syn/pnr/czf_core_reduced_shell.sv``
     - ``czf_core_sched``, ``czf_core_ctrl`` and ``czf_core_unload`` with
       ``czf_core_check``, wired as in ``czf_core``, with the datapath side of
       each of their connections to ``czf_core_dp`` as a port
     - 9,760, of them 1,422 flops
   * - ``czf_cnu_stage``
     - ``syn/pnr/czf_cnu_stage.sv``
     - 8 rows of ``czf_cnu`` in the layout configuration (eight lanes, eight
       slots per lane) between registers
     - 9,210, of them 1,317 flops

With its stores in flops the smallest whole core is about twice the size that
one layout here may have. The table below shows where the cells go, from the
synthesis step of ``make pnr-czf_core_reduced`` run with
``SYNTH_HIERARCHICAL=1`` so that every module keeps its own count. That run
keeps the hierarchy, so its totals are higher than those of the flat run of
the make target (57,836 and 31,744).

.. list-table::
   :header-rows: 1

   * - Module
     - Stores in flops
     - Stores in macros
   * - ``czf_core_dp`` without its submodules, stores included
     - 37,593
     - 15,213 (11,921 and 3,292 in the 12 store wrappers with 22 macros)
   * - ``czf_cnu``
     - 5,604
     - 5,604
   * - ``czf_qsn``, two lanes
     - 7,025
     - 7,252
   * - ``czf_core_ctrl``
     - 2,703
     - 2,703
   * - ``czf_core_sched`` with its stores
     - 2,695
     - 651
   * - ``czf_core_unload`` with its stores, without the check
     - 2,632
     - 1,940
   * - ``czf_core_check`` with its stores
     - 2,421
     - 1,892
   * - Whole core, hierarchical run
     - 60,674
     - 35,255

Moving the stores into macros takes about 25,000 cells out of the core, most
of them from the input, APP and Q buffers of the two lanes and the check store.
Every field of the configuration is already at its floor, so a smaller
configuration of the core cannot bring it near 30,000 cells (see Decoder core,
Reduced core test). The stores therefore go into macros, which the flow places as blocks. Each store is
4 to 16 words deep, so each macro uses at most 16 of its 128 rows, and a store
wider than 64 bits takes one macro per 64 bits (29 in all). The write-through
stores (the APP and Q buffers) forward a same-cycle write from a register of
the wrapper, which is most of the 3,292 cells left in the store wrappers of
the datapath.

The macro view differs from the RTL wrapper in its read timing. Its read data
comes from the macro about 218 ps after the clock edge, where the RTL wrapper
has a flop, so the paths from the stores into the rotators, stage C and the
core control are timed with that delay. ``make pnr-core-check`` builds
``czf_core_reduced`` on the macro view with the define of the layout and the
simulation model of the macro, and runs the 19 cases of
``make test-core-reduced`` against the model. It passed all 19 cases. It runs
outside CI, like ``make pnr-ram-check``.

The only submodules of the datapath besides its stores are the rotators, which
``czf_qsn_stage`` covers, and the check-node unit, so the rest of it cannot be
laid out on its own.

The whole core starts at 35% utilization and a placement density of 0.45. Its
two runs, under the earlier port constraints, repaired hold to a margin of
40 ps, as the shell then needed. Utilization counts the macro
area, which is about two thirds of the area after synthesis (7,983 of
11,800 um2), so its standard cells see about 20% of the core outside the 2 um
macro halos, near the 25% of the stage A slice.

The flow's floorplan step alone (its ``floorplan`` target after the synthesis
step) was run once ahead of the layout. It gives a die of 189.2 um square, and
its macro placer placed the 29 macros in 385 seconds. It also adds 3,339 tie
cells (2,427 high and 912 low) for the constant pins of the macros, mostly
their write masks, so the layout starts from about 35,100 cells. The worst
setup path of that step runs from the input ``hdr_offset[1]`` through stage C
into the write data of an APP macro, with 290.4 ps at ``WC`` and ideal clocks.

The first run stopped in clock tree synthesis. The flow built one clock tree
for the 58 clock pins of the macros and one for the 2,810 flops, and the macro
pins (25 fF each, four to a leaf buffer) received the clock about 180 ps (``WC``)
and 200 ps (``BC``) after the flops. The clock trees also reach the flops after
about 410 ps at ``WC`` and 285 ps at ``BC``, far more than the 230 ps of
``port_clk``, because the macros spread the flops over a die of 189 um. The hold
repair therefore started from 1,475 endpoints, the worst the write data of an
input buffer macro from the port ``ibuf_llr`` at -298.6 ps, with a total of
-69,197 ps. It added 7,653 buffers and stopped at the flow's limit of a fifth
of the instance count, with -28.2 ps in its last report line.

Clock tree synthesis was then repeated on the placement of the first run
without the repair, to compare settings. Clusters of at most two macros within
20 um (``-macro_clustering_size 2 -macro_clustering_max_diameter 20``) bring
the skew from the flops to the macros to about 110 ps at both corners, the
worst hold slack to -200.3 ps and the total to -49,365 ps. Clusters of one
macro stopped OpenROAD with a segmentation fault, and clusters of four within
10 um gave about the same figures as two (-50,172 ps in total). The second run
uses clusters of two, on the placement of the first run, and let the repair add
buffers up to half the instance count. That allowance was not needed and has
been taken out of the setup.

The second run also stopped in clock tree synthesis. Its hold repair started
from 1,134 endpoints and reached the margin of 40 ps everywhere with 3,756
buffers, so it stayed within the flow's default allowance. The detailed
placement after the repair then could not place 16 of those buffers
(``DPL-0036``). They sit at the left edge of the die, about 3.5 um from it, on
the inputs ``ibuf_llr[48]`` to ``ibuf_llr[63]``, which write an input buffer
macro of lane 0. Each of these inputs needs a chain of hold buffers at its pin,
and the chains did not fit in the rows between the die edge and the macros.
The placement was not run again, so no router or timing figures of the final
layout exist. After these two runs the whole core is listed as a miss (see
Known limits). A further run would have to keep the macros away from the input
pins, for example with a wider macro halo or a lower utilization.

The check-node unit at ``Z_MAX`` 64 has 69,357 cells between the same
registers. That count comes from the synthesis step of
``make pnr-czf_cnu_stage`` with ``ROWS`` set to 64 in the slice, which also
needs ``SYNTH_MEMORY_MAX_BITS`` raised to 4608, because Yosys collects the four
pair registers of 1,152 bits as one memory. Each row of the unit is a check node
of its own with the same logic at any ``Z_MAX``, so the slice keeps 8 rows. Its
input registers stand for the B1 registers of ``czf_core_dp``. In the core the
magnitudes come out of the Q subtraction in the same cycle, so the slice times
the first compare level without that subtraction in front of it. Its output
registers stand for the check store and the final check register. It starts
on the floorplan of the stage A slice (25% and 0.45).

The shell uses the shared floorplan. Its ports towards the datapath take the
shared port constraints in place of the paths through the datapath, so its
slacks say nothing about the paths that cross between the two.

The shell passes with the current constraints and the flow's own repair, which
finds no hold violation after clock tree synthesis or global routing, so it
has no hold buffers. Its worst setup path at ``WC`` runs from the input
``c_word[1]`` to the output ``issue_rotation[3]`` through the rotation of
stage I, and its worst hold path at ``BC`` from ``u_ctrl.tag_a[0]`` to
``u_ctrl.tag_b1[0]``. Global routing ends without overflow at 10.8% of the
routing resources. The detailed router took five iterations (2,571, 213, 106,
1 and 0 violations) and 33 minutes, with a peak of 4.0 GB, and the whole run
took 47 minutes on a machine shared with other jobs.

``czf_cnu_stage`` passes with the floorplan of the stage A slice, the current
constraints and the flow's own repair, which finds no hold violation after
clock tree synthesis or global routing, so it has no hold buffers. Global
routing ends without overflow at 8.5% of the routing resources. The worst
setup path at ``WC`` runs from ``u_cnu.b2_pair[1][141]`` to
``u_cnu.run_state[130]`` inside the check-node unit, and the worst hold path at
``BC`` from ``first_b1`` to ``u_cnu.b2_first``. The detailed router took four
iterations (2,619, 250, 87 and 0 violations) and 32 minutes, with a peak of
4.6 GB, and the whole run took 49 minutes on a machine shared with other jobs.

Receive parts
~~~~~~~~~~~~~

Neither receive unit fits one layout, so the receive side is laid out by its
parts in the layout configuration. A part is laid out whole, at a reduced size
where its width comes from the configuration or a parameter, as a slice of
repeated lane logic registered at both ends, or as a shell of a unit's own RTL
with such parts cut out (see Receive shells). A reduced size that is laid out
is also run by a testbench against the reference model. The cuts and their
sizes after the synthesis step of each make target are below.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cut
     - Modules it contains
     - Cells after synthesis
     - Port bits
   * - ``czf_rx_check``
     - Whole
     - ``czf_rx_check``, ``czf_rx_funnel`` (512 to 128 sign bits)
     - 6,603
     - 665
   * - ``czf_rx_align``
     - Whole
     - ``czf_rx_align``
     - 3,869
     - 3,409
   * - ``czf_hunt_group``
     - ``czf_hunt`` at 8 start positions, inputs registered
     - ``czf_hunt``
     - 10,175
     - 422
   * - ``czf_dispatch_shell``
     - ``czf_dispatch`` with its eight ``czf_rx_funnel`` instances cut out
     - ``czf_dispatch``
     - 23,759
     - 9,341
   * - ``czf_rx_framer_pipeline``
     - ``czf_rx_framer`` with ``czf_hunt``, ``czf_rx_check`` and
       ``czf_rx_align`` cut out
     - ``czf_rx_framer``, ``czf_fifo``
     - 51,209
     - 7,169

``czf_hunt_group`` (``syn/pnr/czf_hunt_group.sv``) builds ``czf_hunt`` for a
line of 8 start positions. Every correlator (the compare, the four chunk
counts, their sum and the tolerance compare of one start position) is the one
of the framer, and only the lowest-match tree and the select of the checked
distance are smaller. The window, the word, the mask, the tolerance, the
checked position and the stage enables are registered at its inputs, as the
framer's stage registers and settings are, and the outputs are the flops of
``czf_hunt``. A group of 16 positions comes to 19,428 cells after synthesis,
and the group of 8 is laid out to keep the run short on the shared build
machine.

``make test-framer`` runs this wrapper first (``make test-hunt-group``), in the
layout configuration, on 2,200 windows in six blocks of settings, through an
elastic pipeline with stalls and gaps like the framer's stages 1 to 5. The
expected result at each start position comes from the reference model
(``czf::RxFramer``). The 128 window bits from the start position are placed
at line position 0 and again one superframe later, so with a presync count of
1 the model delivers a superframe from the second copy exactly when the word
matches at position 0, and that superframe carries the error count. The
testbench compares ``found``, ``found_offset`` and ``check_match``, and
``check_errors`` on a match. A distance above the tolerance is not compared, because the model gives
error counts for matches only.

``czf_rx_check`` and ``czf_rx_align`` are laid out whole. The full-size
framer testbench runs the same ``czf_rx_check``, which depends only on the
line width and ``AW_MAX``, and ``make test-top-layout`` runs both in the
layout configuration. ``czf_rx_align`` has 3,409 port bits on 3,869 cells (the
beat in and out and the two pin masks). The pin placer puts a pin on every
second track of ``M4`` and ``M5``, about ten per micrometre of edge, so its
core is sized for the pins at 4% utilization with a placement density of 0.30.

``czf_hunt_group`` passes at 30% utilization and a placement density of 0.50.
The flow's repair finds no hold violation after clock tree synthesis or global
routing, so the unit has no hold buffers. Its worst setup path at ``WC`` runs
from the mask register ``aw_mask_q[51]`` into a chunk count of the
correlators, and its worst hold path at both corners from the input
``aw_word[117]`` to its register. Global routing used 8.6% of the routing
resources without overflow. The detailed router took five iterations (1,695,
136, 75, 1 and 0 violations) and 17 minutes, with a peak of 4.8 GB, and the
whole run took 29 minutes on a machine shared with other jobs.

``czf_rx_check`` passes with the shared flow settings. The flow's repair finds
no hold violation after clock tree synthesis or global routing, so it has no
hold buffers. Its worst setup path at ``WC`` runs from the input ``offset[1]``
through the funnel to the ``mismatch[83]`` register, and its worst hold path
at both corners is the removal check from ``rst_n`` to ``busy[1]``. Global
routing used 16.0% of the routing resources without overflow. The detailed
router took five iterations (2,576, 327, 217, 1 and 0 violations) and
37 minutes, with a peak of 2.9 GB, and the whole run took 47 minutes on a
machine shared with other jobs.

``czf_rx_align`` passes with the shared flow settings. Its hold repair after
clock tree synthesis finds 17 endpoints, the inputs of the ``carry_mask`` and
``carry_word`` registers with up to -8.7 ps, and adds 17 buffers. These flops
are clocked later than the reference flop, by up to the skew of 47 ps at
``BC``, and with their own hold time that takes more than the 50 ps of
minimum input delay. Global routing ends with 24.9 ps of hold slack at 10.9%
of the routing resources, without overflow. The worst setup path at ``WC``
runs from the input ``current_valid`` to ``out_beat[846]`` between the two
port delays, and the worst hold path at both corners is the removal check from
``rst_n`` to ``carry_mask[61]``. The flow adds 1,496 tap and end cells to the
large die and 3,405 input and output buffers, which with the clock tree take
it from 3,869 cells to 8,995. The detailed router took four iterations (1,318,
189, 80 and 0 violations) and 30 minutes, with a peak of 7.0 GB, and the whole
run took 44 minutes on a machine shared with other jobs.

Receive shells
~~~~~~~~~~~~~~

Neither receive unit can be made small enough by its configuration (see
below), so each is set up as a shell: the unit's own RTL with some of its
submodule instances cut out. ``syn/pnr/cut.tcl`` reads the unit in the layout
configuration with its hierarchy kept, and Yosys ``expose -evert`` turns every
instance of the cut modules into ports of the unit. Where several cut
instances take the same net, one output port is kept (the eight funnels share
the beat window), and the copies of the clock and reset are dropped. The new
ports are named ``cut_<instance>_<port>`` (for example
``cut_g_lane_3_u_funnel_data_out``). ``make pnr-<shell>`` first runs the cut
(``make pnr-cut-<shell>``) into ``build/pnr/cut/``, and
``syn/pnr/config.mk`` hands that netlist to the flow. A cut that gives the
same netlist keeps the file date, so the flow does not start again.

A shell is therefore not a wrapper and copies no RTL. What it lays out is the
logic that ``make test-top-layout`` and ``make test-framer-layout`` run in the
layout configuration. Each cut module has a layout of its own, which passes
for ``czf_hunt_group``, ``czf_rx_check`` and ``czf_rx_align`` and is set up
but not yet run for the lane funnel (``czf_funnel_stage``). The cut ports take the shared port constraints, so the
paths that cross a cut (for example from the beat window through a funnel into
the write register) are timed in the cut module's own layout and in
``make synth``, not in the shell.

``make pnr-shell-check`` runs the cut of ``czf_dispatch_shell`` itself. It
puts the eight funnels back on the cut ports (``syn/pnr/czf_dispatch_joined.sv``,
which takes the place of ``czf_dispatch`` in the simulation) and runs the
dispatch cases of the framer testbench in the layout configuration against the
model. All 11 cases pass, with the same cycle count and input rates as the RTL
in the same cases. The check is not part of ``make test``, because it needs
the cut from Yosys and about eight minutes of build.

``czf_dispatch_shell`` has 23,759 cells after the synthesis step of
``make pnr-czf_dispatch_shell`` and 9,341 port bits: the beat in, the window
out, the eight lane offsets out, the eight lane blocks in and the writes out.
Its core is sized for the pins like that of ``czf_rx_align``, at 6%
utilization with a placement density of 0.40. Both of its runs, under the
earlier port constraints, repaired hold to 40 ps, because its window and write
registers drive about 5,000 output bits.

The first run used a core of 60,954 um2 at 6% utilization, with the pins in
9,341 of the 10,400 slots on ``M4`` and ``M5``. It ended detailed placement
with 38,624 cells, and its slacks there (-62.4 ps of setup from the input
``beat[13]`` to ``plan_next[13]``, -123.8 ps of hold) count the port paths
with an ideal ``clk``. Clock tree synthesis built a tree of 408 buffers in
seven levels for 5,913 sinks. The hold repair then found 5,596 endpoints below
the margin, the worst -317.9 ps at the register ``profile_kb[5]`` behind its
input port, and it stopped at the flow's buffer limit (``RSZ-0060``) after
7,874 buffers with -263.5 ps left. The same clock tree, built again from the
placement of that run with the flow's options and the placement parasitics,
reaches the flops after 330 to 639 ps at ``WC`` (rising edge), 309 ps of skew,
against the 230 ps of ``port_clk``. Every input that ends in a register (the
beat, the header and the eight lane blocks, about 3,900 bits) therefore needs
up to about 300 ps of hold delay, which is far more than the buffer limit
allows on a die sized for its pins.

The second run places the pins on two layer pairs (``M4`` and ``M6``
horizontal, ``M5`` and ``M7`` vertical, ``syn/pnr/config.mk``) at 20%
utilization, to shorten the clock tree. It keeps the hold margin of 40 ps.
The core came to 18,261 um2 with the pins in 9,341 of 10,036 slots, and
detailed placement ended with 34,699 cells and -44.2 ps of setup slack with
the ideal ``clk``. Clock tree synthesis built 375 buffers in five levels. The
hold repair started from 4,659 endpoints below the margin, the worst at -79.0 ps
on the write register ``ibuf_wr[1932]`` behind its lane block input, and
stopped again at the flow's buffer limit (``RSZ-0060``) after 7,076 buffers,
with -9.8 ps of hold slack left on ``ibuf_wr[1861]``. These are the best
figures of the two attempts, so ``czf_dispatch_shell`` is listed as a miss.
The flow of this tree has no setting for the buffer limit, and a repair that
completes would add more than 7,000 buffers to a unit of 34,699 cells. A shell
whose input registers take the cut blocks' outputs would need a clock tree no
slower than the 230 ps of ``port_clk``, or fewer such inputs.

``czf_rx_framer_pipeline`` has 51,209 cells after the synthesis step of
``make pnr-czf_rx_framer_pipeline``, so it is set up but not laid out. It
keeps ``czf_fifo``, which has no passing layout of its own. Cutting the FIFO
as well leaves 43,409 cells (9,726 flops, of which 8,960 are the seven stage
registers of 1,280 bits), in a run of the flow's synthesis on a cut that was
not kept. What is left is one pipeline under one state machine, which is not
repeated lane logic that a slice could take, so ``czf_rx_framer`` is in no
layout.

Configuration of the receive units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration fields that reach the receive units cannot bring either of
them near 30,000 cells, because the RTL assumes the values below.

.. list-table::
   :header-rows: 1

   * - Field
     - Unit
     - Why it cannot be reduced
   * - ``LINE_W``
     - Both
     - The offset and count widths (``LINE_OFFSET_W``, ``LINE_COUNT_W``) and
       the beat type come from the package's configuration, which has a line of
       256 LLRs in both shipped configurations. The framer takes superframe
       positions modulo ``2^LINE_OFFSET_W`` (``sf_rem``, ``sf_beats``) and the
       dispatcher its next block position (``next_position``), so a unit built
       with another ``LINE_W`` finds the wrong positions. The framer's
       correlation window also takes 127 sign bits of the next beat, so its
       line cannot be narrower than ``AW_MAX`` - 1.
   * - ``LLR_W``
     - Both
     - The alignment pins are +15 and -15 (``LLR_PIN``) and the dispatcher
       clamps -16, which need 5 bits.
   * - ``LANES``
     - Dispatcher
     - The lane of a block is its index modulo ``LANES``, taken from
       ``LANE_W`` bits, so ``LANES`` is a power of two of at least 2. The
       write address has the package's ``WORD_W`` bits, so ``NB_MAX`` /
       ``LANES`` must not exceed 8.
   * - ``LANES`` x ``Z_MAX``
     - Dispatcher
     - Must exceed ``LINE_W``, because the plan's position width
       (``MULT_W``) is derived from ``LANES`` x ``Z_MAX`` + ``LINE_W`` and must
       hold 2 x ``LINE_W`` for the compare that decides whether a block fits
       in the window. At 256 or less that bound wraps to 0 and no block is
       ever written.
   * - ``NUM_CORES``, ``Z_MAX``
     - Framer
     - Reach only ``CW_BITS_W``, a few bits of the superframe length.

The smallest dispatcher the RTL allows therefore has two lane funnels, each
spanning the 512-LLR window with more than 128 LLRs out. With a wrapper that
was not kept, ``czf_dispatch`` with two lanes, ``Z_MAX`` 136 and the other
fields of the layout configuration came to 91,931 cells in the flow's
synthesis step. Most of a funnel's multiplexers sit in the levels that span
the whole window, so fewer LLRs out save little.

The framer's size follows the line width. With a copy of the package that was
not kept, with 128-LLR lines in the layout configuration, the same cut as
``czf_rx_framer_pipeline`` came to 29,292 cells in the flow's synthesis step.
A narrower receive path would need a third configuration in ``czf_pkg`` and a
line width in the reference model and the framer testbench, which this tree
does not have.

``czf_rx_funnel`` is also in ``czf_funnel_stage``, at the dispatcher's
parameters.

Transmit side
~~~~~~~~~~~~~

The transmit modules were counted with the synthesis step of the flow, one
module at a time. You run it with the flow's ``synth`` target and ``CZF_UNIT``
set to the module, for example::

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/pnr/config.mk \
     WORK_HOME=$PWD/build/synth CZF_UNIT=czf_tx_gearbox synth

The cell count is taken from ``synth_stat.txt``. Only the short plan is small
enough for a layout, at any configuration the RTL allows.

.. list-table::
   :header-rows: 1

   * - Module
     - Configuration
     - Cells after synthesis
     - Layout
   * - ``czf_tx_short_plan``
     - Layout
     - 3,618
     - Whole (``make pnr-czf_tx_short_plan``)
   * - ``czf_tx_framer``
     - Layout
     - 50,145, and 54,370 with the flow's area script (``ABC_AREA=1``)
     - None
   * - ``czf_tx_gearbox``
     - Layout
     - 115,161
     - None
   * - ``czf_tx_short_encoder``
     - Layout
     - 196,382
     - None
   * - ``czf_encoder``
     - Layout
     - 485,205
     - None
   * - ``czf_tx_gearbox_reduced``
     - Reduced transmit configuration
     - 68,299
     - None
   * - ``czf_encoder_reduced``
     - Reduced transmit configuration
     - 186,615
     - None
   * - ``czf_tx_gearbox``
     - Reduced, with 16 lanes at ``Z_MAX`` 16 and ``NB_MAX`` 32, wrapper not
       kept
     - 65,836
     - None
   * - ``czf_encoder``
     - Reduced, with 16 lanes at ``Z_MAX`` 16 and ``NB_MAX`` 32, wrapper not
       kept
     - 171,633
     - None
   * - ``czf_tx``
     - Layout
     - Not counted whole, 846,893 as the sum of the framer, the gearbox and
       both encoders
     - None
   * - ``czf_tx``
     - Reduced transmit configuration
     - Not counted whole, 501,441 as the sum of the framer, the reduced
       gearbox, the reduced encoder and the short encoder
     - None

The framer count was taken again on the RTL of this tree and came out at the
same 50,145 cells. Its size comes from the 256-bit beat. The payload window,
the funnels and the sequencer are written in ``czf_tx_framer`` itself, and
apart from the widths of the header fields only ``Z_MAX`` and ``LANES`` reach
it, in the limit on joined runs. The framer of the layout configuration is
therefore about as large as the full-size one (46,981 cells in ``make synth``,
run ``full/czf_tx_framer``), and the short plan is the only part of it that is
a module of its own.

The short encoder takes no width from the configuration either. Its limits (12
systematic blocks of up to 32 bits, 8 rows and two codewords per beat) follow
from the beat width, and its 192 rotators and their row sums are written in
the module.

Reduced transmit configuration
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The encoder and the gearbox take their widths from the configuration, so they
were also counted at the smallest configuration that the RTL allows
(``syn/pnr/czf_tx_reduced.sv``). The wrappers ``czf_encoder_reduced`` and
``czf_tx_gearbox_reduced`` build each module from its own RTL at that
configuration. Because neither comes near 30,000 cells, no reduced transmit
configuration is laid out, and no testbench runs it.

.. list-table::
   :header-rows: 1

   * - Field
     - Layout
     - Reduced
     - Limit
   * - ``LINE_W``
     - 256
     - 256
     - Fixed by ``czf_tx_pkg``
   * - ``LANES``
     - 8
     - 8
     - Blocks that end in one beat
   * - ``Z_MAX``
     - 64
     - 64
     - Blocks that end in one beat, and the header widths
   * - ``MB_MAX``
     - 16
     - 4
     - Smallest ``mb`` of a valid profile
   * - ``NB_MAX``
     - 64
     - 16
     - Two column words per lane, so the word index of the lane table has a
       bit
   * - ``COL_WEIGHT_MAX``
     - 8
     - 3
     - The parity column ``kb`` has three entries

The line width cannot be reduced. ``czf_tx_pkg`` sizes the slot and plan types
and the short codeword limits (``SHORT_KB``, ``SHORT_MB``, ``SHORT_Z``,
``SHORT_SYS_W`` and ``SHORT_PAR_W``) from the line width of the package's own
configuration, not from the ``CFG`` parameter of each module, and those limits
describe the longest codeword that fits a 256-bit beat at Z of 16 and more. A
narrower line would be a change of the RTL, not of the configuration.

The lanes and ``Z_MAX`` are bound together by the beat. The encoder finishes
at most ``LANES`` blocks per slot when Z is above ``Z_MAX``/2, twice as many up
to ``Z_MAX``/2 and four times as many up to ``Z_MAX``/4, and the gearbox has
``2*LANES + 1`` placers. A 256-bit beat can finish up to ``floor(255/Z) + 1``
blocks (16 at Z = 16 or 17, 8 at Z = 33), and a valid profile can have any Z
from 16 to ``Z_MAX``. Every Z of that range must fit, or the encoder drops
blocks (its assertion "more whole blocks in a slot than lanes" fires). The
arrangements are below.

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - ``Z_MAX``
     - Worst Z
     - Blocks needed
     - Blocks per slot
     - Fits
   * - 8
     - 64
     - 17 and 33
     - 16 and 8
     - 16 and 8
     - Yes
   * - 4
     - 64
     - 17
     - 16
     - 8
     - No
   * - 8
     - 32
     - 17
     - 16
     - 8
     - No
   * - 16
     - 32
     - 17
     - 16
     - 16
     - Yes
   * - 16
     - 16
     - 16
     - 16
     - 16
     - Yes

``Z_MAX`` cannot go above 64, because the header and schedule fields keep the
widths of the layout configuration (``SHIFT_W`` of 6 bits). Sixteen lanes give
the encoder 64 extraction units in place of 32 and the gearbox 33 placers in
place of 17, but narrower blocks. With 16 lanes at ``Z_MAX`` 16 and the other
fields of the reduced configuration, counted once with wrappers that were not
kept, the encoder has 171,633 cells and the gearbox 65,836. That is a little
below the reduced configuration and still far above one layout. A
``COL_WEIGHT_MAX`` of 2, as in an earlier count of this kind, cannot hold the
parity column, so that configuration had no valid profile.

The repeated parts of the encoder (the block extraction, rotators, row
accumulators and back-substitution) and of the gearbox (the placers) are loops
and generate blocks inside the modules, not modules of their own. A slice
registered at both ends would therefore lay out a copy of that code rather
than the RTL, so no slice of them is set up. A slice would need that logic
split into submodules, and a whole module in one layout would need the line
width to follow the configuration. Neither change has been made.

The encoder's rotator and row loops pass slang's default unroll limit of
4,000, so ``syn/pnr/config.mk`` raises it for ``czf_encoder``,
``czf_encoder_reduced`` and ``czf_tx``.

``czf_tx_short_plan`` is laid out with the shared floorplan and flow settings,
and it passes. Its figures are below, as the flow reports them over both
corners, with the final slacks of each corner from the check.

.. list-table::
   :header-rows: 1

   * - Step
     - Cells
     - Setup slack
     - Hold slack
   * - Floorplan (ideal clock)
     - 3,926
     - 288.8
     - 21.8
   * - Detailed placement (ideal clock)
     - 4,267
     - 111.1
     - 37.5
   * - Clock tree synthesis
     - 4,292
     - 113.1
     - 37.7
   * - Global routing, after the flow's repair
     - 4,292
     - 91.5
     - 38.3
   * - Final, ``WC``
     - 4,292
     - 119.8
     - 50.2
   * - Final, ``BC``
     - 4,292
     - 640.9
     - 36.4

The flow's repair finds no hold violation after clock tree synthesis or
global routing, so the unit has no hold buffers. The routed clock tree
reaches the flops after 112.0 to 124.8 ps at ``WC`` and 57.2 to 64.8 ps at
``BC``. The worst setup path at ``WC`` runs from the input ``cw[0]`` to the
output ``plan[130]`` through the plan's selection, between the two port
delays, and the worst hold path at ``BC`` runs from ``place_q[7]`` back to its
own input. The detailed router took six iterations (886, 104, 46, 4, 4 and 0
violations) and 12 minutes, with a peak of 3.6 GB, and the whole run took
25 minutes on a machine shared with other jobs.

Known limits
------------

* ``czf_fifo`` is in no passing layout. Its first run, whole with its default
  parameters (eight bits, four entries), missed hold at ``BC`` by 4.0 ps on
  an output, and its second run, which repairs hold to 40 ps, stopped in clock
  tree synthesis when the hold repair reached the flow's buffer limit
  (``RSZ-0060``), because a unit of a few hundred cells gets an allowance of
  only a few dozen buffers. Both runs were of the earlier port constraints,
  and the unit has not been laid out with the current ones. The reset
  synchronizer passes with the current constraints and the flow's own repair.
* These modules are in no passing layout: ``czf_top``, ``czf_core``,
  ``czf_core_dp``, ``czf_output``, ``czf_dispatch``, ``czf_rx_framer``,
  ``czf_tx``, ``czf_tx_framer``, ``czf_encoder``, ``czf_tx_short_encoder``
  and ``czf_tx_gearbox``. Each is far past the size of one layout here, even
  at the smallest configuration its testbench can run, and its logic is not a
  set of submodules that can be laid out between registers. ``czf_top`` only
  connects the units. ``czf_dispatch`` is set up without its lane funnels
  (``czf_dispatch_shell``), whose two runs both stopped at the flow's buffer
  limit in the hold repair of clock tree synthesis, and
  ``czf_rx_framer`` is over the cell limit even without its correlators, late
  check and delivery stage. The core fits at the reduced
  configuration with every store in macros (31,744 cells after synthesis).
  Both runs of that layout (``make pnr-czf_core_reduced``) stopped in clock
  tree synthesis, the first at the buffer limit of the hold repair and the
  second when 16 hold buffers on the ``ibuf_llr`` inputs could not be placed
  after a hold repair that reached its margin.
* ``czf_core_reduced`` lays out stores of 4 to 16 words in macros of 128
  words, so its store area and the 218 ps read delay of the macros stand in for
  the flops of the RTL wrapper. ``make pnr-core-check`` runs the core
  testbench on that view, not on a netlist of the layout.
* Of the transmit modules only ``czf_tx_short_plan`` is laid out. At the
  smallest configuration the RTL allows, the encoder has 186,615 cells and the
  gearbox 68,299, and the framer (50,145) and the short encoder (196,382) take
  no width from the configuration. The line width, which sets all four sizes,
  is fixed by ``czf_tx_pkg`` (see Transmit side).
* The receive shells time the paths that cross a cut against the shared port
  constraints only. A passing shell says nothing about the path from the
  dispatcher's beat window through a lane funnel into its write register.
* ``czf_core_sched``, ``czf_core_unload`` and ``czf_core_check`` are laid out
  only in the reduced configuration, ``czf_cnu`` only as 8 of its 64 rows,
  ``czf_hunt`` only as a group of 8 start positions, and ``czf_rx_funnel``
  only inside ``czf_rx_check`` (512 to 128 sign bits).
* ``czf_output_half`` lays out ``czf_output`` with 128-bit lines, a
  configuration that no testbench runs, and it has not been laid out. The
  whole ``czf_output`` (``make pnr-czf_output``, 43,776 cells after
  synthesis, past the size of a layout here) and ``czf_funnel_stage`` are set
  up and have not been laid out either.
* The port delays are counted from one flop of each unit, so the far side of
  every port is taken to have the unit's own clock tree at each corner. A port
  check against another flop of the unit is off its budget by up to the skew
  of the tree (80 ps at ``WC`` in ``czf_profile``), and the far side of a
  small unit gets that unit's small tree (22 to 23 ps at ``BC`` in
  ``czf_reset_sync``). A unit with a slow and uneven tree, like the first run
  of ``czf_dispatch_shell`` (330 to 640 ps at ``WC``), would see port checks
  up to about 300 ps off their budgets.
* ``czf_core_ctrl`` and ``czf_qsn_stage`` pass only under earlier port
  constraints and have not been laid out with the current ones. The pass of
  ``czf_core_ctrl`` counted the port delays from ``port_clk`` with 230 ps of
  latency at both corners, so its input hold checks at ``BC`` ran about 100 ps
  looser than the 50 ps of minimum input delay, and the pass of
  ``czf_qsn_stage`` counted them from the ideal clock. ``czf_fifo``,
  ``czf_dispatch_shell`` and ``czf_core_reduced`` were not run again either,
  and ``make pnr`` has not been run as a whole.
* ``make test-hunt-group`` compares ``check_errors`` of ``czf_hunt_group`` only
  on a match, because the reference model gives the alignment-word error
  count of matches only.
* The FF libraries of the platform carry XOR and XNOR timing arcs that the SS
  libraries lack, and OpenSTA warns about them (``STA-1111``) when it links the
  two corners. The slacks at ``BC`` are taken as the flow reports them.
