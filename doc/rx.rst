Receive framer and dispatcher
=============================

The receive path has two units. ``czf_rx_framer`` finds the superframe on the
sign bits of the incoming LLRs, passes the line beats on where they are, with
marks where delivery starts and ends, pins the alignment LLRs and stalls its
input while the dispatcher is stalled. ``czf_dispatch`` clamps -16 to -15,
cuts the stream into column blocks of ``Z`` LLRs wherever the codewords fall
in the beats, picks a core for each codeword and writes that core's input
buffer. Their behavior at the ports
follows the sections "Receive framer", "Codeword dispatch and output order"
and "Profile switching" of the Chuzhou-FEC interface specification.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Job
   * - ``czf_rx_framer``
     - ``rtl/rx/czf_rx_framer.sv``
     - Beat pipeline, lock state machine, output buffer
   * - ``czf_hunt``
     - ``rtl/rx/czf_hunt.sv``
     - 256 alignment word correlators
   * - ``czf_rx_check``
     - ``rtl/rx/czf_rx_check.sv``
     - Alignment word check at one position, for a check whose next beat
       was missing
   * - ``czf_rx_align``
     - ``rtl/rx/czf_rx_align.sv``
     - Delivery marks, alignment pinning, superframe events
   * - ``czf_rx_funnel``
     - ``rtl/rx/czf_rx_funnel.sv``
     - LLR funnel shifter, one in every dispatcher lane
   * - ``czf_dispatch``
     - ``rtl/rx/czf_dispatch.sv``
     - Clamp, block gearbox, core choice, tags, input buffer writes

Framer pipeline
---------------

Beats move through seven stages. Each stage has its own valid bit, so a gap
in the input leaves a bubble and does not stop the stages ahead of it. The
delivery stage drains the last stage, and ``s_axis_llr_tready`` is low only
when the stages are full, which in practice means in lock with the dispatcher
stalled.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Input register
   * - 1
     - The beat waits for the next one, whose first 127 sign bits complete
       the windows of its high start positions
   * - 2
     - Mismatches in each 32-bit chunk of the word, at all 256 start positions
   * - 3
     - Sum of the four chunk counts (the distance)
   * - 4
     - Compare with ``TOLERANCE``, and the distance at the expected position
   * - 5
     - Lowest matching position, lock state machine
   * - 6
     - Delivery marks and alignment pins

One bank of correlators serves both hunt and the checks in presync and lock,
and the distance at a checked position becomes the alignment-word error count
of that superframe. The word is masked to ``AW_LEN`` before the compare, so
bits past the word never count.

The beat taken in the cycle in which the framer first sees ``RX_ENABLE`` is
line position 0. The state machine sees each beat once, when it leaves stage 5. It keeps the
next expected position as a beat countdown and an offset within the beat. One
superframe is ``8n`` bits, so its offset part is ``8(n mod 32)`` and its beat
part is ``n`` shifted right by 5, and no divider is needed for any ``n``. A
superframe is never shorter than four beats, which stage 4 relies on because
it selects the checked distance with the expected offset of the state machine
two beats ahead of it.

Delivery
--------

Beats leave the framer as they arrived, one per cycle, without realignment. A
run of delivered superframes starts at the position where the lock was decided
and continues over every superframe that is delivered after it, because
superframes follow each other on the line with no gap. Codeword and superframe
boundaries can therefore fall anywhere in a beat, and the dispatcher finds
them from ``n``. A run ends at the start of a superframe that is not
delivered, at a stop, at a hold and at a check that has to wait for the next
beat. The beat fields are:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``llr``
     - The line beat, with the alignment positions pinned
   * - ``cw_start``
     - A run starts in this beat with codeword 0 of a superframe, and its
       first LLR is ``256 - count``
   * - ``cw_last``
     - A run ends in this beat, and LLRs ``0`` to ``count - 1`` belong to it
   * - ``count``
     - Delivered LLRs in the beat, 256 on a beat inside a run
   * - ``align_len``
     - ``AW_LEN`` on a run start, otherwise 0
   * - ``cw_index``
     - Always 0, because the dispatcher counts codewords from the run start

A run that ends at the end of a beat has no ``cw_last`` beat, and the next
``cw_start`` beat closes it. The two marks never meet in one beat. When a run
ends and the next one starts in the same line beat (a hold released at its
boundary, or a check decided late), that beat is passed on twice, once with
each mark.

On every superframe start of a run the ``AW_LEN`` positions from the start
are replaced by +15 or -15 with the sign of the word. The pin masks are
shifted to the expected position when the checked beat enters stage 6, and
the part of the word that runs into the next beat is applied to that beat.
LLRs of -16 are passed on unchanged, because the dispatcher clamps them.

A two-entry output buffer sits between the delivery stage and ``beat_ready``,
so the dispatcher handshake never reaches the pipeline enables in the same
cycle.

The ``superframe`` event, with the alignment-word errors of that superframe,
is raised when the beat that holds the superframe's last LLR enters the output
buffer. The delivery stage counts the beats of each superframe from its start
for this, so the event does not wait for the next check. A superframe that has
started but is not yet complete is not counted, so ``STAT_SUPERFRAMES`` and
``STAT_AW_ERRORS`` cover whole superframes only. ``lock_gained`` and
``lock_lost`` are raised by the state machine at the check that decides them.

Stopping and switching
----------------------

When ``RX_ENABLE`` falls or ``rx_hold`` rises in lock, the state machine parks
at the next expected position. The beat that holds it reaches stage 6 with its
decision deferred, its LLRs before the boundary leave as the end of the run,
and the beat waits. Beats taken meanwhile fill stages 0 to 5, and
``s_axis_llr_tready`` falls once those six beats are full. For a hold,
``rx_held`` rises once the output buffer is empty. When ``rx_hold`` falls, the
parked check is decided with the new profile's length, so the framer stays in
lock and delivers from the boundary it stopped at. If that check loses the
lock, the framer hunts from the beat after the boundary, including the beats
that waited behind it, as after any loss. For a disable, the framer goes off
once the run has ended at the boundary. Setting ``RX_ENABLE`` again before
that resumes without a stop.

Once ``rx_held`` has risen, it stays high until ``rx_hold`` falls, which the
profile unit relies on for the whole broadcast. This includes a disable that
takes the held framer off at its boundary. The parked beat is then dropped
from stage 6 in the next cycle, and ``rx_held`` counts that cycle as held
because a beat left pending in the delivery stage is never delivered out of
lock. After a reset ``rx_held`` rises in the first cycles with ``rx_hold``
high, because the framer is off and empty.

In hunt and presync a disable takes effect at once. A hold moves presync back
to hunt, and hunt ignores matches while ``rx_hold`` is high. While the framer
is held out of lock, every beat in stages 0 to 5 and every beat taken is marked
stale, and a stale beat is never hunted. Hunting therefore starts again at the
first beat taken after ``rx_hold`` falls, as after an enable. Without the mark,
the beat waiting in stage 1 would be hunted once the first new beat arrives,
and a copy of the word in it would start presync at a stale position.

If lock was lost while the previous superframe was still in the pipeline, that
superframe is completed first. ``rx_idle`` rises only when the framer is off
and its pipeline and output buffer are empty, so you can write new framer
settings as soon as ``STATUS.RX_IDLE`` is set.

The framer reads the profile geometry from ``rx_hdr`` through three register
stages. ``rx_hdr`` must therefore be stable for four cycles before ``rx_hold``
falls, which every schedule broadcast satisfies.

A beat normally waits in stage 1 for the beat after it. In lock only the next
check reads the correlators, so the beats up to and including the checked beat
go on alone. When the checked beat left stage 1 without its successor and the
word crosses into that successor, the state machine parks at the boundary as
for a hold, and ``czf_rx_check`` compares the word at that one position as
soon as the next beat is anywhere in the pipeline. The superframe before the
boundary leaves meanwhile, so a superframe is delivered when its last beat
arrives, even if the input then stops.

Dispatcher
----------

The dispatcher holds two beats. Each cycle it writes blocks of one codeword
that lie whole in the two beats, eight at most and one per lane, and a beat
leaves when the next block starts past it. The next codeword starts at the
position where the previous one ended, so a codeword boundary inside a beat
costs no cycle as long as the following steps can take more than a beat. The
plan for a cycle is computed one cycle ahead from the position of the next
block in the first beat and the blocks left in the codeword, so the lane
offsets, enables and addresses come from registers. Every lane has its own
funnel shifter over the two beats, with offsets up to 511.

A run start mark in the first beat restarts the plan at the marked position.
The plan registers need two cycles to settle on it, so the first codeword of a
run starts two cycles after its beat reached the dispatcher at the earliest.
The codeword that ends at a ``cw_last`` position ends the run, and the rest of
that beat is dropped.

The input keeps the line rate when the cores keep up and both of these hold:

* A codeword needs at most as many steps as it has line beats. Because a step
  writes eight blocks at most, this needs ``Z*nb >= 256*ceil(nb/8)``, which
  fails for some profiles with ``Z`` below 57 and for every profile with ``Z``
  below 32.
* The two-beat window lets a step take more than a beat often enough. A
  cycle model of the stepping rule, run for every profile that meets the
  first condition with the run starting at LLR 0, 32, 96, 128, 200 and 255 of
  a beat, finds losses only for ``Z`` from 33 to 56, down to 0.90 beats per
  cycle (``Z`` = 36, ``nb`` = 64 and ``Z`` = 48, ``nb`` = 24). The loss depends
  on the start position. For ``Z`` = 40, ``nb`` = 20, the only profile checked
  at every start position, the rate drops at the 8 positions that are
  multiples of 32. At LLR 96 the model gives 0.9615 and the testbench
  measures 0.9617 (``rate_z40_window``). The same model with a third beat in
  the window keeps the line rate for every such profile at LLR 0.

A codeword that takes a single step can start at most every other cycle,
because of the core choice below.

.. list-table::
   :header-rows: 1

   * - Case (``make test-framer``)
     - Line beats per cycle
   * - ``Z`` = 128, ``nb`` = 16
     - 1.000
   * - ``Z`` = 64, ``nb`` = 16
     - 1.000
   * - ``Z`` = 32, ``nb`` = 24
     - 1.000
   * - ``Z`` = 100, ``nb`` = 20
     - 1.000
   * - ``Z`` = 60, ``nb`` = 13
     - 1.000
   * - ``Z`` = 40, ``nb`` = 20, run starting at LLR 96
     - 0.962
   * - ``Z`` = 17, ``nb`` = 12
     - 0.400

The core for a codeword is chosen when its first block is next: an idle
core with a free input buffer, lowest index first, otherwise the busy core with
a free input buffer whose ``decode_tag`` is oldest relative to the next tag,
otherwise the framer is stalled. The choice is registered in two stages. A core
is claimed from the start of its codeword until the commit, and a core taken in
the current cycle is masked at once, so codewords of two beats or more start
back to back. A codeword of one beat can start at most every other cycle. At
the start the dispatcher also checks the live ``ibuf_free`` of the chosen core.

Tags count from 0 after reset and wrap at ``2^TAG_W``. The commit pulse and the
descriptor come in the same cycle as the codeword's last write.
The dispatcher counts ``cw_index`` from 0 at each run start and takes the
alignment length of codeword 0 from the run start beat. ``dispatch_idle`` is
high when neither beat register is full, no codeword is in progress and no
write or commit is in the output registers.

Verification
------------

``make test-framer`` builds the framer and the dispatcher into one Verilator
harness (``dv/framer_tb``), with assertions on and random initial state.
Expected superframes come from the reference model (``czf::RxFramer``), fed
with every beat the framer accepts outside the off state. The line is random
data with the alignment word at the start of each superframe and sign errors
from ``czf::inject_sign_errors``. The testbench rebuilds the runs from the beat
marks, cuts them into superframes of ``8n`` LLRs and clamps -16 before the
compare. In the dispatcher cases, C++ stand-ins for the six cores
take the writes and commits, and every committed codeword is compared with the
model's. In every case the testbench fails a cycle in which ``rx_held`` falls
while ``rx_hold`` stays high. The cases of ``make test-framer`` run in about
a minute, and those of ``make test-framer-layout`` in about 15 seconds.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``offsets_aw32``, ``offsets_aw128``
     - Lock from each of the 256 bit offsets, word straddling the beat
       boundary, ``Z`` = 17 and 20
   * - ``z17_stream``
     - 200 superframes at ``Z`` = 17 with sign errors, input gaps and output
       stalls
   * - ``loss_rehunt``
     - Misses in lock, loss after ``LOSS`` misses, presync miss, re-hunt
   * - ``stress_ber_12e-2``
     - 400 superframes at a sign error rate of 0.12, with repeated losses,
       presync misses and false hunt matches
   * - ``disable_lock``, ``disable_hunt``
     - Whole superframes at a disable in lock, off in one cycle in hunt
   * - ``hold_switch``, ``switch_in_lock``
     - Hold and release in lock and hunt, and a switch to a shorter profile
       that continues in lock from the held boundary
   * - ``hold_hunt_word_last_held``, ``hold_hunt_word_before_hold``
     - A hold in hunt with a copy of the word in the last beat taken while
       held, or in the last beat before a hold with no input, then the lock
       on the next line against the model restarted at the release
   * - ``hold_disable_parked``, ``hold_disable_parked_input_held``
     - A hold at a boundary parked for the late check (``AW_LEN`` 32, word
       16 bits into the missing beat) and a disable 0 to 20 cycles later, with
       the rest of the line after the disable or during the hold. The framer
       goes off at the boundary with ``rx_held`` high until the release
   * - ``hold_release_lock_input_after``, ``hold_release_lock_input_held``,
       ``hold_release_loss_input_after``, ``hold_release_loss_input_held``
     - The same parked hold released into lock, and with the parked word
       inverted and ``LOSS`` 1 into a loss of lock, with the rest of the line
       after the release or during the hold, against the model switched in
       lock
   * - ``hold_after_release_loss``
     - A new hold in the first cycle after a loss at the release, held in
       hunt, then the lock against the model restarted at the release
   * - ``hold_reset_parked``
     - Reset while held at a parked boundary, held again after the reset,
       then relock
   * - ``reset_traffic``
     - Reset in lock, a transfer in the first cycle after, relock
   * - ``flush_tail``
     - Input stopped right after a superframe, which must still come out,
       also when the next alignment word is cut off
   * - ``dispatch_*``, ``rate_*``
     - Block writes, commits, tags and descriptors against the model, and
       every core choice against the rule applied to the status the choice
       was registered from, with slow and with fast cores. The ``rate_*``
       cases with fast cores measure the input rate from the lock over 400
       codewords
   * - ``lock_ber_2e-2``, ``hold_ber_2e-2``
     - Lock time and 1,000 superframes without loss at a sign error rate of
       2e-2, on the default code's geometry

.. list-table::
   :header-rows: 1

   * - Target (``make test-framer``)
     - Requirement
     - Measured
   * - Lock from a random offset at 2e-2, worst of 16
     - 4 superframes
     - 3.01 superframes
   * - Losses of lock over 1,000 superframes at 2e-2
     - 0
     - 0
   * - Input rate, ``rate_z128``, ``rate_z64``, ``rate_z32``, ``rate_z100``
       and ``rate_z60_tail``
     - 1.000 line beats per cycle
     - 1.000 in each

The lock time counts every beat the framer took from the start to the lock,
including the few still in its pipeline.

``make test-framer-layout`` runs the same testbench on the layout
configuration (two cores, ``Z_MAX`` 64), which is the configuration of the
receive layouts. Every case with ``Z`` up to 64 runs there. The others
(``dispatch_z256``, ``dispatch_z100``, ``rate_z128``, ``rate_z100``, and
``lock_ber_2e-2`` with ``hold_ber_2e-2`` on the default code) run only in the
full-size build, and the testbench prints a ``SKIP`` line with the ``Z`` that
each of them needs. With two cores in place of six, the input rate is a measurement there
and not a target, and the stand-in cores may hold the dispatcher's last
codewords for two decodes after a stop, so the dispatcher must be idle within
200 cycles plus twice the stand-ins' decode and release spread, not within
200.

.. list-table::
   :header-rows: 1

   * - Case (``make test-framer-layout``)
     - Line beats per cycle, two cores
   * - ``rate_z64`` (``Z`` = 64, ``nb`` = 16)
     - 0.818
   * - ``rate_z32`` (``Z`` = 32, ``nb`` = 24)
     - 0.688
   * - ``rate_z60_tail`` (``Z`` = 60, ``nb`` = 13)
     - 0.693
   * - ``rate_z40_window`` (``Z`` = 40, ``nb`` = 20, run starting at LLR 96)
     - 0.703
   * - ``rate_z17`` (``Z`` = 17, ``nb`` = 12)
     - 0.209

The cause of the lower rates was not analysed. The layout build has two
cores, and a stand-in core frees its buffer no sooner than two cycles after
the commit.

Layout configuration
--------------------

The receive units are laid out in the layout configuration, which
``make test-framer-layout`` and ``make test-top-layout`` run. Neither unit
can be built smaller through its configuration. Both take superframe and
block positions modulo the package's line of 256 LLRs, the framer needs a
line of at least 127 LLRs for its correlation window, and the dispatcher needs
two lanes or more with ``LANES`` x ``Z_MAX`` above the line width. Each unit
is therefore set up as a shell, its own RTL with submodule instances cut out
into ports, and every cut module has a layout of its own (see Layout, Receive
shells).

.. list-table::
   :header-rows: 1

   * - Layout
     - Cut out
     - Cells after synthesis
     - Layout result
   * - ``czf_dispatch_shell``
     - The eight lane funnels
     - 23,759
     - Both runs stopped in clock tree synthesis at the flow's buffer limit
       for hold buffers, the second with -9.8 ps of hold slack left
   * - ``czf_rx_framer_pipeline``
     - ``czf_hunt``, ``czf_rx_check``, ``czf_rx_align``
     - 51,209
     - Not laid out, over the limit of about 30,000 cells

Limits
------

* The framer testbench runs the layout configuration without the cases that
  need ``Z`` above 64, so the lock time and the lock holding at 2e-2 are
  checked at full size only. The hunt group of the layout
  (``make test-hunt-group``, eight start positions) has a testbench of its
  own, also in the layout configuration.
* ``czf_rx_framer`` is in no layout. Without its correlators, late check and
  delivery stage it is still about 1.7 times the cell limit of one layout,
  and its seven stage registers of 1,280 bits alone hold 8,960 flops.
* ``hold_switch`` checks a hold in hunt only for the absence of a lock while
  held, because the model hunts through the hold. The ``hold_hunt_*`` cases
  check the hunt after the release against the model, which restarts its hunt
  at a switch.
* Both units meet 1.875 ns at the slow corner before placement, timed by
  parts (see Synthesis and timing, Cut parts). The framer without its hunt
  correlators has 794.6 ps of slack at full size and 811.5 ps at the layout
  size, on the paths to the stage enables of the correlators, and a path
  across the cut keeps an estimated 196.0 ps. The
  dispatcher has 264.0 ps of slack whole at the layout size and 188.2 ps at
  full size without its lane funnels, both from the input ``beat`` into a
  control flop (``make synth``). The whole framer has not been timed on this
  RTL.
* The change to full line rate moved logic as follows. The framer lost its
  512-to-256 realigning funnel. It gained two 383-bit pin mask registers,
  loaded through an 8-level shifter from ``expected_offset``, and one 2:1
  select per LLR in front of the output buffer. Every dispatcher lane funnel
  gained a ninth level (shift by 256). The plan function adds a 12-bit adder
  per candidate stop ahead of its compare, and a 9-bit run-end compare sits in
  front of the beat window pops.
* The cycle model behind the rate statements above is not part of the
  repository. Only ``rate_z40_window`` checks it against the RTL.
* A failed assertion fails the case it occurs in. The testbench does not stop
  at the first one, so a broken build can print many assertion messages.
