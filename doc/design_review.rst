Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later from the same documents.
Each row below gives a failing case that was shown on the plan, its severity,
the fix and the test or run that covers it. What those tests gave on the RTL
is listed under Results.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - The layer-to-layer loop was one cycle longer than claimed. The next
       layer issued a shared column while C of the previous layer still held
       its scoreboard bit, and a macro bank returns old data when a read and a
       write meet on one edge, so every transition stalled.
     - high
     - Stage I treats a column written by C in the same cycle as free and takes
       its rotation from C. A claim wins over a clear. The APP bank is
       write-through.
     - ``make test-core``: two layers sharing one column per lane, and the
       cycles per iteration of the default code. Core assertion: no A-stage
       read of a column with a write in flight. ``make formal``: the
       scoreboard job.
   * - 2
     - Stage B (subtract, magnitude, two-minimum over eight lanes and the
       running merge) is about twice the cycle. Split, the loop has four
       stages, and base-row order then stalls at every transition.
     - high
     - B is split into B1 and B2. Profiles carry a layer processing order.
     - ``make synth`` timing of the core stages at the slow corner.
       ``make test-core`` cycles per iteration.
   * - 3
     - The simple schedule rules do not prevent stalls between layers two
       apart.
     - medium
     - The default code generator contains a cycle model of the core schedule
       and keeps only codes within 30 cycles per iteration.
     - ``make code-check`` and ``make test-core``: the generator's count equals
       the measured count.
   * - 4
     - Early stop cancelled layers that had claimed scoreboard bits, so the
       next codeword never issued. Rotations recorded at claim would also have
       unloaded a bad payload marked good.
     - high
     - Cancellation releases claims. Scoreboard and per-column state are
       cleared at codeword start. The committed rotation changes only in C.
     - ``make test-core``: back-to-back codewords stopping at every layer
       position. Core assertion: scoreboard empty at unload.
   * - 5
     - A receive profile switch while unlocked happened at once and overwrote
       the schedules of cores still decoding.
     - high
     - The switch always waits for every core to drain.
     - ``make test-top``: switch requested in the cycle after loss of lock with
       every core busy.
   * - 6
     - The alignment length was checked against ``k`` only at profile
       selection, so a longer word written later overflowed the systematic
       positions.
     - medium
     - The check also runs when the length is written and when a side is
       enabled.
     - ``make test-top``: register test of the three refusals.
   * - 7
     - The encoder and receive path ran at Z bits per cycle, so small-Z
       profiles could not carry the line.
     - medium
     - The encoder takes 256 payload bits per cycle for every Z. The
       dispatcher writes up to eight blocks per cycle.
     - ``make test-tx`` line-rate tests at Z = 17, 64, 100 and 256.
       ``make test-top`` receive rate tests at Z = 64 and 128.
   * - 8
     - Encoder double buffering put two blocks per cycle on a one-block line,
       and the ``p`` rotation had no rotator.
     - medium
     - One accumulator set, payload paused only while parity occupies the
       line, and a rotator of its own for ``p``.
     - ``make test-tx``: full-rate transmit with every codeword checked for
       zero syndrome by the model.
   * - 9
     - Budget figures were wrong, and at the full input rate latency drifts
       past 320 cycles.
     - medium
     - Figures corrected. Latency is measured at the default code's 125 Gb/s
       with the full-rate figure beside it.
     - ``make test-top``: throughput and latency targets.
   * - 10
     - ``make pnr`` at two cores and Z_MAX 64 is far past the machine with
       arrays in flops.
     - high
     - Arrays of about 1 kbit and up map to macros in the layout build. Units
       still too large are laid out at a reduced size or as slices.
     - ``make synth`` cell counts per unit at the layout configuration.
       ``make pnr`` layouts of the units that fit.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 11
     - With row weight 20 in every layer, two rows with disjoint parity columns
       need at least 36 systematic circulants in 32 columns, so every
       transition shares a column. Each shared transition costs a stall, so an
       iteration takes 32 cycles against the required 30.
     - high
     - The default code has unequal row weights with column-disjoint
       transitions, found by the generator's cycle model.
     - ``make code-check`` and ``make test-core`` cycles per iteration.
   * - 12
     - A codeword corrected late in the last iteration was reported
       uncorrectable, because the stop rule needed a full clean sweep.
     - high
     - Per-layer valid flags decide the early stop. At the iteration limit the
       layers whose flag is clear are checked against the final hard
       decisions, and only a failing check marks the codeword uncorrectable.
       The model follows the same rule.
     - ``make test-core``: codewords that reach the limit corrected late and
       truly uncorrectable.
   * - 13
     - A short layer after a long one entered pass two while the long layer was
       still writing, so two writes met on one bank.
     - high
     - A layer's final issue waits until its pass two can start after the
       previous layer's pass two has ended. The cycle model has the same rule.
     - ``make test-core``: row weight 32 with eight circulants in one lane
       followed by a short layer. Core assertions on the Q buffer.
   * - 14
     - Clearing the receive enable in mid-codeword left a half-filled input
       buffer, and the in-order output waited forever for its tag.
     - high
     - A disable takes effect at a superframe boundary on both sides.
       Each side has an idle status bit, and framer settings are refused until
       both sides are idle.
     - ``make test-top``: enables cleared and set again in mid-traffic.
       ``make test-tx`` disable in mid-superframe.
   * - 15
     - A receive switch could overtake codewords still in the framer and
       dispatcher, because the drain condition looked only at the cores.
     - high
     - The drain condition also requires the framer's output stages and the
       dispatcher to be empty with nothing outstanding.
     - ``make test-top``: switch with a small-Z profile and the last codewords
       of a superframe still in flight.
   * - 16
     - A profile could be edited during or after validation and still count as
       valid.
     - high
     - Every accepted write to a profile clears its valid status, and writes
       are refused while it is being validated.
     - ``make test-top``: register tests of writes during and after
       validation.

Review of the changes
---------------------

The changes above (per-layer stop flags and the limit sweep, the last-group
hold with pass two four cycles after the final issue, the unequal row weights,
disable at the superframe boundary, the wider drain condition and the profile
valid rules) were reviewed again from the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 17
     - At the iteration limit the sweep was in no budget. A default codeword
       corrected in the last pass two with every flag clear sweeps all eight
       layers (20 issue cycles), for about 277 cycles of core time against
       261.
     - high
     - The sweep is gone. The core unloads at once, keeps a copy of every
       column block's hard decisions and checks every layer on that copy
       beside the next codeword's decode. The uncorrectable flag goes out with
       ``tlast`` (rows 20 to 25).
     - ``make test-core`` core time on codewords that fail at the limit and on
       codewords corrected in iteration 8. ``make test-top``
       ``target_throughput_late`` and ``target_latency_late``.
   * - 18
     - Clearing the transmit enable while no payload arrives never completes,
       because the framer looked at the enable only when it planned the end of
       a superframe. ``TX_IDLE`` stays low and every framer setting write is
       refused.
     - medium
     - The framer decides each superframe boundary at the payload input
       from the registered enable and hold. A request takes the boundary at
       once when the superframe before has all its payload, also while the
       side waits for the first payload of the next superframe.
     - ``make test-tx``: ``dry_source`` (enable, no payload, disable),
       ``late_stop_z28``, ``boundary_sweep``.
   * - 19
     - As documented, the pass-one-only sweep pushed Q values that pass two
       never pops, so a sweep over every layer overflows the Q buffer.
     - low
     - Superseded by the final check of row 17, which reads its own store and
       pushes nothing into the Q buffer.
     - ``make test-core`` limit cases with the Q buffer assertions on.

Review of the final check
-------------------------

The final check that replaced the sweep (row 17) was reviewed from the
requirements, the decoder core document and the interface specification
alone. The RTL already behaved correctly in rows 20 to 22, so those rows added
an assertion and a test each.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 20
     - If ``idle`` counted only the unload's reads, it would rise two cycles
       before the check starts. A receive switch could then rewrite the check
       schedule and the header, and the check would test the old hard
       decisions against the new profile.
     - medium
     - ``idle`` stays low from the unload start until ``checked`` (already so
       in the RTL). An assertion in ``czf_core`` refuses a broadcast or a
       header change while the unload or the check is busy.
     - ``make test-core``: ``switch_after_limit``, a switch in the first cycle
       ``idle`` rises after a limit codeword, four rounds between profiles of
       different Z and ``mb``.
   * - 21
     - At ``nb`` of 8 or less the check could read the word of the last
       check-store write in the same cycle and get the previous codeword's
       hard decisions.
     - medium
     - The first check read comes two cycles after the last write (already so
       in the RTL). An assertion in ``czf_core_check`` refuses a read in the
       cycle of a write or the cycle after.
     - ``make test-core``: ``check_short_unload_back_to_back`` at ``nb`` = 8.
       A profile whose first layer lists parity blocks first has not been run.
   * - 22
     - Under a stalled ``tlast`` beat the uncorrectable interrupt cause could
       be set before the counter counts the codeword.
     - low
     - Both come from the output unit's event at the ``tlast`` transfer, and
       the snapshot is delayed by the same cycle as the counter.
     - ``make test-out``: the event fires at the ``tlast`` transfer.
       ``make test-top-layout``: ``corner_tlast_stall_uncorrectable``.
   * - 23
     - The specification gave no bound on how long ``tlast`` can be held.
     - low
     - The interface specification gives the bound, ``W_total`` + 4 cycles
       after the core's result, and defines ``W_total`` once.
     - ``make test-core``: ``limit_corrected_late`` measures ``W_total`` + 4 on
       the default code. ``make test-top-layout``: the
       ``corner_check_outlasts_*`` cases (``W_total`` up to 113 with packets
       of one to three beats).
   * - 24
     - The check was not in the synthesis run.
     - low
     - ``full/czf_core_unload``, which contains the check, was timed again, and
       ``full/czf_core_check`` joined the ``make synth`` list.
     - ``make synth``: ``full/czf_core_unload`` +220.3 ps,
       ``full/czf_core_check`` +622.5 ps.
   * - 25
     - The output unit's held-back group was not defined, and a default-code
       packet could have had a gap.
     - low
     - Only the last read group (as many blocks as fit in 256 bits) waits for
       ``checked``. On the default code that is block 31, read at least 32
       cycles after the result, against 24 cycles for the check.
     - ``make test-out``: ``default_limit_no_gap``.

Finding of the top-level datapath cases
---------------------------------------

The top-level datapath cases (``data_*``) were written from the interface
specification without the RTL, and they showed the fault in row 26.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 26
     - After a receive switch requested in hunt or presync, the last beat
       taken while the switch waited stayed in framer stage 1 for its
       successor and was hunted after the release, with the first beat of the
       new line. A copy of the word in it started presync at a stale position,
       so the new line locked one superframe late and its first 8 codewords
       were lost.
     - medium
     - While ``rx_hold`` is high out of lock, the framer marks every beat up
       to the check stage and every beat it takes as stale, and the hunt
       ignores a match in a stale beat.
     - ``make test-framer``: ``hold_hunt_word_last_held`` and
       ``hold_hunt_word_before_hold``. ``make test-top-layout``:
       ``data_rx_switch_in_presync_word_last_beat``,
       ``data_rx_switch_in_hunt_word_last_beat``,
       ``data_rx_switch_in_presync_words_held`` and
       ``data_rx_switch_in_hunt_word_at_0``.

Finding of the switch assertions
--------------------------------

A receive select followed by a disable, while the framer was parked for a late
check, made the assertions of ``czf_switch`` fire, which showed the fault in
row 27.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 27
     - In lock with ``AW_LEN`` 32, the input stopped in the beat where the
       next word starts, so the framer parked for the late check. A hold
       was raised and 0 to 20 cycles later ``RX_ENABLE`` cleared. The
       disable took the framer off while the delivery stage still held the
       parked beat as pending, so ``rx_held`` fell for one cycle in the
       middle of the schedule broadcast.
     - medium
     - Out of lock, a beat left pending in the delivery stage counts as held,
       because it is always dropped there. The framer asserts that
       ``rx_held`` stays high until ``rx_hold`` falls.
     - ``make test-framer`` and ``make test-framer-layout``:
       ``hold_disable_parked``, ``hold_disable_parked_input_held``, the
       ``hold_release_*`` cases, ``hold_after_release_loss`` and
       ``hold_reset_parked``, with a check of ``rx_held`` in every cycle of
       every case.

Results
-------

The rows above were checked on the RTL by the runs below. A row whose test has
not run says so.

.. list-table::
   :header-rows: 1

   * - Rows
     - Result
   * - 1, 3, 4, 11, 12, 13, 17, 19, 20, 21, 23
     - ``make test-core`` passes every case (shared columns read at the
       earliest legal cycle, stops at every layer position back to back, limit
       cases corrected late and uncorrectable, row weight 32 with eight
       circulants in one lane, a switch in the first idle cycle after a limit
       codeword, short unloads back to back). The measured 30 cycles per
       iteration equal the generator's count, and a codeword at eight
       iterations takes 253 cycles, failing or corrected in iteration 8.
   * - 2, 24
     - ``make synth``: every core part meets 1.875 ns at the slow corner
       (core control +109.4 ps, unload with the final check +220.3 ps, final
       check +622.5 ps, check-node unit +104.0 ps, QSN +90.0 ps).
   * - 5, 15
     - ``mode_rx_switch``, ``mode_rx_switch_after_loss`` (every core busy at
       the loss, shown at the ports) and ``mode_rx_switch_small_z_drain`` pass
       in ``make test-top``. ``make formal`` proves on ``czf_switch`` that a
       broadcast or header change happens only while the receive side is
       drained.
   * - 6
     - The register routes of ``make test-top`` pass (``reg_framer_cfg``,
       ``reg_select_rules``, ``reg_ctrl_align_len``). The ``CTRL`` refusal
       itself cannot be reached from the registers, because the other two
       checks refuse every route to it first. An assertion in ``czf_regs``
       states the rule.
   * - 7, 8
     - ``make test-tx`` and ``make test-top`` show the line busy every cycle
       at Z = 17, 64, 100 and 256 and at n = 128, 136, 192, 255 and 256, with
       every codeword at zero syndrome. The receive input takes a beat every
       cycle at Z = 32, 60, 64, 100 and 128 (``make test-framer``,
       ``make test-top``).
   * - 9, 17
     - ``make test-top``: the throughput and latency targets, on ordinary
       default codewords and on codewords corrected in iteration 8, are given
       with their figures in the README.
   * - 10
     - ``make synth`` cell counts at the layout configuration are recorded in
       the synthesis document. ``czf_regs`` and ``czf_profile`` are laid out
       whole and pass at both corners. No core slice has completed a layout.
   * - 14, 16, 18
     - ``mode_tx_enable_toggle``, ``mode_rx_enable_toggle``, the register
       tests and the ``disable``, ``dry_source``, ``late_stop_z28`` and
       ``boundary_sweep`` cases of ``make test-tx`` pass.
   * - 22, 23, 25
     - ``make test-out`` passes, with the event at the ``tlast`` transfer and
       ``default_limit_no_gap``. ``make test-top-layout`` passes
       ``corner_tlast_stall_uncorrectable`` (interrupt, pin and counters change
       only at the ``tlast`` transfer) and the four
       ``corner_check_outlasts`` cases against the model.
   * - 26
     - ``make test-framer`` passes ``hold_hunt_word_last_held`` and
       ``hold_hunt_word_before_hold``, which fail on the RTL before the fix
       (the first superframe after the release differs from the model).
       ``make test-top-layout`` passes the four ``data_rx_switch_in_*``
       cases above against the model. The full-size build does not run them,
       because they belong to the layout build.
   * - 27
     - ``make test-framer`` and ``make test-framer-layout`` pass the cases
       above. ``hold_disable_parked`` and ``hold_disable_parked_input_held``
       fail on the RTL before the fix at every delay, with ``rx_held`` low
       for one cycle. The other cases pass on it too.
