Synthesis and timing
====================

``make synth`` synthesizes the units one at a time with Yosys and times each
netlist with OpenSTA at the ASAP7 slow corner against the 533 MHz clock. It
answers two questions: whether every pipeline stage fits 1.875 ns, and how many
cells each unit needs in the layout build (two cores, ``Z_MAX`` 64). You run it
from the repository root. Each run writes into ``build/syn/full/<run>/`` or
``build/syn/layout/<run>/``, and the target ends with a summary table and one
``TARGET`` line per run. Runs are independent, so ``make -j 3 synth`` runs three
at a time. The whole list takes several hours, and the full-size encoder alone
took 6,508 s of Yosys on a shared 8-core machine. A run repeats only when the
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
     - Encoder with its rotators
   * - ``full/czf_tx_framer``, ``full/czf_tx_gearbox``,
       ``full/czf_rx_framer``, ``full/czf_dispatch``, ``full/czf_output``,
       ``full/czf_regs``, ``full/czf_profile``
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
because the full-size datapath with two of its eight lanes already has 579,161
cells, and a whole core would not finish on this machine in reasonable time.
The core is timed by its parts at full size and as a whole at the layout size.

Results
-------

Cells, flops and area are Yosys's figures after mapping and before buffering,
and slacks are taken after buffering. The RAM wrapper runs are in the table of
layout cell counts. A run missing from both tables was not made (see the last
section).

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (ps)
     - Flop to flop (ps)
   * - ``full/czf_qsn``
     - 117,024
     - 0
     - 8,910
     - 90.0
     - no flops
   * - ``full/czf_cnu``
     - 228,874
     - 22,018
     - 24,143
     - 104.0
     - 467.4
   * - ``full/czf_core_ctrl``
     - 29,363
     - 1,872
     - 2,856
     - -5.9
     - 585.7
   * - ``full/czf_core_dp_lanes2``
     - 579,161
     - 49,677
     - 58,993
     - 353.7
     - 665.8
   * - ``full/czf_core_unload``
     - 162,917
     - 8,723
     - 14,783
     - 263.1
     - 491.0
   * - ``full/czf_hunt``
     - 278,282
     - 8,474
     - 28,712
     - 476.4
     - 1,098.3
   * - ``full/czf_encoder``
     - 1,335,758
     - 48,850
     - 125,234
     - 559.0
     - 771.1
   * - ``full/czf_tx_framer``
     - 32,131
     - 2,048
     - 3,014
     - 509.3
     - 747.6
   * - ``full/czf_tx_gearbox``
     - 137,465
     - 3,746
     - 11,425
     - 456.4
     - 456.4
   * - ``full/czf_output``
     - 86,878
     - 4,110
     - 7,710
     - 570.4
     - 727.5
   * - ``full/czf_regs``
     - 9,096
     - 1,750
     - 1,192
     - 494.8
     - 915.2
   * - ``layout/czf_core_macro``
     - 509,463
     - 48,353
     - 52,819
     - 9.9
     - 375.6
   * - ``layout/czf_rx_framer``
     - 379,374
     - 20,644
     - 39,755
     - 794.2
     - 794.2
   * - ``layout/czf_dispatch``
     - 146,593
     - 5,557
     - 12,778
     - 763.2
     - 949.2
   * - ``layout/czf_output``
     - 41,036
     - 3,860
     - 4,164
     - 707.1
     - 878.2
   * - ``layout/czf_profile``
     - 173,351
     - 32,622
     - 21,787
     - 427.6
     - 697.8
   * - ``layout/czf_regs``
     - 9,149
     - 1,746
     - 1,195
     - 472.8
     - 946.6

The netlist of ``full/czf_core_dp_lanes2`` comes from the first version of
``syn/synth.tcl``, which ran the whole Yosys ``synth`` including its generic
``abc`` before the mapped ``abc``. Its timing comes from the current buffering
and timing steps. The netlist of ``full/czf_encoder`` was synthesized from the
version of ``czf_encoder.sv`` before its last change, so its figures must be
measured again. The hunt correlators and the encoder with its rotators fit the
cycle with more than 450 ps to spare.

Runs after the last changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The final check, the short transmit path and the layout start-up changed the
RTL of several units after the table above was made. These runs were made on
the changed RTL. Every other row of the table above predates the changes of its
unit (the encoder, gearbox and hunt, the output unit, the receive framer and
dispatcher, and the whole core at the layout size) and must be run again.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Worst slack (ps)
   * - ``full/czf_core_ctrl``
     - 29,642
     - 109.4
   * - ``full/czf_core_unload`` (contains the final check)
     - 306,761
     - 220.3
   * - ``full/czf_core_check``
     - 148,607
     - 622.5
   * - ``full/czf_tx_short_encoder``
     - 172,844
     - 679.9
   * - ``full/czf_tx_framer``
     - 45,397
     - -177.6
   * - ``layout/czf_profile``
     - 172,072
     - 374.4
   * - ``layout/czf_regs``
     - 9,226
     - 513.3

The transmit framer misses by 177.6 ps on a path from the codeword start
through the short plan to the payload count. The core control path of the
earlier table (``z`` to ``issue_rotation``, -5.9 ps) now has 109.4 ps of
slack.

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
       the datapath has at least 665.8 ps
   * - B1
     - ``full/czf_core_dp_lanes2``
     - The subtraction, magnitude and first compare level lie between flops of
       the datapath, with at least 665.8 ps
   * - B2
     - ``full/czf_cnu``
     - Flop to flop 467.4 ps over eight lanes. The path from the B2 registers
       to the ``min2`` output has 104.0 ps within its 400 ps output budget.
   * - C
     - ``full/czf_core_dp_lanes2``
     - At least 665.8 ps between flops. The worst port path (353.7 ps) runs
       from ``offset`` through the new message and the APP write-through.
   * - Whole core
     - ``layout/czf_core_macro``
     - Flop to flop 375.6 ps. The worst path (9.9 ps) starts at
       ``hdr[161]``, bit 1 of ``offset``, and spends 880 ps in abc's buffer
       chain before the message logic.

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

``full/czf_core_ctrl`` misses its port budget by 5.9 ps from ``z[3]`` to
``issue_rotation[52]``. ``z`` fans out
to the 64 slot rotations, and abc drives it through six ``HB1xp67`` buffers in
a row (670 ps) before nine cells of logic. ``z`` is the active header, held in
a register that changes only while the core is idle, and every header path of
``layout/czf_core_macro`` passes. The RTL is left as it is, and the path should
be checked again after placement.

No other run has a negative slack.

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
   * - Channel sign and output buffer
     - 8 x 64
     - 16
     - 2,856 (576)
     - 520
   * - Q buffer
     - 9 x 652, write-through
     - 8
     - 35,083 (6,520)
     - 6,320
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

One core at the layout size therefore holds 956,276 cells (184,276 flops) in
flop arrays. ``layout/czf_core_macro`` has 509,463 cells, of which 140,492
belong to the stand-ins, which leaves 368,971 cells of logic outside the
arrays. A core with flop arrays would come to about 1.33 million cells. Every
store is above 1 kbit except the 8 x 64 channel sign and output buffer arrays
(512 bits each), so nearly all of the 956,276 cells move into macros in the
layout build, but the logic alone is still far past the 40,000 cells that a
layout unit may have. The core must be laid out as slices.

The other units measured at the layout size are ``czf_rx_framer`` (379,374
cells), ``czf_dispatch`` (146,593 cells), ``czf_profile`` (173,351 cells and 32,622 flops, of which 30,720 hold
its four profile tables of 512 x 15 bits), ``czf_output`` (41,036 cells) and
``czf_regs`` (9,149 cells). Only ``czf_regs`` is below 40,000 cells. The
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
* Runs not made: the full-size ``czf_rx_framer``, ``czf_dispatch`` and
  ``czf_profile``, and the layout-size ``czf_tx``. Their slacks and cell
  counts are unknown. ``make synth`` runs them. The layout-size
  ``czf_rx_framer`` took 7,668 s of Yosys on the shared machine, and the
  full-size one can be expected to take as long, because the two
  configurations differ there only in the widths that depend on ``Z_MAX``.
* The full-size ``czf_encoder`` netlist is stale, as described above.
* Hold timing, wire delay, clock skew and the recovery of the asynchronous
  resets. The layouts check these for the units they cover (see Layout,
  Results).
