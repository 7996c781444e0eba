Synthesis and timing
====================

``make synth`` synthesizes the units one at a time with Yosys and times each
netlist with OpenSTA at the ASAP7 slow corner against the 533 MHz clock. It
answers two questions: whether every pipeline stage fits 1.875 ns, and how many
cells each unit needs in the layout build (two cores, ``Z_MAX`` 64). You run it
from the repository root. Each run writes into ``build/syn/full/<run>/`` or
``build/syn/layout/<run>/``, and the target ends with a summary table and one
``TARGET`` line per run. The target fails when a run has a negative worst
slack (``MISS``) or when a report of a run is missing or cannot be parsed.
Runs are independent, so ``make -j 3 synth`` runs three at a time. The whole list takes several hours. A run repeats only when the
sources in its own file lists or the synthesis scripts change.

Method
------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - Yosys ``read_slang`` with ``SYNTHESIS`` defined, reading only the file
       lists of the unit's area (``rtl/common.f`` and ``rtl/core.f`` for the
       core parts)
   * - Synthesis
     - The coarse and fine steps of Yosys ``synth`` on the flattened unit,
       without its ``check`` pass and its generic ``abc``
   * - Cells
     - ASAP7 7.5-track RVT, slow corner NLDM (AO, INVBUF, OA, SIMPLE, SEQ)
   * - Mapping
     - ``dfflibmap``, then ``abc`` with the flow's ``abc_speed`` script and a
       1875 ps delay target
   * - Fanout
     - ``syn/buffer.py`` splits every net with more than 16 loads into a tree
       of ``BUFx4`` cells. No wires are estimated.
   * - Timing
     - OpenSTA, one ideal clock of 1875 ps, input and output delays of 400 ps
       (50 ps minimum), ``rst_n`` a false path, setup only
   * - RAM wrapper
     - Flops, as in ``rtl/common/czf_ram_1r1w.sv``, or the macro stand-in
       ``syn/czf_ram_1r1w_macro.sv``

The ``check`` pass of ``synth`` takes tens of minutes on the wide row loops of
the core, so it is left out. ``make elab`` runs the structural checks on the
whole design instead.

abc leaves flop outputs unbuffered, and some drive thousands of pins (the shift
of a QSN, the first-group select of the two-minimum search). Timed as they come
out of abc, those nets show slacks of minus 26 ns. ``syn/buffer.py`` builds the
trees a placer would build, so the figures below are pre-placement estimates
with ideal wires. OpenROAD ``repair_design -pre_placement`` does the same job
but had not finished after 15 minutes on a 230,000-cell unit, so it is not used.
abc's own buffering of moderate fanouts remains, and it often uses chains of
weak ``HB1xp67`` cells, which cost up to 900 ps on a static input such as ``z``
or ``offset``. Sizing after placement is expected to remove those chains.

The stand-in keeps the wrapper's read register, read enable and write-through
select, replaces the array by one word of flops and ends the address and
enable pins in flops, as at a macro's inputs. It is used where the arrays
would be macros in any real build (the full-size datapath) and where the
flop arrays would not fit the machine.

A run can cut a part out of its unit and time it in a run of its own
(``SYN_BLACKBOX_<run>`` in ``syn/syn.mk``). Yosys reads the part as a black
box and turns its pins into ports of the unit with the same port delays as
every other port. ``cut.txt`` in the run folder gives the latest arrival at
the part's inputs and the worst path from its outputs. The receive framer is
timed this way (``czf_rx_framer_shell`` without ``czf_hunt``), because the
whole unit took 7,668 s of Yosys at the layout size, and so is the full-size
dispatcher (``czf_dispatch_shell`` without its lane funnels).

The 400 ps port delays leave 1075 ps for a path from an input to an output.
On a core part most ports face a flop on the other side, so that budget is
pessimistic there. The table therefore gives the worst path between flops
beside the worst path overall, and the paths across the parts are timed in the
whole core at the layout size.

Runs
----

.. list-table::
   :header-rows: 1

   * - Run
     - Configuration
     - RAM wrapper
     - Checks
   * - ``full/czf_qsn``
     - Full size, 256 x 8 bits
     - None
     - Rotation of stage A, ports to ports
   * - ``full/czf_cnu``
     - Full size
     - None
     - First compare level (B1) and the rest of the two-minimum search (B2)
   * - ``full/czf_core_ctrl``
     - Full size
     - None
     - Stage I, pass-two control, flags, unload sequencing
   * - ``full/czf_core_dp_lanes2``
     - Full size with ``LANES`` 2 and ``NB_MAX`` 16, so each lane keeps its
       full size and eight column words
     - Stand-in
     - Stages A, B1, B2 (one lane pair) and C of the datapath
   * - ``full/czf_core_unload``
     - Full size
     - Stand-in
     - Unload rotation and bit count
   * - ``full/czf_hunt``
     - Full size
     - None
     - Hunt correlators
   * - ``full/czf_encoder``
     - Full size
     - None
     - Encoder with its rotators, whole
   * - ``full/czf_encoder_lanes2``
     - Full size with ``LANES`` 2 and ``NB_MAX`` 16, so each lane keeps its
       full width, eight column words and eight entries per column
     - None
     - Placement, extraction, column table, rotation and accumulation of two
       lanes, and the parity fold, prefix and back-substitution
   * - ``full/czf_encoder_weight2``
     - Full size with ``COL_WEIGHT_MAX`` 2
     - None
     - Placement, extraction and column table of all eight lanes, two
       rotations per lane
   * - ``layout/czf_encoder``
     - Layout size
     - None
     - The whole encoder, with every lane and every column entry
   * - ``full/czf_rx_framer_shell``, ``layout/czf_rx_framer_shell``
     - Full size, layout size
     - Flops
     - Receive framer with ``czf_hunt`` cut out
   * - ``full/czf_dispatch_shell``, ``full/czf_dispatch_funnel``
     - Full size
     - Flops
     - Dispatcher with its eight lane funnels cut out, and one lane funnel
       (``czf_rx_funnel`` from 512 to 256 LLRs)
   * - ``full/czf_profile_macro``
     - Full size
     - Stand-in
     - Profile table with its four profile arrays behind the stand-in
   * - ``full/czf_tx_framer``, ``full/czf_tx_gearbox``,
       ``full/czf_rx_framer``, ``full/czf_dispatch``, ``full/czf_output``,
       ``full/czf_regs``
     - Full size
     - Flops
     - The other units
   * - ``layout/czf_core_macro``
     - Layout size
     - Stand-in
     - The whole core, with every path between control and datapath
   * - ``layout/czf_ram_<store>``
     - Layout size, one shape per store
     - Flops
     - Cells of one flop array
   * - ``layout/czf_ram_<store>_macro``
     - Layout size, one shape per store
     - Stand-in
     - Cells of the stand-in, to subtract from ``layout/czf_core_macro``
   * - ``layout/czf_tx``, ``layout/czf_rx_framer``, ``layout/czf_dispatch``,
       ``layout/czf_output``, ``layout/czf_regs``, ``layout/czf_profile``
     - Layout size
     - Flops
     - Cell counts of the other units

The whole ``czf_core`` and ``czf_top`` are not synthesized at full size,
because the full-size datapath with two of its eight lanes already has 572,143
cells, and a whole core would not finish on this machine in reasonable time.
The core is timed by its parts at full size and as a whole at the layout size.

Results
-------

Cells, flops and area are Yosys's figures after mapping and before buffering,
and slacks are taken after buffering. The RTL column says which sources each
netlist came from. "Final" marks a run made on the RTL of this release, or
on RTL that differs from it only in comments, formatting and assertions.
"Unchanged" marks an earlier run whose sources have not changed since, and
"Older" marks a netlist whose sources have changed since its run, with the
change. The RAM wrapper runs are in the table of layout cell counts. A run
missing from the table was not made (see the last section).

``full/czf_hunt`` and both framer shell runs were made again after the count
of alignment word mismatches moved into ``czf_pkg`` as a shared function. They
gave the same cells, flops and slacks as before the move. Both shell runs
were made once more after the framer gained its stale marks for a hold out of
lock, which added six flops and cost 47.4 ps on the worst path at the layout
size and 7.5 ps at full size.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (ps)
     - Flop to flop (ps)
     - RTL
   * - ``full/czf_qsn``
     - 117,024
     - 0
     - 8,910
     - 90.0
     - no flops
     - Unchanged
   * - ``full/czf_cnu``
     - 228,874
     - 22,018
     - 24,143
     - 104.0
     - 467.4
     - Unchanged
   * - ``full/czf_core_ctrl``
     - 29,642
     - not recorded
     - not recorded
     - 109.4
     - not recorded
     - Unchanged
   * - ``full/czf_core_dp_lanes2``
     - 572,143
     - 50,176
     - 58,604
     - 302.3
     - 622.2
     - Final
   * - ``full/czf_core_unload`` (contains the final check)
     - 306,761
     - not recorded
     - not recorded
     - 220.3
     - not recorded
     - Unchanged
   * - ``full/czf_core_check``
     - 148,607
     - not recorded
     - not recorded
     - 622.5
     - not recorded
     - Unchanged apart from assertions
   * - ``full/czf_hunt``
     - 278,282
     - 8,474
     - 28,712
     - 476.4
     - 1,098.3
     - Final
   * - ``full/czf_encoder``
     - 1,407,291
     - 53,419
     - 132,022
     - 468.3
     - 665.5
     - Final
   * - ``full/czf_encoder_lanes2`` (two of eight lanes)
     - 437,885
     - 26,817
     - 43,871
     - 562.9
     - 755.7
     - Final
   * - ``full/czf_encoder_weight2`` (two column entries)
     - 553,014
     - 31,403
     - 53,769
     - 422.3
     - 639.1
     - Final
   * - ``full/czf_tx_short_encoder``
     - 172,844
     - not recorded
     - 14,981
     - 679.9
     - not recorded
     - Unchanged
   * - ``full/czf_tx_framer``
     - 46,981
     - 2,537
     - 4,326
     - 111.3
     - 316.4
     - Final
   * - ``full/czf_tx_gearbox``
     - 145,938
     - 4,447
     - 12,238
     - 476.1
     - 476.1
     - Final
   * - ``full/czf_rx_framer_shell`` (without ``czf_hunt``)
     - 65,406
     - 13,169
     - 8,258
     - 794.6
     - 934.0
     - Final
   * - ``full/czf_dispatch_shell`` (without the lane funnels)
     - 60,330
     - 13,344
     - 7,737
     - 188.2
     - 434.8
     - Final
   * - ``full/czf_dispatch_funnel`` (one lane funnel, 512 to 256 LLRs)
     - 37,323
     - 0
     - 2,930
     - 494.6
     - no flops
     - Final
   * - ``full/czf_output``
     - 93,068
     - 4,117
     - 8,197
     - 661.1
     - 767.9
     - Final
   * - ``full/czf_regs``
     - 9,180
     - 1,750
     - 1,196
     - 549.8
     - 961.8
     - Final
   * - ``full/czf_profile_macro``
     - 16,223
     - 2,032
     - 1,810
     - 439.6
     - 712.3
     - Final
   * - ``layout/czf_core_macro``
     - 539,960
     - 51,234
     - 55,951
     - 99.5
     - 387.4
     - Final
   * - ``layout/czf_encoder``
     - 441,998
     - 23,155
     - 42,193
     - 446.8
     - 648.7
     - Final
   * - ``layout/czf_rx_framer``
     - 379,374
     - 20,644
     - 39,755
     - 794.2
     - 794.2
     - Older, before the changes to ``czf_rx_align`` and to ``rx_idle``
   * - ``layout/czf_rx_framer_shell`` (without ``czf_hunt``)
     - 66,455
     - 13,159
     - 8,297
     - 811.5
     - 1,025.2
     - Final
   * - ``layout/czf_dispatch``
     - 245,748
     - 5,608
     - 20,248
     - 264.0
     - 527.6
     - Final
   * - ``layout/czf_output``
     - 40,982
     - 3,867
     - 4,171
     - 686.5
     - 875.9
     - Final
   * - ``layout/czf_profile``
     - 172,072
     - not recorded
     - not recorded
     - 374.4
     - not recorded
     - Unchanged
   * - ``layout/czf_regs``
     - 9,226
     - not recorded
     - not recorded
     - 513.3
     - not recorded
     - Unchanged

Every run on the final RTL meets 1.875 ns at the slow corner. The transmit
framer had missed by 177.6 ps before its short plan was moved a cycle ahead
(see Failing paths and changes). The core control path of an earlier run
(``z`` to ``issue_rotation``, -5.9 ps) has 109.4 ps of slack in the row above.

Run time and memory
~~~~~~~~~~~~~~~~~~~

The table gives the runs made on the final RTL of the core and the encoder.
The time is that of Yosys alone (``seconds.txt``), and the peak memory is the
largest resident set of the run's ``make`` job, taken with
``/usr/bin/time -v``. The two schedule copy runs shared one job. Each ran on
the shared 8-core machine beside other jobs.

.. list-table::
   :header-rows: 1

   * - Run
     - Yosys (s)
     - Peak memory (GB)
     - Worst path start
     - Worst path end
   * - ``layout/czf_core_macro``
     - 1,821
     - 3.0
     - ``hdr[162]`` (input)
     - ``u_dp.g_lane[0].app_data[57]``
   * - ``full/czf_core_dp_lanes2``
     - 1,692
     - 3.1
     - ``offset[0]`` (input)
     - ``g_lane[0].app_data[1196]``
   * - ``layout/czf_ram_queue``
     - 30
     - 0.2
     - ``rd_addr[0]`` (input)
     - ``rd_data[562]`` register
   * - ``layout/czf_ram_queue_macro``
     - 6
     - 0.2
     - ``wr_en`` (input)
     - ``rd_data[386]`` register
   * - ``full/czf_encoder_lanes2``
     - 1,352
     - 1.8
     - ``hdr[171]`` (input, ``kb``)
     - ``par_a`` register
   * - ``full/czf_encoder_weight2``
     - 1,689
     - 2.2
     - ``hdr[190]`` (input, ``z``)
     - A profile constant register, fed from ``z`` through ``split_d``
   * - ``layout/czf_encoder``
     - 1,440
     - 2.1
     - ``hdr[173]`` (input, ``kb``)
     - ``par_a`` register
   * - ``layout/czf_ram_layer_copy``
     - 181
     - 0.3
     - ``rd_addr[1]`` (input)
     - ``rd_data[516]`` register
   * - ``layout/czf_ram_layer_copy_macro``
     - 9
     - 0.3
     - ``rd_en`` (input)
     - ``rd_data[610]`` register

Cut parts
~~~~~~~~~

``czf_hunt`` depends only on ``LINE_W`` and ``AW_MAX``, which are the same in
both configurations, so ``full/czf_hunt`` stands for both sizes. Its outputs
come straight from flops. The latest arrival at its inputs in the framer shell
is up to 280.4 ps later than the 400 ps the hunt run assumes, on the stage
enables of the correlators. Every path of ``full/czf_hunt`` from an input has
at least 476.4 ps of slack, so a path through the cut keeps about 196.0 ps or
more.
This is an estimate, because the buffer trees of these inputs in the whole
unit differ from the trees of the two runs.

The dispatcher cuts out its eight lane funnels, which are pure multiplexer
trees. Their inputs (the two-beat window and the lane offsets) come from
flops and arrive at 100.0 ps in ``full/czf_dispatch_shell``. One funnel
takes at most 580.4 ps from port to port, because its run leaves 494.6 ps of
the 1075 ps port budget. The funnel outputs reach the input buffer write
registers 33.1 ps after they arrive, so the path through a funnel keeps about
1,133 ps. ``layout/czf_dispatch`` times the whole dispatcher with its funnels
at the layout size, and its worst path (264.0 ps) runs from the input
``beat`` into a control flop, as does the worst path of the full-size
shell (188.2 ps).

Encoder parts
~~~~~~~~~~~~~

``czf_encoder`` is a single module without instances, so no part of it can be
cut out as a black box. The whole run at full size (``full/czf_encoder``)
took 11,566 s of Yosys on a machine shared with layouts, 5,781 s of it in the
technology mapping of ``abc``, and about 7.3 GB of memory with ``abc``. It
meets 1.875 ns with 468.3 ps of slack, on the path from the input ``hdr[173]``
(``kb``) into a register, and its worst path between flops keeps 665.5 ps.
The three runs of the same RTL with smaller parameters below were made while
the whole run did not fit the machine. They have no cut ports, so there are no
paths across a cut to add, and they give the slack of each register group.

For every encoder run ``make synth`` writes ``stages.txt`` beside the netlist
(``syn/stages.tcl``). It gives the worst path that starts at each register
group, ends at it (the groups named "into"), or starts or ends at a port
group. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers or ports
     - ``full/czf_encoder_lanes2``
     - ``full/czf_encoder_weight2``
     - ``layout/czf_encoder``
     - ``full/czf_encoder``
   * - hdr
     - Input ``hdr``
     - 562.9
     - 422.3
     - 446.8
     - 468.3
   * - slot
     - Inputs ``slot``, ``slot_valid``
     - 1,237.5
     - 1,242.3
     - 1,237.4
     - 1,237.3
   * - schedule
     - Inputs ``sched_entry``, ``sched_valid``
     - 989.9
     - 979.4
     - 1,059.3
     - 956.0
   * - release
     - Input ``bank_release``
     - 744.4
     - 692.1
     - 733.4
     - 550.6
   * - outputs
     - Every output
     - 744.4
     - 692.1
     - 733.4
     - 550.6
   * - placement
     - ``e0``
     - 857.4
     - 688.0
     - 671.8
     - 703.7
   * - carry
     - ``carry_q``
     - 1,700.7
     - 1,700.7
     - 1,699.0
     - 1,700.7
   * - extraction
     - ``e1_*``
     - 902.0
     - 752.3
     - 938.7
     - 781.7
   * - table
     - ``g_table[*].lane_table``
     - 1,083.5
     - 1,071.4
     - 1,068.1
     - 1,127.3
   * - rotation
     - ``e2_*``
     - 1,086.4
     - 1,081.8
     - 1,205.2
     - 1,073.8
   * - into_rotated
     - Paths into ``e3_rot``
     - 791.4
     - 698.8
     - 705.9
     - 635.5
   * - accumulation
     - ``e3_*``
     - 1,227.3
     - 1,227.3
     - 1,059.2
     - 1,144.0
   * - into_parity
     - Paths into ``p1_p``, ``p1_prefix``
     - 755.7
     - 639.1
     - 648.7
     - 665.5
   * - substitution
     - ``p1_p``, ``p1_prefix``
     - 1,012.6
     - 960.5
     - 1,009.6
     - 956.3

The placement of a slot into column blocks, the extraction and the column
table do not depend on the column weight, so ``full/czf_encoder_weight2``
times them exactly as in the full-size encoder, with all eight lanes at
``Z_MAX`` 256. Every rotator is the same circuit, and
``full/czf_encoder_lanes2`` has all eight rotations of a lane. The fold,
prefix and back-substitution depend on neither parameter and are timed at
full size in both runs. The worst path of the three runs is in
``full/czf_encoder_weight2``: 422.3 ps from ``hdr[190]`` (bit 2 of ``z``)
into a profile constant register through 19 cells. Its worst path between
flops (639.1 ps) runs from ``quad_q`` through the fold and the prefix into
``p1_p[57]`` through 23 cells.

The parts could only estimate three groups at full size: the accumulation of
all 64 rotated blocks into each row, the stall enable ``adv`` with four times
the rotated block registers of ``full/czf_encoder_weight2``, and the search
for ``a`` and ``x`` over every lane and entry of column ``kb``. The whole run
times them. The accumulation keeps 1,144.0 ps (the estimate was about
1,000 ps), the search keeps 468.3 ps from ``hdr[173]`` (bit 4 of ``kb``),
which is the worst path of the encoder, and no register group keeps less.
Note that abc maps each run on its own, so the same logic can come out some
100 ps apart between runs (the fold and prefix into ``p1_p`` gave 755.7 ps,
639.1 ps and 665.5 ps).

Decoder core stages
~~~~~~~~~~~~~~~~~~~

Every path between flops of the core fits 1.875 ns at the slow corner, in the
parts at full size and in the whole core at the layout size.

.. list-table::
   :header-rows: 1

   * - Stage
     - Run
     - Result
   * - I
     - ``full/czf_core_ctrl``, ``layout/czf_core_macro``
     - Flop to flop 585.7 ps at full size. The path from ``c_word`` to
       ``issue_rotation`` has 106.0 ps within the 1075 ps port budget.
   * - A
     - ``full/czf_core_dp_lanes2``, ``full/czf_qsn``
     - The QSN takes 985 ps from port to port, and every path between flops in
       the datapath has at least 622.2 ps. The worst of them runs from the
       stage A rotation (``a_rotation``) to the B1 APP register of lane 1.
   * - B1
     - ``full/czf_core_dp_lanes2``
     - The subtraction, magnitude and first compare level lie between flops of
       the datapath, with at least 622.2 ps
   * - B2
     - ``full/czf_cnu``
     - Flop to flop 467.4 ps over eight lanes. The path from the B2 registers
       to the ``min2`` output has 104.0 ps within its 400 ps output budget.
   * - C
     - ``full/czf_core_dp_lanes2``
     - At least 622.2 ps between flops. The worst port path (302.3 ps) runs
       from ``offset`` to the APP read register of lane 0.
   * - Whole core
     - ``layout/czf_core_macro``
     - Flop to flop 387.4 ps, through 26 cells into the APP read register of
       lane 3 (``u_dp.g_lane[3].app_data``). Its start is a flop with an
       asynchronous reset whose name mapping removed. The worst path
       (99.5 ps) starts at ``hdr[162]``, bit 2 of ``offset``, and ends at
       the APP read register of lane 0. Two tree buffers, an inverter and
       four abc buffers take 426 ps of it before the logic.

Failing paths and changes
-------------------------

Stage I read rotation
~~~~~~~~~~~~~~~~~~~~~

Before the change ``full/czf_core_ctrl`` failed by 349.0 ps from ``c_word[3]``
(input) to ``issue_rotation[15]`` (output), through 28 cells and 1424 ps of
logic: the compare of ``c_word`` with each column word, the free test of each
slot, the first-free pick over eight slots, the mux of the picked column word,
the committed rotation of that word and the subtraction modulo ``Z``.
``czf_core_ctrl`` now computes the rotation and the source of every slot beside
the pick and selects the picked one at the end. The path has 106.0 ps of slack
after the change. The function is unchanged, ``make test-core`` passes (27
passed, 0 failed) and the schedule is untouched, with pass two still at
``tlast + 4``.

Header to stage I
~~~~~~~~~~~~~~~~~

``z`` fans out to the 64 slot rotations of ``czf_core_ctrl``, and abc can
drive it through a chain of ``HB1xp67`` buffers before the logic. The path from
``z`` to ``issue_rotation`` meets its port budget in the run of the table
(worst slack of ``full/czf_core_ctrl`` 109.4 ps), and every header path of
``layout/czf_core_macro`` passes. ``z`` is the active header, held in a
register that changes only while the core is idle, so the RTL is left as it
is.

Transmit short plan
~~~~~~~~~~~~~~~~~~~

``full/czf_tx_framer`` missed by 177.6 ps after the short codeword plan was
added. The path ran from the sequencer state through ``czf_tx_short_plan`` to
``pay_cnt`` of the planned piece and arrived at 2,024 ps. It held the start
plus each codeword's offset, the clip of each systematic run to the beat, the
clip of the alignment word, the three payload counts and their sum. The same
logic in 12-bit arithmetic gave -190 ps.

The plan now registers each codeword's positions, its clipped bounds, their
lengths and the compares against the beat whenever the sequencer steps,
computed from the base of the next beat. In the beat's own cycle only
selections and the sum of three 9-bit counts remain. The worst path has
160.3 ps of slack (from ``ctrl.tx_enable`` through the stop decision into the
sequencer state) and the worst path between flops 432.5 ps. The pieces and
their cycles are meant to be unchanged. An assertion checks the registered
positions against the base. ``make test-tx`` passes in both builds (25 and
39 cases, every line-rate case at 100 %), and ``make test-top-layout`` (9
cases) and ``make test-top`` (36 cases) pass.

With the boundary decided at the payload input, the worst path runs from the
``ctrl`` input port (the enable) through the start of the sequencer into the
registered plan state with 111.3 ps of slack, and the worst path between flops
has 316.4 ps. The gearbox, with the refill rule for a released
parity bank, has 476.1 ps between flops.

No run of the tables above has a negative slack.

Layout cell counts
------------------

Every store of a core sits behind ``czf_ram_1r1w``. The table gives each
shape at the layout size with the cells of one wrapper as flops and as the
stand-in.

.. list-table::
   :header-rows: 1

   * - Store
     - Words x bits
     - Per core
     - Cells as flops (flops)
     - Cells as stand-in
   * - Input LLR buffer
     - 8 x 320
     - 8
     - 14,219 (2,880)
     - 2,568
   * - APP
     - 8 x 512, write-through
     - 8
     - 23,452 (4,608)
     - 5,357
   * - Check sign
     - 64 x 64
     - 8
     - 21,312 (4,160)
     - 526
   * - Channel sign, output buffer and final check hard decisions
     - 8 x 64
     - 24
     - 2,856 (576)
     - 520
   * - Q buffer
     - 8 x 652, write-through
     - 8
     - 30,368 (5,868)
     - 6,821
   * - Check min
     - 16 x 1088
     - 1
     - 98,542 (18,496)
     - 8,714
   * - Schedule
     - 16 x 660
     - 1
     - 59,510 (11,220)
     - 5,290
   * - Schedule copy of the final check
     - 16 x 612
     - 1
     - 55,773 (10,404)
     - 4,906

The schedule copy (``layout/czf_ram_layer_copy``) and the Q buffer
(``layout/czf_ram_queue``) are the shapes synthesized on the final RTL. The
other shapes come from earlier runs of the same wrapper and stand-in sources,
which have not changed since. The stand-in of the Q buffer has 501 cells more
at eight words than it had at nine (6,320), with two flops fewer. abc maps
its read and write-through select differently, and the difference is left as
it is.

One core at the layout size therefore holds 997,177 cells (194,072 flops) in
flop arrays, and its stand-ins have 153,566 cells. ``layout/czf_core_macro``
has 539,960 cells, which leaves 386,394 cells of logic outside the arrays. A
core with flop arrays would come to about 1.38 million cells. Every store is
above 1 kbit except the 8 x 64 arrays (512 bits each), so nearly all of the
997,177 cells move into macros in the layout build, but the logic alone is
still far past the 40,000 cells that a layout unit may have. The core must be laid out as slices.

The other units measured at the layout size are ``czf_rx_framer`` (379,374
cells on older RTL, 66,455 without ``czf_hunt`` on the final RTL),
``czf_dispatch`` (245,748 cells), ``czf_profile`` (172,072 cells, with its
four profile tables of 512 x 15 bits in 30,720 flops),
``czf_output`` (40,982 cells) and ``czf_regs`` (9,226 cells). Only
``czf_regs`` is below 40,000 cells. The
profile tables are above 1 kbit, and with them in 16 register-file macros
``czf_profile`` comes to 18,553 cells in the synthesis step of
``make pnr-czf_profile`` (see Layout, Units).

A flat synthesis of the layout core with flop arrays was also started. It
reached 775,463 generic Yosys cells with 197,953 flops before mapping, and
abc had not finished after 80 minutes, so it was stopped and no timing was
taken from it.

Not run or not checked
----------------------

* The full-size ``czf_core`` and ``czf_top``, for the reason given above.
* The whole ``czf_rx_framer`` at either size on the final RTL, because the
  layout-size run took 7,668 s. The framer is timed by its parts instead
  (see Cut parts). The layout row comes from the RTL before the changes to
  ``czf_rx_align`` and to ``rx_idle``.
* The whole ``czf_dispatch`` at full size, which would hold eight funnels of
  37,323 cells beside the rest. It is timed by its parts (see Cut parts).
* ``layout/czf_tx`` has not been run.
* Hold timing, wire delay, clock skew and the recovery of the asynchronous
  resets. The layouts check these for the units they cover (see Layout,
  Results).
