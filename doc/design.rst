Chuzhou-FEC design
==================

This document describes how the block is built: its units, the signals between
them and the decoder core schedule. What is visible at the ports and registers
is specified in the interface specification, which takes precedence.

Units
-----

.. code-block:: text

   s_axis_txp -> czf_tx_framer -> czf_encoder -> czf_tx_gearbox -> m_axis_txc
   s_axis_llr -> czf_rx_framer -> czf_dispatch -> czf_core x NUM_CORES -> czf_output -> m_axis_pay
   APB <-> czf_regs <-> czf_profile (table, validator, schedule broadcast)        irq

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Registers and profiles
     - ``czf_regs``, ``czf_profile``, ``czf_validator``
     - APB slave, control and status, interrupt, statistics and snapshot,
       profile table, validation, default code preload, switch sequencing,
       schedule broadcast
   * - Transmit
     - ``czf_tx_framer``, ``czf_encoder``, ``czf_tx_gearbox``
     - Payload cutting, alignment word, parity, line packing
   * - Receive framer
     - ``czf_rx_framer``
     - Hunt, presync, lock, delivery runs with codeword marks, alignment pinning
   * - Dispatcher
     - ``czf_dispatch``
     - Clamp, column-block gearbox, core choice, tags, input buffer writes
   * - Decoder core
     - ``czf_core``, ``czf_core_ctrl``, ``czf_core_dp``, ``czf_qsn``,
       ``czf_cnu``
     - Layered offset min-sum decoding, early stop, unload
   * - Output
     - ``czf_output``
     - In-order release, payload packing, codeword status
   * - Common
     - ``czf_ram_1r1w``, ``czf_fifo``, ``czf_reset_sync``
     - RAM wrapper, FIFO, reset synchronizer

Every module takes the configuration struct ``czf_pkg::czf_cfg_t`` as the
parameter ``CFG`` and its request and response structs as type parameters whose
defaults are the ``czf_pkg`` types. The package selects the full-size
configuration, or the layout configuration when ``CZF_LAYOUT`` is defined.

Signals between units
---------------------

Profile unit to the datapaths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tx_hdr`` and ``rx_hdr`` (``czf_code_hdr_t``) hold the active header of each
side. They change only during that side's switch, from the first broadcast
cycle on. ``kb`` is filled in as ``nb - mb``.

The schedule is broadcast on ``rx_sched_valid`` with ``rx_sched_entry`` (to
every core) and on ``tx_sched_valid`` with ``tx_sched_entry`` (to the encoder),
at most one ``czf_sched_entry_t`` per cycle with gaps allowed, in processing
order: position 0 to
``mb-1``, and within a position the entries of its base row in list order.
``last`` marks the final entry. After reset the loader writes the default code
into profile 0 and broadcasts it to both sides before ``STATUS.READY`` rises.
In the layout configuration it only writes the table, and no broadcast runs
until software selects a profile.

Receive switch: the profile unit raises ``rx_hold``. The framer stops at the end
of the superframe being delivered (at once when not in lock), empties its output
registers and raises ``rx_held``. The profile unit then waits for
``dispatch_idle`` (no codeword data in the dispatcher and no write or commit
outstanding) and for every core's ``status.idle`` with ``status.ibuf_free``,
broadcasts, and drops ``rx_hold``. The framer drops ``rx_held`` one cycle later
and resumes.

Transmit switch: the profile unit raises ``tx_hold``. The transmit unit stops at
the superframe boundary that the hold reaches at the payload input (Transmit
path in the interface specification), once the encoder has finished the
superframe before it (at once when stopped), and raises ``tx_held``. The gearbox keeps any partial
line beat so that the line stays contiguous. The profile unit broadcasts, the
encoder rebuilds its column-major table from the broadcast, and ``tx_hold``
falls.

Registers to the datapaths
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ctrl`` (``czf_ctrl_t``) carries the enables and the framer settings. The
transmit unit returns ``tx_idle``, the framer ``rx_state``
(``czf_rx_state_e``) and ``rx_idle``. The framer reports ``rx_event``
(``czf_rx_event_t``) with one-cycle pulses, and ``aw_errors`` valid with
``superframe``. The output reports ``cw_event_valid`` with ``cw_event``
(``czf_cw_event_t``) in the cycle of each packet's last transfer.

Framer to dispatcher
~~~~~~~~~~~~~~~~~~~~

A valid and ready stream of ``czf_rx_beat_t`` that carries runs of whole
superframes, as the line has them, so a codeword can start anywhere in a beat.
A run starts in a ``cw_start`` beat at LLR ``256 - count`` and ends in a
``cw_last`` beat with LLRs ``0`` to ``count - 1``. ``count`` is 256 inside a
run. ``align_len`` is ``AW_LEN`` on a run start, otherwise 0, and the
dispatcher finds the codeword boundaries from ``n``. Alignment LLRs are
already pinned. The dispatcher clamps -16 to -15. The receive document
(Delivery) gives the whole field table.

Dispatcher to cores
~~~~~~~~~~~~~~~~~~~

Per core ``c``: ``ibuf_wr_valid[c]``, a pulse ``ibuf_commit[c]`` and the core's
``status[c]`` (``czf_core_status_t``). Shared by all cores: ``ibuf_wr``
(``czf_ibuf_wr_t``) and ``ibuf_desc`` (``czf_cw_desc_t``). With
``ibuf_wr_valid[c]``, lane ``l`` writes column block ``8*address[l]+l`` when
``enable[l]`` is set. LLR ``t`` of the block is position ``t``. The commit
pulse, with the descriptor, comes in or after the cycle of the codeword's last
write. The dispatcher starts a codeword on a core only while its
``ibuf_free`` is high. ``ibuf_free`` falls in the cycle after a commit and
rises again once the first iteration has read every column block. ``idle`` is
low while the core holds a committed codeword that is queued, decoding or not
yet unloaded. Its output buffer may still hold an unloaded result that waits
for release, because that result no longer depends on the schedule. ``decode_tag`` is the tag of the codeword
decoding, or of the queued one when none decodes.

Cores to output
~~~~~~~~~~~~~~~

Per core: ``res_valid`` (level) and ``res`` (``czf_cw_result_t``), stable until
the one-cycle ``res_release`` pulse from the output. While ``res_valid`` is
high the output reads the output buffer with ``obuf_rd`` (``czf_obuf_rd_t``):
lane ``l`` returns, one cycle later in ``obuf_data[l]``, the hard decisions of
systematic column block ``8*address[l]+l``, bit ``t`` for position ``t``. Bits
at and above ``Z`` are zero.

Decoder core schedule
---------------------

A core processes up to eight circulants per cycle, one per lane, each with all
``Z`` check rows in parallel. A layer's entries are split per lane (lane =
column block mod 8) keeping the list order, and ``W`` is the largest number of
entries in one lane.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - I
     - Pick, claim and rotate: each lane issues its next free entry
   * - A
     - APP or input buffer read, QSN rotation, sign store read, old message
       rebuilt
   * - B1
     - ``Q = APP - R``, magnitude clip, first compare level, Q pushed to the
       Q buffer
   * - B2
     - Rest of the two-minimum search over the lanes, merged into the layer's
       running state, syndrome and sign parity
   * - C
     - Pass two: new message, ``APP = Q + R`` saturated, APP write, committed
       rotation updated, claim cleared

The issue rules, which the default code's cycle model reproduces exactly:

* In each cycle every lane that still has entries of the current layer issues
  the first of them, in list order, whose column block is free. A column block
  is free unless an earlier layer's write of it is pending at a later cycle. A
  write in the same cycle counts as free, and the rotation is then taken from
  stage C.
* The layer's final issue waits until ``t + 4 > Cend(previous layer)``, so that
  its pass two starts after the previous layer's pass two has ended. The next
  layer starts issuing in the cycle after the final issue.
* Pass two of a layer runs from ``Cstart = tlast + 4`` for ``W`` cycles, because
  the last group passes A, B1 and B2 after its issue cycle. In its ``k``-th
  cycle each lane writes the ``k``-th entry it issued.

The early stop flags of the interface specification are set at the end of a
layer's pass one (B2) and cleared by the sign-change flags of pass two (C). The
stop test is made in the first cycle of the layer's pass two, on the flags that
include the clears of the previous layer's last write. A stop cancels the deciding
layer's pass two and every later issue, and releases their claims. At the
iteration limit without a stop, the core unloads at once and keeps a copy of
every column block's hard decisions. A final check then tests every layer on
that copy while the next codeword decodes, and the codeword is uncorrectable if
any layer fails. The output unit holds the last beat of the codeword until the
check has ended, so the flag goes out with ``tlast`` and the check adds no core
time.
