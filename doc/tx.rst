Transmit unit
=============

The transmit unit ``czf_tx`` turns the payload stream into the coded line. It
contains three modules in a row. ``czf_tx_framer`` decides what every line beat
holds and fills in the systematic bits, ``czf_encoder`` computes the parity of
each codeword, and ``czf_tx_gearbox`` places the parity next to the systematic
bits and drives ``m_axis_txc``. Every stage handles one line beat per cycle, so
the line is the only limit on the rate. A profile whose codeword fits in one
beat (``n`` of 256 or less) is a short profile. It takes a separate path
through the encoder and the gearbox, described under Short codewords, because
such a beat can end two codewords.

Design
------

Line pieces
~~~~~~~~~~~

The framer walks the line one beat at a time. It keeps the end of the current
codeword's systematic run and the end of its parity, both counted from the
start of the current beat, and steps them down by 256 per beat. From these it
cuts each beat into a piece (``czf_tx_slot_t``): an optional tail of the
previous codeword's parity, the systematic run, and the head of this
codeword's parity. A beat that is parity only is a piece with no systematic
bits. When a codeword's parity ends inside the beat, the next codeword's run
joins the same piece if it reaches the beat end and the encoder can take its
blocks in the next cycle (see below). Otherwise the piece ends where the next
run begins, and the rest of the beat is a second piece.

The systematic bits are placed at their line positions in the piece. The
alignment word is taken from ``ctrl.aw_word`` for the first ``aw_len``
systematic bits of codeword 0, and the payload fills the rest in order. The
payload is read from a window of two beats at a bit offset, with one funnel
shift for each run and one for the alignment word. ``s_axis_txp_tready``
comes from a two-entry queue in front of the window, so it is registered.

Encoder
~~~~~~~

Every piece goes to the encoder and, in the same cycle, into an eight-entry
queue in the gearbox. The encoder stages are:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - E0
     - Find the column blocks that the piece touches, from the running block
       index and its line offset, and give each block to a lane
   * - E1
     - Extract each block with a funnel shift, join it with the part held from
       the previous piece, read the lane's column table
   * - E2
     - Rotate each whole block by every shift of its column (eight rotators per
       lane)
   * - E3
     - Add the rotated blocks into the row accumulators ``lambda_i``
   * - Capture
     - Fold the accumulators, form ``p`` and the prefix XOR of the rows
   * - Bank
     - Rotate ``p`` by ``a`` and store ``p`` and every ``q_i`` in one of two
       parity banks

Column block ``j`` is handled by lane ``j mod 8``. A lane register is cut
into four segments of Z_MAX/4 bits. When Z is at most a quarter of Z_MAX,
each segment holds its own block (blocks ``j``, ``j+8``, ``j+16`` and
``j+24``), so 32 blocks can finish per cycle. When Z is at most half of Z_MAX,
two segments hold each block, and 16 blocks can finish per cycle. This is what
carries Z = 17 at line rate. The rotators then rotate each block on its own,
each accumulator holds four or two partial sums side by side, and the capture
stage folds them. A block that is cut by the end of a piece is held in its
lane until the rest arrives, and it is rotated once, when it is whole.

A piece that holds two runs does not stop the line. The first run closes its
codeword in E0 as usual. The second run is kept in a carry register and is
extracted together with the next piece, which always continues the same
codeword. The framer joins two runs only when that next cycle has at most one
whole block per unit (32, 16 or 8 units). That holds when the second run
starts at ``513 - 33*Z``, ``513 - 17*Z`` or ``513 - 9*Z`` or later, which is
always the case in the full-size build. In the layout build it limits Z from
17 to 30 and from 33 to 56.

The column table holds up to eight (row, shift) pairs per column, stored per
lane. It is built only from the schedule broadcast, and an entry is valid only
if its index is below the column's entry count, which is reset. The parity
shifts ``a`` and ``x`` are read from the entries of column ``kb``.

A finished codeword waits in the accumulators until the capture stage is free.
The capture stage waits for a free bank. The two banks are filled in turn, so
one codeword's parity is placed while the next one's is written.

Gearbox
~~~~~~~

The gearbox reads the queue and places the parity pieces of each slot with 17
placers, one per parity block that can touch a beat. Each placer shifts one
block of the current bank to its line offset. The placers past the second are
narrower, because a block that far into a beat must be short. The beat is
collected in an accumulator and handed to the output register when the piece
that ends it has been placed. The queue covers the latency from a piece to its
parity. When the line starts, after a stop, a switch or a gap that emptied the
queue, the gearbox waits until seven pieces are queued (or a parity bank or a
short result is ready, or the framer has stopped) before it places the first
one. The parity
of the first codeword is then ready when its beat reaches the gearbox, so the
line does not pause at the first parity beat.

A piece that holds a parity tail, a whole run and a parity head (``k`` below
255) uses both banks at once. The tail takes the placers from the
first one up and the head takes them from the last one down, so the placers
from the ninth on are at least 64 bits wide. Because the whole run holds at
least 64 bits, the two parts never need more than the 17 placers. Such a piece
can only occur below Z = 64, and it takes one cycle there.

A bank that the piece in the second gearbox stage releases still reads as
valid in that cycle. The piece behind it takes that bank only when the encoder
names it in ``bank_fill`` as the bank for its waiting parity, because the
encoder then writes it at the same edge. Otherwise the second stage would
place the parity of the codeword before. This happens, for example, when
consecutive beats each hold a parity tail, a run and a parity head, and the
second beat's payload arrives late enough that its codeword is still in the
encoder.

Short codewords
~~~~~~~~~~~~~~~

A short profile has Z from 16 to 32, at most 16 column blocks, so at most 12
systematic blocks (192 bits) and 8 base rows (128 parity bits). A beat then
touches at most three codewords: the end of the oldest one not yet finished,
a whole one and the start of the next. At most two of them end their
systematic run in the beat.

The framer gives a short profile one piece per beat, planned by
``czf_tx_short_plan``. The framer keeps the start of the oldest unfinished
codeword relative to the beat start. The plan holds the start, systematic
end, parity end and alignment word end of that codeword and the next two in
registers, and cuts up to three systematic runs from them. A third
payload funnel fills the third run. The piece lists each codeword whose
systematic run ends in the beat, with its start and its end. The superframe
boundary can fall anywhere in the piece, and a stop or a switch cuts the
piece there, as for a long profile.

The short encoder ``czf_tx_short_encoder`` takes the pieces of a short profile
and computes the parity of both listed codewords in parallel. Its six stages
move together and stall only when the gearbox has not taken the oldest
result. Every piece gives one result, even when it lists no codeword.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Logic depth
   * - S0
     - Register the beat beside the one before it
     - None
   * - S1
     - Extract each codeword's 192 systematic bits from the two beats
     - 9 levels of 2:1 multiplexers
   * - S2
     - Cut 12 blocks of up to 32 bits at multiples of Z
     - 8 levels of 2:1 multiplexers
   * - S3
     - Rotate every block by its shift in each of the 8 rows and add the 12
       blocks of a row
     - 5 levels of 2:1 multiplexers, an OR and a 4-level XOR tree
   * - S4
     - Form ``p``, rotate it by ``a`` and form every ``q_i`` from the row
       prefix
     - A 3-level XOR, 5 levels of 2:1 multiplexers and 2 XOR levels, or a
       7-level XOR chain for the prefix
   * - S5
     - Pack ``p`` and the ``q_i`` into 128 bits in line order
     - 7 levels of 2:1 multiplexers and a 3-level OR tree

The shift table (8 rows by 13 columns) is built from the schedule broadcast
like the column table, and the wrap amounts ``Z - s`` are registered from it.
Each of the two codeword slots has 96 rotators of 32 bits.

The gearbox places each listed codeword's packed parity at the end of its
systematic run, in a window of two beats. The part that falls past the beat
end is held and added to the next piece, which is always the next beat. The
gearbox starts the line as soon as the first short result is ready. The
placement is a 9-level shift of 128 bits, in parallel with the long placers.

The plan of a short beat does its arithmetic a cycle ahead, because adding
the offsets, clipping and summing the counts in one cycle does not fit
1.875 ns at the slow corner. Whenever the
sequencer steps, the plan computes the three codewords' positions from the
base of the next beat, clips each systematic run and alignment word to the
beat, and registers the clipped bounds, their lengths and the compare
results. In the cycle of the beat it only selects among registered values
and adds the three payload counts. The positions use the code lengths
registered from the header a cycle earlier, and an assertion in
``czf_tx_short_plan`` checks them against the base. The header must
therefore be stable for two cycles before ``hold`` falls. The switch changes
it at the first entry of the schedule broadcast and keeps ``hold`` asserted
to the end of the broadcast. The framer meets 533 MHz at full size with
a worst slack of 111.3 ps before placement, on a path from the input
``ctrl.tx_enable`` through the start of the sequencer into the registered
plan state, and 316.4 ps between flops, in 46,981 cells (``make synth``, run
``full/czf_tx_framer``).

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``ctrl``
     - in
     - ``tx_enable``, ``aw_word`` and ``aw_len`` are used
   * - ``tx_hdr``
     - in
     - Active transmit header, read while the side runs and after a switch
   * - ``tx_sched_valid``, ``tx_sched_entry``
     - in
     - Schedule broadcast, used to rebuild the column table
   * - ``tx_hold``
     - in
     - Switch request
   * - ``tx_held``
     - out
     - Stopped at a superframe boundary (or stopped), with no piece, codeword or
       parity left inside and the output register empty
   * - ``tx_idle``
     - out
     - Side stopped and drained in the same sense
   * - ``s_axis_txp``
     - in
     - Payload stream, ``tready`` low while the side is stopped
   * - ``m_axis_txc``
     - out
     - Coded line with ``tuser`` = ``{sf_offset, sf_start}``

Stopping and switching
----------------------

The framer decides each superframe boundary at the payload input while the
sequencer runs. It registers ``tx_enable`` and ``tx_hold`` and counts the
payload bits taken on ``s_axis_txp`` against the payload of a superframe
(``8*k`` minus ``aw_len``). A request, a low ``tx_enable`` or a high
``tx_hold``, acts at a boundary when it is present at the unit's inputs in
at least one cycle from the cycle after the transfer of the last payload bit
of the superframe before to the cycle after the transfer of the first
payload bit of the next superframe. The decision falls two cycles after the
transfer of that first payload bit at the latest, except at the start of a
run (see below). A request that is gone again before the window opens has no
effect, so a clear that is set again before the superframe has all its
payload never stops the side, and a request that comes after the window acts
at the boundary after. Because only the payload input and the two requests
take part, the decision does not depend on ``m_axis_txc_tready`` or on how
far the line lags the payload.

A ``CTRL`` write reaches the unit one cycle after it completes, and a select
raises ``tx_hold`` two cycles after it completes. The first piece of a
superframe waits for its boundary to be decided, even when it holds only
alignment bits. Up to three boundaries can be decided ahead of the
sequencer, because the queue and the window hold 1,024 payload bits and a
superframe carries at least 449.

The sequencer always plans on into the next superframe. When the boundary
stops or switches the side, the first piece of the new superframe is cut at
the superframe start once the payload of the superframe before is in the
window. A piece that only starts the superframe is replaced by the parity
tail it began with, a piece that joined the end of codeword 7 to the new
superframe's first run loses the second run, and a short piece drops every
run and parity from the superframe start on.

If ``tx_enable`` is clear, the beat that holds the end of the superframe is
closed with zeros after it, the rest of a partly used payload beat is
dropped, and the side stops. If ``tx_hold`` is high instead, the framer stops
there and keeps its position in the beat, and the gearbox keeps the partial
beat. ``tx_held`` rises once every piece has left the encoder and the
gearbox. In the cycle in which ``tx_hold`` falls after the broadcast, the
framer reads ``tx_enable``. When it is set, the framer starts the new
profile's superframe at the kept position, so the line stays contiguous,
whatever ``tx_enable`` did while the side was held. When it is clear, the
partial beat is closed with zeros, the rest of a partly used payload beat is
dropped and the side stops. A stopped side starts again at bit 0 of a new
beat.

Whole payload beats taken while the side stops or is held are kept for the
next run. A run starts in the cycle in which the sequencer leaves idle or
held: in the first cycle with ``tx_enable`` high and ``tx_hold`` low when
the framer is idle with no piece waiting, in the cycle after the piece that
stopped the side has been taken when one waits (this can wait for the line),
and in the cycle in which ``tx_hold`` falls after a switch. The payload
counter is then loaded with the kept beats, the start of the run is the
first boundary, and the boundaries whose first payload bit the kept beats
hold are decided one a cycle from the cycle after the start, at most three.
A clear at the unit's inputs can therefore cut one of them although its
first payload bit was taken long before. At the ports this gives the two
windows of the interface specification (Transmit path): up to four cycles
after the later of the set and the last line beat before the start, and up
to one cycle after the switch end.

While the side waits for the first payload of the next superframe and the
superframe before has all its payload, a request takes the boundary at
once, so a stop or a switch never waits for payload that the source may
never send.

Throughput
----------

The table gives the fraction of cycles with ``m_axis_txc_tvalid`` high over
4,000 cycles, with payload offered every cycle and the line always ready, as
measured by ``make test-tx``. The requirement is the interface specification's
(line busy every cycle for every profile), and a rate case fails when the line
is idle in any cycle of the window.

.. list-table::
   :header-rows: 1

   * - Build
     - Z
     - mb
     - nb
     - Line busy
     - Requirement
   * - Full size
     - 17
     - 16
     - 64
     - 100 %
     - 100 %
   * - Full size
     - 64
     - 6
     - 30
     - 100 %
     - 100 %
   * - Full size
     - 100
     - 5
     - 24
     - 100 %
     - 100 %
   * - Full size
     - 256
     - 4
     - 12
     - 100 %
     - 100 %
   * - Full size
     - 32
     - 8
     - 20
     - 100 %
     - 100 %
   * - Full size
     - 32
     - 4
     - 12
     - 100 %
     - 100 %
   * - Full size
     - 32
     - 4
     - 13
     - 100 %
     - 100 %
   * - Full size
     - 20
     - 8
     - 24
     - 100 %
     - 100 %
   * - Full size
     - 48
     - 4
     - 9
     - 100 %
     - 100 %
   * - Full size
     - 16
     - 6
     - 21
     - 100 %
     - 100 %
   * - Full size
     - 24
     - 4
     - 14
     - 100 %
     - 100 %
   * - Full size
     - 17
     - 8
     - 32
     - 100 %
     - 100 %
   * - Full size
     - 16
     - 4
     - 8
     - 100 %
     - 100 %
   * - Full size
     - 17
     - 4
     - 8
     - 100 %
     - 100 %
   * - Full size
     - 16
     - 4
     - 12
     - 100 %
     - 100 %
   * - Full size
     - 24
     - 4
     - 8
     - 100 %
     - 100 %
   * - Full size
     - 17
     - 4
     - 15
     - 100 %
     - 100 %
   * - Full size
     - 17
     - 7
     - 15
     - 100 %
     - 100 %
   * - Full size
     - 32
     - 4
     - 8
     - 100 %
     - 100 %
   * - Layout
     - 17
     - 16
     - 64
     - 100 %
     - 100 %
   * - Layout
     - 64
     - 6
     - 30
     - 100 %
     - 100 %
   * - Layout
     - 36
     - 8
     - 24
     - 100 %
     - 100 %
   * - Layout
     - 16
     - 4
     - 8
     - 100 %
     - 100 %
   * - Layout
     - 17
     - 4
     - 8
     - 100 %
     - 100 %
   * - Layout
     - 24
     - 4
     - 8
     - 100 %
     - 100 %
   * - Layout
     - 17
     - 4
     - 15
     - 100 %
     - 100 %

The rows with ``nb`` * Z of 256 or less are short profiles (n = 128, 136,
192, 255 and 256). The default code measures 100 % in the same way, and so do
the fixed n = 128 profile (``fixed_n128_rate``) and every one of 24 random
profiles with Z from 32 to Z_MAX (``random_rates``, lowest value reported).

Known limitations
-----------------

* In the layout build two runs of a long profile share a piece only when the
  second starts late enough in the beat, for the Z ranges given under
  Encoder. Such a profile misses line rate there. The top-level testbench
  measures the line busy 69.13 % of the cycles at Z = 17, ``mb`` = 4,
  ``nb`` = 20 in the layout build, over 4,000 cycles after warm-up as
  described under Throughput, at ``AW_LEN`` 32 and 128
  (``make test-top-layout``, case ``rate_tx_z17``). None of the profiles of ``make test-tx`` missed line
  rate.
* The short encoder meets 533 MHz at full size with a worst slack of 680 ps
  before placement, in 172,844 cells and 14,981 um2 (``make synth``, run
  ``full/czf_tx_short_encoder``).
* The gearbox meets 533 MHz at full size with a worst slack of 476.1 ps
  before placement, in 145,938 cells (``make synth``, run
  ``full/czf_tx_gearbox``).
* The whole full-size encoder has not been synthesized on this RTL, because
  the run needs more memory than the build machine can spare. It is timed
  with two of its eight lanes (``full/czf_encoder_lanes2``, +562.9 ps), with
  two column entries (``full/czf_encoder_weight2``, +422.3 ps) and whole at
  the layout size (``layout/czf_encoder``, +446.8 ps). Rotation takes about
  790 ps of the cycle and accumulation about 650 to 875 ps, so the E3 input
  register, which holds every rotated block (16,384 flops at full size), is
  needed.
* Only the short plan is in a passing layout (``make pnr-czf_tx_short_plan``).
  The framer, the encoder, the short encoder, the gearbox and the unit as a
  whole are each far above the 30,000 cells of one layout, even at the
  smallest configuration the RTL allows (``MB_MAX`` 4, ``NB_MAX`` 16 and
  ``COL_WEIGHT_MAX`` 3, with the eight lanes at ``Z_MAX`` 64 that a 256-bit
  beat needs). There the encoder has 186,615 cells and the gearbox 68,299
  after the flow's synthesis step. The line width is fixed at 256 bits by the
  types and short codeword limits of ``czf_tx_pkg``, and the repeated logic of
  each module is written in loops rather than submodules, so no slice of it
  can be laid out without copying the RTL. The layout document gives the
  counts and the limits of each field (Layout, Transmit side).
* ``tx_held`` and ``tx_idle`` wait for the last line beat to leave the output
  register, so a stalled line delays a switch.

Testbench
---------

``make test-tx`` builds the unit twice, in the layout configuration (Z_MAX 64)
and at full size, with assertions on and random initial state, and runs the
cases below against the reference model. Every superframe on the line must
equal ``tx_superframe`` of the model for its profile, alignment word and
payload bits, and every codeword must pass ``syndrome_ok``. The superframe
start marks, the zero padding after a stop and the absence of any extra line
bits are checked as well. Each wait has a watchdog. A rate case fails when the
line is idle in any cycle of its window.

A disable pulse stops the side when it meets the window of a boundary, as
given under Stopping and switching. The testbench finds that boundary from
the cycles in which it transferred the payload beats. When the window gives a
stop, it finishes the stop, checks the number of superframes before it,
starts the side again and reports the number of these pulses. The harness
shows when the framer has taken a stop, and any other stop while
``tx_enable`` is high fails the case.
The layout build runs every case below except the default code, the fixed
n = 128 profile and the rate cases of Z above 64 or of the small long
profiles. Of the short rate cases it runs n = 128, 136, 192 at Z = 24 and 255
with ``mb`` = 4. ``z36_rate`` runs in the layout build only.

.. list-table::
   :header-rows: 1

   * - Case
     - What it does
   * - ``default_code``
     - Line rate and superframes of the default code (full size only)
   * - ``z17_shift16_rate``
     - Z = 17 with shifts of 16, column weight up to 8, line rate
   * - ``z64_rate``, ``z100_rate``, ``z256_rate``, ``z36_rate``
     - Line rate at these sizes, bit-exact
   * - ``z32_*_rate``, ``z20_mb8_rate``, ``z48_k240_rate``, ``z16_k240_rate``,
       ``z24_k240_rate``
     - Line rate of small profiles whose beats hold two runs or parity of two
       codewords
   * - ``z17_mb8_rate``
     - Line rate of a small long profile
   * - ``z16_n128_rate``, ``z17_n136_rate``, ``z16_n192_rate``,
       ``z24_n192_rate``, ``z17_n255_rate``, ``z17_n255_mb7_rate``,
       ``z32_n256_rate``
     - Line rate of short profiles (n = 128 to 256)
   * - ``fixed_n128_rate``
     - Line rate of the fixed n = 128 profile that the top-level line rate
       case also uses
   * - ``short_sizes``
     - Ten short profiles with backpressure, three superframes each
   * - ``short_switch``
     - Six switches between short and long profiles under traffic, so that
       short superframes start in mid-beat
   * - ``short_dry_source``
     - Stops and switches of a short profile 0 to 11 cycles after the last
       whole beat, when the source has sent exactly one, two or three
       superframes of payload. The alignment word of 32 bits makes each
       superframe carry exactly two payload beats.
   * - ``random_short``
     - 32 random short profiles, two superframes each, random alignment word
       length and backpressure
   * - ``random_events_short``
     - 100 random events as in ``random_events_a``, over four short profiles
       and one long one
   * - ``aw_len_32``, ``aw_len_128``
     - Shortest and longest alignment word, random backpressure
   * - ``row_weight_32``
     - A base row of weight 32
   * - ``sizes``
     - Ten sizes across the half-lane and full-lane limits, backpressure
   * - ``switch``
     - Two profile switches under traffic and backpressure
   * - ``disable``
     - A stop cancelled before the boundary, a stop in mid-superframe and a
       restart
   * - ``dry_source``
     - A stop with no payload ever offered, and a stop or a switch 0 to 15
       cycles after the last whole line beat when the source has sent exactly
       two superframes of payload, each followed by a normal run
   * - ``reset``
     - Reset in mid-traffic, then loading and starting at the earliest cycles
       with payload offered from the first cycle
   * - ``random_sizes``
     - 48 random valid profiles over the build's whole size range, two
       superframes each, random alignment word length and backpressure
   * - ``random_rates``
     - Line rate of 24 random profiles with Z of 32 and above, lowest value
       reported as a target
   * - ``random_events_a`` to ``_c``
     - Three seeds of 100 random runs, switches, stops, cancelled stops,
       stops while held and alignment word changes, under random backpressure
   * - ``n306_gaps``
     - Four seeds of 100 superframes of a Z = 17, n = 306 profile, with
       payload offered in half of the cycles and the line ready in 95 % of
       them, so that every beat holds a parity tail, a run and a parity head
   * - ``slow_source_stops``
     - 40 stops after one to eight superframes of a Z = 18, n = 360 profile,
       with payload offered in 30 % of the cycles, each stop given 20,000
       cycles to reach ``tx_idle``
   * - ``late_stop_z28``
     - A clear 300 cycles into a wait for the last 32 payload bits of the
       third superframe of a Z = 28, ``nb`` = 16 profile, with payload
       offered again 200 cycles later. The line must end with that
       superframe, and the payload after the clear must wait for the next
       start.
   * - ``late_switch_z34``
     - A switch request while the second superframe of a Z = 34, ``nb`` = 16
       profile (17 beats) waits for its last 64 payload bits, with payload
       39 cycles later. The new profile must start right after that
       superframe.
   * - ``late_stop_short_z16``, ``late_switch_short_z16``
     - The same for n = 128, with the fifth superframe 96 payload bits short
   * - ``late_stop_z17``, ``late_switch_z17``
     - The same for Z = 17, ``nb`` = 16 and an alignment word of 80 bits,
       with the third superframe 48 bits short. The superframe ends inside a
       beat, in a piece of its own in the layout build and joined to the next
       run at full size.
   * - ``cancel_waiting_short_z21``, ``cancel_waiting_z17``
     - A clear that is set again 0 to 8 cycles later while the superframe
       waits for its last 64 (48) payload bits, with payload 28 cycles after
       the set. The side must not stop and no payload bit may be lost.
   * - ``cancel_race``
     - Payload at the full rate for all but the last 128 payload bits of the
       fourth superframe of an n = 128 profile. A clear 0 to 10 cycles after
       the last transfer is set again 4 cycles later, and payload comes back
       3 cycles after the set. The side must not stop.
   * - ``boundary_sweep``
     - A clear, a switch request and a set after a clear, each from one
       cycle before to three cycles after the transfer that ends a wait, at
       eight waiting points (nine at full size, with 16 parity beats at
       Z = 256). Every request in the window of Stopping and switching must
       act at the boundary and every later one at the next.
   * - ``start_window_sweep``
     - Starts of six profiles under four line stall patterns (always ready,
       ready every other cycle, stalled 6 of every 16 cycles, ready in 70 %
       of the cycles at random). The profiles are Z = 16, ``nb`` = 8 with
       alignment words of 63 and 32 bits, Z = 32, ``nb`` = 9, the build's
       largest Z with ``mb`` = 16 and two random shapes. The stopped run
       leaves 0 to 4 payload beats queued (0, 1 and 4 when a superframe
       carries more than four beats of payload). The set comes in the first
       cycle that no longer cancels the stop, at least two cycles after the
       clear, or once the side is idle. Cycles count as at the top level, so
       S is the cycle in which the ``CTRL`` write that sets ``TX_ENABLE``
       completes, one cycle before ``tx_enable`` rises. A clear or a select
       is swept from S + 2 to two cycles past the window, every cycle next to
       S and to the anchor and one sample between. Each stop must come no
       later than the Transmit path boundary of the interface specification,
       and exactly there when the request completes more than four cycles
       after the later of S and the last line beat of the stopped run.
   * - ``resume_window_sweep``
     - Switches from the Z = 16, ``nb`` = 8 profile to each of the same six
       profiles under the same stall patterns, with 0 to 4 payload beats
       offered during the hold. The first run ends nearest after a payload
       beat start, so a full queue can decide three boundaries of the new
       profile. D is the cycle in which ``tx_hold`` falls, at whose end
       ``IRQ_STATUS.TX_SWITCH_DONE`` is set. A clear or a select completing
       in D to D + 3 must act no later than the Transmit path boundary, and
       exactly there after D + 1.
