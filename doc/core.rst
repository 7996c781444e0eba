Decoder core
============

A decoder core runs layered offset min-sum decoding on one codeword at a time.
Each cycle, each of its eight lanes can process one circulant, with all ``Z``
check rows in parallel. Column block ``j`` belongs to lane ``j mod 8`` and sits
at address ``j div 8`` in every per-lane store. The core is ``czf_core``, which
contains the schedule store (``czf_core_sched``), the control
(``czf_core_ctrl``), the datapath (``czf_core_dp`` with ``czf_qsn`` and
``czf_cnu``) and the unload unit (``czf_core_unload``).

Stores
------

Every array sits behind ``czf_ram_1r1w``. The sizes below are for the
full-size configuration (``Z_MAX`` 256).

.. list-table::
   :header-rows: 1

   * - Store
     - Organization
     - Written
     - Read
   * - Schedule
     - 16 layers x (per lane: 8 entries of address and shift, entry count,
       first edge), plus the column-to-layer table in flops
     - By the broadcast, one layer at a time
     - At each layer change, one layer ahead
   * - Input LLR buffer
     - 8 lanes x 8 words x 256 x 5 bits
     - By the dispatcher
     - At the first read of each column block
   * - APP
     - 8 lanes x 8 words x 256 x 8 bits, in the rotation of the last writer
     - Stage C
     - Stage I (address), write-through
   * - Check min
     - 16 layers x 256 rows x (``min1``, ``min2``, index, parity), 17 bits
     - End of a layer's pass one
     - Stage I of the same layer one iteration later
   * - Check sign
     - 8 lanes x 64 edges x 256 bits
     - Stage B1
     - Stage I one iteration later
   * - Q buffer
     - 8 lanes x 9 entries x (256 x (9-bit Q, old hard decision), address,
       shift, entry slot), write-through
     - Stage B1
     - One entry ahead of stage C
   * - Channel sign
     - 8 lanes x 8 words x 256 bits
     - Stage A of the first read
     - Unload
   * - Output buffer
     - 8 lanes x 8 words x 256 bits, systematic blocks only
     - Unload
     - Output unit, ``obuf_rd``

The check index names an edge by lane and by its slot in the lane's part of the
layer list, so every edge of a layer has its own index. The Q buffer holds the
largest lane share of a layer (8) plus one entry. The next layer pushes its
first entry one cycle before the current layer pops its first, and from then on
at most one entry per lane is pushed for each one popped.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - I
     - Per lane pick of the first free entry in list order, scoreboard claim,
       read rotation ``(s_new - s_stored) mod Z``, store addresses
   * - A
     - APP or input data, QSN rotation, sign and check-min data, old message
   * - B1
     - ``Q = APP - R``, magnitude clipped to 31, first compare level, Q buffer
       push, check sign write
   * - B2
     - Rest of the two-minimum search, merge into the layer's running state,
       parity and syndrome, check-min write at the layer's last group
   * - C
     - New message, ``APP = Q + R`` saturated to -127..127, APP write,
       committed rotation, scoreboard clear, sign-change flags

A read of a column block that C writes in the same cycle is free. The stage I
rotation then uses the shift from C, and the APP bank forwards the write data.
On one scoreboard bit a claim wins over a clear. The first read of each column
block in a codeword comes from the input buffer with stored rotation 0, and the
first iteration reads no check-min or sign data, so every old message is 0.

The issue rules are those of the decoder core schedule in the design document.
The final issue of a layer at cycle ``t`` waits while ``t + 4`` is not after the
previous layer's last C cycle. Pass two runs from ``t + 4``, the cycle after
the last group's B2, for ``W`` cycles, and in its ``k``-th cycle each lane
writes the ``k``-th entry it issued. The layer state (``min1``, ``min2``,
index and parity per row) is registered at the end of pass one and held for
pass two.

Early stop, sweep and unload
----------------------------

Each processing position has a valid flag, cleared when a codeword starts. At
the end of a layer's pass one its flag is set to whether the layer's syndrome
is zero. Every C write whose APP signs changed clears the flags of all layers
that hold that column block. Stage C registers the rows whose sign flipped,
because their reduction over 256 rows does not fit behind the sum, so a clear
reaches the flags one cycle after its write. A write in the cycle of a layer's
pass-one end belongs to an earlier layer, so its clears do not touch that
layer's new flag.

The stop test is made in the cycle after a layer's pass one ends, on the
registered flags with the clears still on their way. That cycle is the first
of the layer's own pass two, so a stop suppresses its writes. A stop cancels
the deciding layer's pass two and everything issued after it. The pipeline, the
Q buffer and the scoreboard are then emptied.

When the iteration limit is reached without a stop, the core waits until the
last pass two and its flag clears are done. It then checks every layer whose
flag is clear in a pass-one-only sweep that reads the final APP values. The
codeword is uncorrectable if any of these layers has a nonzero syndrome, and
the sweep ends at the first such layer.

The unload reads one column word per cycle from all lanes. It undoes the
stored rotation with a one-bit QSN by ``(Z - s_stored) mod Z``, takes the
channel sign for a column block that was never written, writes the systematic
hard decisions to the output buffer and counts the bits that differ from the
channel signs. It starts only while the output buffer is free. In the cycle of
the last unload read, a queued codeword starts, so its first layer overlaps the
rest of the unload.

Interface timing
----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Timing
   * - First issue of a codeword
     - The cycle after its commit when the core is idle
   * - ``ibuf_free`` rising
     - The cycle after the first iteration's final issue
   * - Stop decision
     - The cycle after the deciding layer's pass one ends
   * - ``res_valid`` rising
     - Four cycles after the last unload read
   * - ``idle`` high
     - No codeword queued, decoding, waiting for the output buffer or in the
       unload
   * - ``iteration_start``
     - The cycle in which processing position 0 first issues, every iteration

You load a new schedule only while ``status.idle`` and ``status.ibuf_free``
are high. The schedule store and the column-to-layer table keep their contents
through a reset, like RAM, so a core that was loaded before a reset can decode
again without a new broadcast.

Figures
-------

``make test-core`` measures the cycles per iteration on the default code, from
the ``iteration_start`` pulses, and the core time of a default codeword at eight
iterations, from the first read opportunity to ``res_valid``, and prints both as
TARGET lines. The requirements are at most 30 cycles per iteration, equal to the
count of the default code's cycle model, and at most 261 cycles per codeword.
These figures have not yet been recorded here from a ``make test-core`` run.
