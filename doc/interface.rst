Chuzhou-FEC interface specification
===================================

Chuzhou-FEC is a soft-decision QC-LDPC FEC with a superframe framer. The
transmit side takes a payload bit stream, builds superframes of eight
codewords and encodes each codeword with the active code profile. The receive
side takes 256 five-bit LLRs per cycle, finds the superframe alignment, cuts the
stream into codewords, decodes each codeword on one of several layered offset
min-sum cores and releases the payload in input order. Everything runs on one
clock, ``clk`` (533 MHz), with one asynchronous active-low reset, ``rst_n``.

This document gives everything that is visible at the ports and registers. The
reference model and the tests are written from it.

Ports
-----

All streams follow AXI4-Stream rules: a transfer happens on a rising edge of
``clk`` where ``tvalid`` and ``tready`` are both high, and a source holds
``tvalid`` and its data until the transfer.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released through a synchronizer
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB byte address, bits 1:0 ignored
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB data
   * - ``pstrb``
     - in
     - 4
     - Must be all ones on a write, otherwise the write is refused
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB completion and error
   * - ``irq``
     - out
     - 1
     - Level interrupt, OR of ``IRQ_STATUS & IRQ_ENABLE``
   * - ``s_axis_llr_tvalid``, ``s_axis_llr_tready``
     - in, out
     - 1
     - Received LLR stream handshake
   * - ``s_axis_llr_tdata``
     - in
     - 1280
     - LLR ``i`` of the beat in bits ``5i+4:5i``, two's complement, line bit
       ``i`` of the beat
   * - ``m_axis_pay_tvalid``, ``m_axis_pay_tready``
     - out, in
     - 1
     - Decoded payload handshake
   * - ``m_axis_pay_tdata``
     - out
     - 256
     - Payload bit ``i`` of the beat in bit ``i``
   * - ``m_axis_pay_tlast``
     - out
     - 1
     - Last beat of a codeword's packet
   * - ``m_axis_pay_tuser``
     - out
     - 34
     - Codeword status, constant over the packet except ``uncorrectable``
       (see below)
   * - ``s_axis_txp_tvalid``, ``s_axis_txp_tready``
     - in, out
     - 1
     - Transmit payload handshake
   * - ``s_axis_txp_tdata``
     - in
     - 256
     - Payload bit ``i`` of the beat in bit ``i``
   * - ``m_axis_txc_tvalid``, ``m_axis_txc_tready``
     - out, in
     - 1
     - Coded line handshake
   * - ``m_axis_txc_tdata``
     - out
     - 256
     - Line bit ``i`` of the beat in bit ``i``
   * - ``m_axis_txc_tuser``
     - out
     - 9
     - Superframe start mark (see below)

Payload ``tuser``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``cw_index``
     - Index of the codeword in its superframe, 0 to 7
   * - 3
     - ``uncorrectable``
     - The final hard decisions do not satisfy every check. Given on the
       ``tlast`` beat only, zero on the other beats of the packet
   * - 8:4
     - ``iterations``
     - Iterations used, 1 to 16
   * - 24:9
     - ``corrected``
     - Codeword bits whose hard decision differs from the channel sign
   * - 33:25
     - ``last_bits``
     - Valid payload bits in the packet's last beat, 1 to 256

Coded line ``tuser`` is ``{sf_offset[7:0], sf_start}``. ``sf_start`` is high on
the beat that holds bit 0 of a superframe, and ``sf_offset`` gives that bit's
position in the beat. Both are zero on other beats.

Conventions
-----------

These conventions hold in every unit, in the reference model and in the tests.

* A positive LLR favors bit 0. The hard decision of an LLR or an APP value is
  its sign bit, so zero decodes as 0.
* A code has ``Z`` (the circulant size), ``mb`` row blocks and ``nb`` column
  blocks. ``kb = nb - mb``, the codeword length is ``n = nb*Z`` bits and the
  systematic length is ``k = kb*Z`` bits.
* Codeword bit ``j*Z + t`` is position ``t`` of column block ``j``. Column
  blocks ``0`` to ``kb-1`` are systematic and hold the codeword's ``k``
  information bits in order. Blocks ``kb`` to ``nb-1`` are parity.
* The circulant ``P^s`` has its one in row ``r`` at column ``(r + s) mod Z``.
  Check ``r`` of base row ``i`` therefore contains position ``(r + s_ij) mod Z``
  of every column block ``j`` that has a circulant in that row.
* Line bits are codeword bits in ascending order. Codewords follow each other
  with no gap, and so do superframes while a side runs.
* Column block ``j`` is handled by lane ``j mod 8`` in every core and in the
  encoder.

Superframe
----------

A superframe holds eight codewords of the active profile, ``8*n`` line bits.
The alignment word of ``L`` bits (32 to 128, from ``FRAMER_CFG.AW_LEN``)
occupies the first ``L`` information bits of codeword 0, so bit ``i`` of the
word is codeword bit ``i``. The payload fills the remaining information bits in
order, ``k - L`` bits in codeword 0 and ``k`` bits in codewords 1 to 7, so a
superframe carries ``8*k - L`` payload bits. Bit ``i`` of the alignment word is
bit ``i mod 32`` of register ``AW_WORD[i/32]``.

Transmit path
-------------

While ``CTRL.TX_ENABLE`` is set and the transmit side is not switching
profiles, the block takes payload beats on ``s_axis_txp`` and delivers coded
beats on ``m_axis_txc``. Payload bits are used in arrival order and without
gaps across beats, codewords and superframes. The first superframe after the
side starts begins at bit 0 of a new line beat.

The line is the only limit on the rate. While payload is offered every cycle
and ``m_axis_txc_tready`` is high, ``m_axis_txc_tvalid`` is high every cycle
for every profile, and ``s_axis_txp_tready`` is low only while the line is
busy with parity or the alignment word. At ``Z = 256`` a codeword takes ``kb``
payload beats and ``mb`` parity beats.

The encoder computes the parity of each codeword so that every check of the
profile is satisfied. With the row accumulators ``lambda_i`` (the XOR of the
systematic blocks of base row ``i``, each rotated by its shift) the parity
blocks are ``p = XOR of all lambda_i`` for block ``kb``, then
``q_0 = lambda_0 ^ P^a(p)`` and ``q_i = q_(i-1) ^ lambda_i`` for
``i = 1`` to ``mb-2``, with ``P^0(p) = p`` added at row ``x``. Block
``kb+1+i`` holds ``q_i``. Any parity that satisfies all checks is the same
parity, so the model may compute it in any way.

Clearing ``TX_ENABLE`` stops the side at a transmit superframe boundary. The
superframe before the boundary is completed, which needs its payload, and the
line bits after its end in its last beat are zero. Payload bits left in a
partly used payload beat are discarded. ``STATUS.TX_IDLE`` is high while the
transmit side is stopped and its last line beat has been transferred.

A clear of ``TX_ENABLE`` or an accepted ``TX_SELECT`` write acts at a boundary
when it completes before the cycle in which ``s_axis_txp`` transfers the beat
that holds the first payload bit of the superframe after that boundary. When it
completes after that cycle, it acts at the boundary after. In that cycle
itself, a clear still acts at the boundary and a select acts at the boundary
after. This holds whatever ``m_axis_txc_tready`` does. While every payload bit
of a superframe has been transferred and the first one of the next has not, a
clear or a select therefore acts at once, and the side does not wait for more
payload. A payload beat that also holds the first bits of the next superframe
commits the side to that superframe, so a clear after its transfer waits for the
rest of that superframe's payload.

Setting ``TX_ENABLE`` again cancels a clear when the set completes no later
than the cycle in which ``s_axis_txp`` transfers the beat that holds the last
payload bit of the superframe before the boundary. The next superframe then
follows with no gap, and no payload bit is lost. After that cycle a set does
not cancel the stop, and the side stops at the boundary and starts again with
a new superframe at bit 0 of a new line beat.

The start of a run is a boundary like the others, so a clear that completes no
later than the transfer of the run's first payload beat stops the side before
it sends a superframe. A run can begin with payload beats that the side took
before it started, while it was stopping or while a profile was loaded. The
boundaries whose first payload bit these beats hold are decided one per cycle
once the run starts, so for a few cycles a clear or a select can act before the
boundary that the rule above gives. It then acts at any boundary from the one
at which the run starts or resumes up to the one that the rule gives. This can
happen for a clear or a select that completes in one of two windows:

* From the set of ``TX_ENABLE`` that starts the side to four cycles after the
  later of that set and the transfer on ``m_axis_txc`` of the last line beat
  before the start, both included. When the side has sent nothing since
  reset, the window ends four cycles after the set.
* From an accepted ``TX_SELECT``, or from a set while a transmit switch is
  pending, to the cycle after the one at whose end
  ``IRQ_STATUS.TX_SWITCH_DONE`` is set, both included.

In the second window the cancel rule has one more case. A clear that completes
after the transfer of the beat that holds the last payload bit of the
superframe before the switch boundary is cancelled by a set that completes
before the cycle at whose end ``IRQ_STATUS.TX_SWITCH_DONE`` is set. The side
then resumes at the switch boundary with no gap.

Receive framer
--------------

The framer works on the sign bits of the incoming LLRs (sign bit 1 is a line
bit of 1). Line bit positions count 256 per beat from the first beat that
``s_axis_llr`` transfers after the access phase of the ``CTRL`` write that sets
``RX_ENABLE``. That beat holds position 0, and a beat transferred in the access
phase itself is discarded. This holds when the write finds ``STATUS.RX_IDLE``
high and no receive switch pending. A side that is enabled while its switch is
pending starts when the switch ends, and position 0 is then the first beat
transferred on or after the rising edge of ``clk`` that sets
``IRQ_STATUS.RX_SWITCH_DONE``. A side that is enabled again while ``RX_IDLE``
is still low after a disable discards input until the framer has emptied, so
you should wait for ``RX_IDLE`` first.

.. list-table::
   :header-rows: 1

   * - State
     - Behavior
   * - Off
     - ``RX_ENABLE`` is clear. Input is accepted and discarded.
   * - Hunt
     - Every start position is tried, lowest first. A start position ``P``
       matches when the ``L`` sign bits at ``P`` to ``P+L-1`` differ from the
       alignment word in at most ``FRAMER_CFG.TOLERANCE`` bits. The first match
       moves the framer to presync with ``P`` as the superframe start.
   * - Presync
     - Only the expected position ``P + 8*n`` is checked. A match counts. When
       ``FRAMER_CFG.PRESYNC`` matches have been counted after the hunt match,
       the framer locks at that position. A miss returns to hunt.
   * - Lock
     - Every expected position is checked. A match clears the miss count and a
       miss increments it. When the miss count reaches ``FRAMER_CFG.LOSS`` the
       framer loses lock and returns to hunt.

After a presync miss or a loss of lock, hunt resumes with the start positions
of the beat that follows the beat holding the missed position. The first
start position tried after the side starts is position 0.

Delivery starts with the superframe whose alignment word completed lock. Each
superframe whose alignment word was checked in lock, without loss, is delivered
whole. The superframe at which lock is lost is not delivered. In hunt and
presync nothing is delivered and input is accepted every cycle. In lock the
framer stalls its input (``s_axis_llr_tready`` low) when the decoders cannot
take more codewords. Small circulants can also stall it, because at most eight
column blocks of one codeword are written per cycle. A profile with ``Z*nb``
below ``256*ceil(nb/8)`` cannot be taken at the line rate, and some profiles
with ``Z`` from 33 to 56 lose up to about 10%, depending on the alignment
offset.

In every delivered superframe the ``L`` alignment positions of codeword 0 are
replaced by LLRs of magnitude 15 with the known sign (+15 for a word bit of 0,
-15 for 1), and the alignment-word bit errors (the mismatches counted at that
position) are added to ``STAT_AW_ERRORS``. Both statistics count a superframe
when its last LLR has been delivered. A codeword is passed on as soon as its
last LLR has arrived, without waiting for later input. Every other LLR of value -16 is
delivered as -15, so every LLR the decoders see lies in -15 to +15.

Clearing ``RX_ENABLE`` takes effect at once in hunt and presync, and at the end
of the superframe being delivered in lock (the last one whose alignment word has
been checked). Setting it again before that boundary cancels the stop.
Disabling is not a loss of lock. ``STATUS.RX_IDLE`` is high once the framer is
off and holds no data. Codewords already delivered keep the alignment length
they were delivered with.

At the ports, an alignment word counts as checked in lock when six beats after
the beat that completes it have been transferred on ``s_axis_llr`` up to and
including the access phase of the ``CTRL`` write that clears ``RX_ENABLE``, or
of an accepted ``RX_SELECT`` write. It does not count when the beat that
completes it was transferred fewer than five cycles before that access phase
(fewer than four for a select), or later. In between, either can happen,
because the check travels with the beat through a pipeline that stalls when
the decoders cannot take more. With input transferred every cycle and no
stall, the word counts exactly when the beat that holds its first bit was
transferred at least six cycles before the access phase (five for a select).

After reset the settings are: alignment word ``5A0F3C96E1D24B87C3A569F01E2DB478``
(``AW_WORD3`` to ``AW_WORD0``), ``AW_LEN`` 64, ``TOLERANCE`` 8, ``PRESYNC`` 2
and ``LOSS`` 4.

Codeword dispatch and output order
----------------------------------

Each delivered codeword is given a sequence number and assigned to a core when
its first LLRs arrive. The choice is: an idle core with a free input buffer,
lowest index first; otherwise, among busy cores with a free input buffer, the
one decoding the oldest codeword; otherwise the framer is stalled. The choice is
not visible at the ports except through timing.

Codewords leave ``m_axis_pay`` in exactly the order in which they were
delivered by the framer, one packet per codeword, none lost or duplicated.
A packet holds the codeword's information bits from bit ``L`` (codeword 0) or
bit 0 (codewords 1 to 7) up to bit ``k-1``, 256 per beat in order, with the last
beat filled from bit 0 and its unused bits zero. ``tlast`` marks the last beat.

Decoder
-------

Each codeword is decoded with the receive profile that was active when it was
delivered. The decoder is a layered offset min-sum decoder with 5-bit channel
LLRs, 6-bit check messages and 8-bit APP values. The arithmetic below is exact,
and the reference model reproduces it bit for bit.

Let ``c_v`` be the channel LLR of codeword bit ``v`` as delivered by the framer
(in -15 to +15). Every APP value starts at ``A_v = c_v`` and every check message
starts at zero. The profile's layers are processed in its processing order,
``mb`` layers per iteration. Processing one layer means, for every check ``r``
of the layer (``0 <= r < Z``) and every edge ``e`` of the check (one per
circulant of the layer, in the layer's entry order), with ``v_e`` the codeword
bit of that edge:

1. ``Q_e = A_(v_e) - R_e``, exact (the range is -158 to +158).
2. ``hd_e`` is the sign bit of ``A_(v_e)`` and ``s_e`` the sign bit of ``Q_e``.
3. ``m_e = min(|Q_e|, 31)``.
4. ``min1`` is the smallest ``m_e``, ``idx`` an edge where it occurs, and
   ``min2`` the smallest ``m_e`` over the other edges. The choice of ``idx``
   among equal values does not change any result.
5. ``parity`` is the XOR of all ``s_e``.
6. The new message is ``R_e = sgn * max(M - offset, 0)``, with ``M = min2`` for
   ``e = idx`` and ``min1`` otherwise, ``sgn = -1`` when ``parity XOR s_e`` is
   1 and ``+1`` otherwise. A message of magnitude 0 is 0.
7. ``A_(v_e) = clamp(Q_e + R_e, -127, +127)``.

Steps 1 to 6 use the values before the layer, so every check of a layer sees
the same APP values. The core stores ``min1``, ``min2``, ``idx``, ``parity``
and the message signs and rebuilds the previous message ``R_e`` from them,
which gives exactly the message written one iteration earlier.

A layer is clean when every one of its checks has an even number of edges with
``hd_e = 1``. Early stop keeps one valid flag per layer, all cleared when a
codeword starts:

* When a layer has finished steps 1 to 6, its flag is set to whether it is
  clean.
* When a layer has written its new APP values, every layer that contains a
  column block in which some APP sign bit changed in that layer's step 7 has
  its flag cleared. This includes the layer itself.

The decoder stops as soon as all ``mb`` flags are set, checked right after a
layer's step 6 (after the flag updates of every earlier layer). That layer's
step 7 and every later layer are not performed. The current APP signs then
satisfy every check. The reported ``iterations`` is the iteration in which the
deciding layer ran (1 for the first). If the iteration limit is reached with no
stop, ``iterations`` is the limit, and the codeword is marked uncorrectable
exactly when the final hard decisions fail some check of the profile. This
last check runs after the decoding core has its result, so the flag is given
on the ``tlast`` beat, and the packet's last read waits for the check to end.

The check takes a fixed time. Let the width of a layer be the largest number of
its column blocks ``j`` that share one value of ``j mod 8``, and let ``W_total``
be the sum of the widths of the profile's ``mb`` layers (20 on the default
code). The check of a codeword that reached the limit ends ``W_total + 4``
cycles after the core has its result, and the ``tlast`` beat can be held until then,
plus the usual latency from the last read to the last beat. On the default code
the check ends before the last read is due, so no packet is held. On a profile
with few beats per packet and many layers, the hold adds latency. The core
starts its next codeword while the check runs.

The hard decisions are the sign bits of the final APP values. The
``corrected`` count is the number of the ``n`` codeword bits (parity included)
whose hard decision differs from the sign bit of ``c_v``. The payload is the
hard decisions of the information bits, with the alignment bits dropped as
described above.

Code profiles
-------------

Four profiles are resident. A profile has a header and, for each base row, a
list of up to 32 circulants (entries), each a column block and a shift. The
decoder processes the base rows in the profile's processing order, and within
a layer the entries in list order. The encoder and the parity rules use base-row
order.

A profile is valid only after it has been committed and has passed validation.
The validator reads the header and the entries of base rows ``0`` to ``mb-1``,
entries ``0`` to ``weight-1``, one entry per cycle, and finishes within 600
cycles of the commit whatever else happens on APB. To keep that bound, an entry
of a profile cannot be read during its validation (see Rules where requests
meet). If a profile has several faults, its status is the lowest code among
them.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``VALID``
     - Validation passed
   * - 1
     - ``UNCOMMITTED``
     - Written since the last commit, or never committed since reset
   * - 2
     - ``BUSY``
     - Validation running
   * - 3
     - ``BAD_Z``
     - Z outside 16 to ``Z_MAX`` (256, or 64 in the layout configuration)
   * - 4
     - ``BAD_MB``
     - ``mb`` outside 4 to 16
   * - 5
     - ``BAD_NB``
     - ``nb`` above 64 or below ``2*mb``
   * - 6
     - ``BAD_ITER``
     - Iteration limit outside 1 to 16
   * - 7
     - ``BAD_ORDER``
     - Positions ``0`` to ``mb-1`` of the processing order are not a
       permutation of ``0`` to ``mb-1``
   * - 8
     - ``BAD_ROW_WEIGHT``
     - A base row below ``mb`` has weight 0 or above 32
   * - 9
     - ``BAD_SHIFT``
     - A shift of Z or more
   * - 10
     - ``BAD_COLUMN``
     - A column block of ``nb`` or more
   * - 11
     - ``DUP_COLUMN``
     - A column block twice in one base row
   * - 12
     - ``BAD_COL_WEIGHT``
     - A column block below ``nb`` in no base row or in more than 8
   * - 13
     - ``BAD_PARITY``
     - The parity part does not have the form below

The parity part must have this form. Column block ``kb`` has exactly three
circulants, at base rows 0, ``x`` and ``mb-1`` for some ``0 < x < mb-1``, with
shifts ``a``, 0 and ``a`` for any ``a`` below Z. Column block ``kb+1+j`` (``j = 0`` to ``mb-2``) has
shift-0 circulants at base rows ``j`` and ``j+1`` and nowhere else.

Only the header fields and entries listed above are read. Entries that have not
been written since reset hold unknown values, so you must write every entry
that the header makes used.

After reset a loader writes the default code into profile 0, marks it valid and
makes it active on both sides. Profiles 1 to 3 have all header fields, the row
weights included, zero and status ``UNCOMMITTED``. The default code has
Z = 256, ``mb`` = 8, ``nb`` = 40, 160 circulants and an iteration limit of 8.
Its tables are generated into ``rtl/czf_default_code_pkg.sv`` and
``dv/model/czf_default_code.h``, and the default code document describes how
they were built. A build whose ``Z_MAX`` is below 256 cannot use the default
code, and starts without an active profile as described under Layout
configuration.

Profile switching
-----------------

You select a profile per side by writing ``TX_SELECT`` or ``RX_SELECT``. The
write is accepted when the profile is valid, no switch is pending on that side
and ``AW_LEN`` is below ``k`` of the profile. Otherwise it is refused with
``pslverr`` and the reason is left in ``SELECT_STATUS``. When several reasons
apply, ``SELECT_STATUS`` gives the first of pending, not valid and alignment
too long. An accepted select makes the profile pending on that side. Selecting
the active profile performs a full switch. ``STATUS.TX_ACTIVE`` and
``RX_ACTIVE`` change when the new profile starts to load, and the pending flag
clears and the switch-done cause is set when loading ends. Committing a valid
profile that is not in use is accepted and validates it again.

A receive switch waits for the end of the superframe being delivered (the last
one whose alignment word was checked before the select, see Receive framer),
holds the framer there, waits until every codeword already delivered has left
the framer and the dispatcher and every core is idle with an empty input
buffer, loads the new profile into every core and resumes. A framer held in
lock takes up to six more beats, which wait in its pipeline and are framed
with the new profile, and then holds ``s_axis_llr_tready`` low. When the framer is not in lock there is no boundary to wait for, and
it is held in hunt (input accepted and discarded) until the cores drain.
Hunting then starts again from position 0 at the next beat, as after an enable.
Codewords decoded before the switch are released with their own profile's
length and alignment bits. After the switch the framer expects the next
alignment word at the boundary it stopped at and uses the new superframe length
from there on.

A transmit switch waits for the transmit superframe boundary given under
Transmit path, lets the encoder finish the superframe before it, loads the new
profile and resumes. The line bit stream stays contiguous across the switch, so
the new profile's first superframe follows the last old one with no gap.
``m_axis_txc`` may pause while the profile is loaded. When the side is stopped
the switch completes without waiting.

Each completed switch sets its interrupt cause. A side that is enabled while
its own switch is pending starts after the switch.

Registers
---------

All registers are 32 bits. Unlisted bits read as zero and are ignored on write.
An access to an unmapped address completes with ``pslverr`` high and reads zero.
A write to a read-only register is refused with ``pslverr``, and a read of a
write-only register returns zero without an error. A refused write changes
nothing. Every access completes in the access phase (no wait states), except a
read of a profile entry, which takes one wait state. From reset until the
default profile is loaded, ``pready`` stays low.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - Constant ``0x435A4601``
   * - 0x0004
     - ``CTRL``
     - RW
     - bit 0 ``TX_ENABLE``, bit 1 ``RX_ENABLE``
   * - 0x0008
     - ``CMD``
     - WO
     - bit 0 ``SNAPSHOT``, bit 1 ``STATS_CLEAR`` (write 1 to act)
   * - 0x000C
     - ``STATUS``
     - RO
     - 1:0 ``RX_STATE`` (0 off, 1 hunt, 2 presync, 3 lock),
       2 ``LOCKED`` (``RX_STATE`` is 3), 3 ``TX_IDLE``, 4 ``RX_IDLE``,
       5 ``TX_SWITCH_PENDING``, 6 ``RX_SWITCH_PENDING``, 7 ``READY``,
       9:8 ``TX_ACTIVE``, 11:10 ``TX_PENDING`` (0 when no switch is pending),
       13:12 ``RX_ACTIVE``, 15:14 ``RX_PENDING`` (0 when no switch is
       pending), 16 ``VALIDATOR_BUSY``, 17 ``TX_NO_PROFILE``,
       18 ``RX_NO_PROFILE``
   * - 0x0010
     - ``IRQ_STATUS``
     - RW1C
     - 0 ``LOCK_GAINED``, 1 ``LOCK_LOST``, 2 ``UNCORRECTABLE`` (set at the last
       beat of an uncorrectable codeword's packet), 3 ``VALIDATION_DONE``
       (set when a validation ends, whatever its status), 4 ``RX_SWITCH_DONE``,
       5 ``TX_SWITCH_DONE``
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x0018
     - ``TX_SELECT``
     - RW
     - 1:0 profile. Reads the pending profile, or the active one when none is
       pending
   * - 0x001C
     - ``RX_SELECT``
     - RW
     - As ``TX_SELECT``, for the receive side
   * - 0x0020
     - ``SELECT_STATUS``
     - RO
     - 1:0 result of the last select write (0 accepted, 1 ``NOT_VALID``,
       2 ``ALIGN_TOO_LONG``, 3 ``PENDING``), reads 0 until the first select
   * - 0x0030
     - ``FRAMER_CFG``
     - RW
     - 7:0 ``AW_LEN`` (32 to 128), 12:8 ``TOLERANCE`` (0 to 31),
       19:16 ``PRESYNC`` (1 to 15), 23:20 ``LOSS`` (1 to 15)
   * - 0x0040 to 0x004C
     - ``AW_WORD0`` to ``AW_WORD3``
     - RW
     - Alignment word bits ``32w+31`` to ``32w``
   * - 0x0100
     - ``STAT_DECODED``
     - RO
     - Codewords released
   * - 0x0104
     - ``STAT_UNCORRECTABLE``
     - RO
     - Codewords released with ``uncorrectable`` set
   * - 0x0108, 0x010C
     - ``STAT_CORRECTED_LO``, ``_HI``
     - RO
     - 48-bit sum of ``corrected`` (``_HI`` holds bits 47:32)
   * - 0x0110, 0x0114
     - ``STAT_CODE_BITS_LO``, ``_HI``
     - RO
     - 48-bit sum of ``n`` over released codewords
   * - 0x0118
     - ``STAT_SUPERFRAMES``
     - RO
     - Superframes delivered by the framer, counted at their last LLR
   * - 0x011C
     - ``STAT_AW_ERRORS``
     - RO
     - Alignment-word bit errors in delivered superframes
   * - 0x0120
     - ``STAT_LOCK_LOSSES``
     - RO
     - Losses of lock
   * - 0x0140 to 0x017C
     - ``STAT_ITER_HIST0`` to ``15``
     - RO
     - Codewords released with ``i+1`` iterations in bin ``i``
   * - 0x1000 + 0x1000*p
     - Profile ``p`` window
     - see below
     - Profiles 0 to 3

The pre-FEC bit error ratio is ``STAT_CORRECTED / STAT_CODE_BITS``. Codeword
statistics count at the transfer of a packet's last beat. Every counter wraps
at its width.

Statistics are read through a snapshot. Writing ``CMD.SNAPSHOT`` copies every
counter to its shadow register in one cycle, and the ``STAT_*`` addresses read
the shadows, so a set read after one snapshot is coherent. An event in the same
cycle as the snapshot may fall on either side of it, but it is counted exactly
once over successive snapshots. ``CMD.STATS_CLEAR`` zeroes every counter. An
event in the same cycle as the clear is counted after it. Both may be written
together, in which case the snapshot takes the values before the clear. The
``STAT_*`` addresses read 0 until the first snapshot. An iteration count
outside 1 to 16 cannot occur, and would fall in no bin. The loading of the
default profile after reset raises no interrupt cause.

Profile window, at offset from the profile's base:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``P_Z``
     - RW
     - 8:0 Z
   * - 0x004
     - ``P_DIM``
     - RW
     - 4:0 ``mb``, 14:8 ``nb``
   * - 0x008
     - ``P_DECODE``
     - RW
     - 4:0 iteration limit, 11:8 min-sum offset
   * - 0x010
     - ``P_ORDER_LO``
     - RW
     - Base row at processing position ``i`` in bits ``4i+3:4i``, positions 0
       to 7
   * - 0x014
     - ``P_ORDER_HI``
     - RW
     - Positions 8 to 15
   * - 0x018
     - ``P_COMMIT``
     - WO
     - Any write commits the profile and starts validation
   * - 0x01C
     - ``P_STATUS``
     - RO
     - 3:0 status code
   * - 0x040 + 4i
     - ``P_WEIGHT[i]``
     - RW
     - 5:0 row weight of base row ``i`` (``i`` from 0 to 15)
   * - 0x800 + 4(32i+e)
     - ``P_ENTRY[i][e]``
     - RW
     - Entry ``e`` of base row ``i``: 5:0 column block, 24:16 shift

Rules where requests meet
-------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write to a profile window that is active or pending on either side
     - Refused with ``pslverr``
   * - Write to a profile window during its validation
     - Refused with ``pslverr``
   * - Read of ``P_ENTRY`` of a profile during its validation
     - Refused with ``pslverr`` and no wait state, reads zero. The other
       registers of the window can be read.
   * - Accepted write to a profile window (``P_COMMIT`` excepted)
     - Status becomes ``UNCOMMITTED``, so the profile must be committed again
   * - ``P_COMMIT`` of a profile that is active or pending, or while the
       validator is busy with any profile
     - Refused with ``pslverr``
   * - Select while a switch is pending on that side
     - Refused with ``pslverr``, ``SELECT_STATUS`` 3
   * - Select of a profile that is not valid
     - Refused with ``pslverr``, ``SELECT_STATUS`` 1
   * - Select of a profile with ``k <= AW_LEN``
     - Refused with ``pslverr``, ``SELECT_STATUS`` 2
   * - Write to ``FRAMER_CFG`` or ``AW_WORD*`` unless ``TX_IDLE`` and
       ``RX_IDLE`` are both high and neither enable bit is set
     - Refused with ``pslverr``
   * - ``FRAMER_CFG`` write with a field out of range, or with ``AW_LEN`` not
       below ``k`` of every active and pending profile of both sides
     - Refused with ``pslverr``
   * - ``CTRL`` write that sets an enable bit while ``AW_LEN`` is not below
       ``k`` of that side's active or pending profile
     - Refused with ``pslverr``
   * - ``CTRL`` write that sets an enable bit of a side that has no profile
       and no switch pending
     - Refused with ``pslverr``
   * - Enable cleared in mid-traffic
     - Takes effect at a superframe boundary of the side (at once in hunt and
       presync), as given under Transmit path and Receive framer
   * - Snapshot or clear while counters update
     - As described under Registers
   * - Interrupt cause set in the same cycle as a write of 1 to clear it
     - The cause stays set
   * - Profile write, commit or select in the cycle in which that profile's
       validation ends
     - The order is free: the access sees the profile either still busy or
       with its final status

Reset
-----

``rst_n`` resets the whole block, because there is one clock domain. While it
is low, and after it rises until the default profile is loaded (at most 700
cycles), no stream port accepts or offers a transfer (``tready`` and ``tvalid``
low) and APB transfers do not complete. ``m_axis_pay_tlast`` is low whenever
``m_axis_pay_tvalid`` is low. Every codeword in flight is lost, every
counter is zero, both sides are disabled, the framer settings and interrupt
registers take their reset values, and profile 0 holds the default code,
active on both sides (except in the layout configuration, described below).
From the first cycle in which ``STATUS.READY`` could be read, an APB access
completes normally, ``s_axis_llr`` accepts and discards input (the receive side
is off) and ``s_axis_txp`` holds ``tready`` low until the transmit side is
enabled.

Layout configuration
--------------------

The layout configuration (``CZF_LAYOUT`` defined) has two decoder cores and
``Z_MAX`` 64, and behaves as described above with these exceptions. Its cores
cannot decode the default code (Z = 256), so the block comes out of reset with
no active profile:

* The loader still writes the default code into profile 0, so its header and
  entries read back as in the full-size configuration, but ``P_STATUS`` of
  profile 0 reads ``BAD_Z``, the code that validation would give. No switch
  runs after reset and no interrupt cause is set.
* ``STATUS.TX_NO_PROFILE`` and ``RX_NO_PROFILE`` are high until the first
  profile starts to load on that side, when ``TX_ACTIVE`` or ``RX_ACTIVE``
  changes. Before that ``TX_ACTIVE``, ``RX_ACTIVE``,
  ``TX_SELECT`` and ``RX_SELECT`` read 0, so ``STATUS`` reads ``0x00060098``
  after reset.
* Profile 0 is not in use and can be written and committed like profiles 1
  to 3.
* A ``CTRL`` write that sets the enable bit of a side without a profile is
  refused, unless a switch is pending on that side. ``FRAMER_CFG`` checks
  ``AW_LEN`` only against the profiles of sides that have one.

To start traffic, you write a profile with Z from 16 to 64 into any slot,
commit it and wait until its ``P_STATUS`` reads ``VALID``. You then select it
with ``TX_SELECT`` and ``RX_SELECT``, wait until both switch-pending bits of
``STATUS`` are clear and set the enable bits in ``CTRL``. Each of these first
switches sets its switch-done cause like any other.

In the full-size configuration the default code is active on both sides
before ``STATUS.READY`` rises, so ``TX_NO_PROFILE`` and ``RX_NO_PROFILE``
always read 0.
