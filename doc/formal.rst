Formal verification
===================

The rules that keep codewords in order and intact between the framer and the
payload stream are proved with SymbiYosys on four units and on the path that
joins them. The units are the dispatcher (``czf_dispatch``), the core control
with its scoreboard (``czf_core_ctrl``), the output unit (``czf_output``) and
the profile switch (``czf_switch``). The path is a flow of abstract cores in
front of the output unit, and a longer job outside CI adds the real
dispatcher in front of the cores. The dispatcher, output, switch and flow
proofs use the layout configuration (``CZF_LAYOUT``: two cores, ``Z_MAX`` 64,
64 column blocks). The core control proof uses a smaller configuration of its own (two
lanes, four column words, ``Z_MAX`` 16, four layers), because its state grows
with every lane and column. The rules come from the sections "Codeword
dispatch and output order" and "Profile switching" of the Chuzhou-FEC
interface specification and the sections "Dispatcher to cores", "Cores to
output" and "Signals between units" of the Chuzhou-FEC design.

Each job wraps a unit in a small harness (``dv/formal/*_formal.sv``). The
harness drives the unit's inputs as the protocol allows, keeps a few counters
and models of its own, and states every property as a plain expression over
these and the unit's ports.

Running the proofs
------------------

You run the proofs from the repository root:

.. code-block:: sh

   make formal

``make ci`` runs the same target. The jobs run two at a time
(``FORMAL_PARALLEL`` sets the number), and every job prints one line with its
name, result, engine, kind of proof and run time. The target fails unless every
job passes. A failed, undecided or timed-out proof and a tool error all count
as failures. The job folders and logs are placed in ``build/formal/``, and a
failing job leaves its trace (``engine_0/trace*.vcd``) in its folder. A
k-induction job whose induction step fails reports ``UNKNOWN``, and its trace
(``trace_induct.vcd``) can start from a state that is not reachable. To get a
trace from reset, you run the same task in ``mode bmc`` with a larger depth.
``FORMAL_TIMEOUT`` sets the limit of one job in seconds (1,800 by default).
With two jobs at a time the 17 jobs took 206 s on a shared 8-core machine
(``make formal``), 150 s of it in ``czf_dispatch.blocks``. That job grows with
the load of the machine. In a run beside several other heavy jobs it passed
the limit of 600 s that was then the default and failed, and it passed in
196 s when run alone. The default is 1,800 s because CI runs the proofs beside
the mutant pool. A job that reaches the limit still fails.

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Engine
     - Proof
   * - ``czf_dispatch.owner``
     - Ownership, tags, descriptor
     - smtbmc, yices
     - k-induction at depth 3, unbounded
   * - ``czf_dispatch.blocks``
     - Block writes and commit
     - smtbmc, bitwuzla
     - k-induction at depth 2, unbounded
   * - ``czf_dispatch.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 24
   * - ``czf_core_ctrl.scoreboard``
     - Reads against writes in flight, bypass, drain, Q buffer occupancy
     - smtbmc, boolector
     - k-induction at depth 6, unbounded
   * - ``czf_core_ctrl.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 40
   * - ``czf_flow.tokens``
     - One codeword from commit to packet
     - abc bmc3
     - Bounded, depth 16
   * - ``czf_flow.latency``
     - Packet end within 13 cycles of the commit
     - abc bmc3
     - Bounded, depth 24
   * - ``czf_flow.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 16
   * - ``czf_output.release``
     - Release order, reads, stall cycles
     - smtbmc, boolector
     - k-induction at depth 3, unbounded
   * - ``czf_output.packets``
     - Packet count and order
     - smtbmc, boolector
     - k-induction at depth 3, unbounded
   * - ``czf_output.progress``
     - Release within 17 ready cycles
     - abc bmc3
     - Depth 20 from every invariant state, unbounded with the invariants
   * - ``czf_output.steps``
     - Read steps under backpressure
     - abc bmc3
     - Depth 8 from every invariant state, unbounded with the invariants
       and the stall property
   * - ``czf_output.drain``
     - Packet end within 7 ready cycles
     - abc bmc3
     - Depth 10 from every invariant state, unbounded with the invariants
   * - ``czf_output.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 20
   * - ``czf_switch.drain``
     - Switch only in a drained hold
     - smtbmc, yices
     - k-induction at depth 4, unbounded
   * - ``czf_switch.contract``
     - Drained through the broadcast
     - smtbmc, yices
     - k-induction at depth 4, unbounded
   * - ``czf_switch.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 24

The cover jobs show that the constrained inputs still let each unit do its
work, so the proofs are not vacuous. They reach a codeword committed to the
second core, a third codeword and a commit in a run that starts inside a beat
(dispatcher), a full decode of two layers and two iterations, the start of
the next codeword and a lane of the Q buffer holding all four entries (core
control), the end of the packet of the third codeword
(flow), three packets ended and a release from the second core while the first
one waits (output), and a receive switch and a transmit switch alone (switch).

Dispatcher
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - One core at a time
     - ``ibuf_wr_valid`` and ``ibuf_commit`` each have at most one bit set.
   * - Ownership
     - Every write of a codeword after its first goes to the core of the first
       write, and so does its commit.
   * - Free buffer
     - A codeword's first write goes to a core that reported ``ibuf_free`` in
       the cycle before, and no core is written between a commit to it and
       the next time it reports ``ibuf_free``.
   * - Tags
     - The n-th commit after reset carries tag n (modulo 32), and its
       descriptor carries the ``z``, ``nb`` and ``kb`` of the active profile.
   * - Blocks
     - The writes of a codeword cover column blocks 0 to ``nb-1`` in order,
       each exactly once, with block ``8*address+lane`` on each enabled lane,
       and the commit comes exactly when the last block has been written.

The harness delivers beats as the framer does. A run starts with a
``cw_start`` beat whose ``count`` is from 1 to 256, carries 256 LLRs in every
beat inside the run, and holds whole superframes of ``8*nb*Z`` LLRs. It ends
with a ``cw_last`` beat whose ``count`` is the number of LLRs left in the
superframe, or, when a superframe ends at the end of a beat, with the next
run's ``cw_start`` beat. Codeword boundaries therefore fall anywhere in a beat.
The other constraints are:

* Reset is asserted in the first cycle and can come again at any time.
* A stalled beat is held unchanged until it is taken.
* The profile is valid (``Z`` from 16 to 64, ``mb`` from 4 to 16, ``nb`` from
  ``2*mb`` to 64, ``kb = nb - mb``) and changes only in a cycle in which
  ``dispatch_idle`` is high, no beat is offered and no superframe is open.
* ``ibuf_free`` of a core is low in the cycle after a commit to that core.
  Otherwise it is free, and so are ``beat_valid``, ``idle`` and
  ``decode_tag``.
* The LLR values are zero.

Core scoreboard
---------------

The harness models the datapath of each lane as the set of column words whose
read has been issued and whose pass-two write has not yet landed, each with
the shift of its read. Pass two may write the words of the set back in any
order, so the proof does not rely on the order of the datapath queues. A flush
empties the set, and a codeword start empties it and clears the written flags.

The harness also contains the real datapath (``czf_core_dp``), driven by the
issue, pop, write and flush outputs of the core control, to prove the
occupancy of the Q buffer. Only its stage valids and its Q buffer pointers and
counts remain in the proof. Its column words, shifts and sign changes are not
fed back, so the word that pass two writes back is still the one the harness
picks from the set. With the Q buffer the scoreboard job took 80 s in
``make formal`` and 172 s in a run beside other heavy jobs.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Reads
     - A lane issues a read of a column word only when no write to that word
       is in flight, or when its write lands in the same cycle (bypass).
   * - Bypass and rotation
     - ``issue_from_app`` is set exactly when the word has been written in
       this codeword or is written in this cycle, and ``issue_rotation`` is
       the read shift less the shift of the last write, modulo ``Z``, taken
       from the write of this cycle when there is one.
   * - Write-back
     - Pass two writes only while a read is in flight on that lane.
   * - Drain
     - A codeword starts and the unload reads only when no write is in flight.
   * - Q buffer occupancy
     - In every lane, the Q buffer entries plus the reads in stages A and B1
       equal the column words in the set. A lane therefore never holds more
       entries than its column words, which is the depth of its buffer. Pass
       two pops only a held entry, and the write pointer leads the read pointer
       by the count, modulo the depth.

The harness keeps the profile fixed after reset (``Z`` from 2 to 16, ``mb``
from 1 to 4, an iteration limit from 1 to 16), gives every layer a width equal
to its longest lane and at least one entry, and limits entry counts to the
four slots and shifts to below ``Z``. The dispatcher commits only into a free
input buffer. The schedule contents, the column-to-layer table, the early-stop
inputs and the unload handshake are free.

Codeword flow
-------------

The flow harness joins a commit source, two abstract cores and the real output
unit, and tracks one codeword chosen freely at reset (the token). The commit
source obeys what the dispatcher jobs prove: one commit at a time, only to a
core whose buffer is free, tags in order from zero, and the active profile in
the descriptor. Each abstract core holds one codeword from its commit to its
release and returns the result after any delay. The core that takes the token
marks its result, and the mark travels to the payload stream in the
``iterations`` field.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Counts
     - Releases never outnumber commits, and packets never outnumber releases.
   * - Token
     - The token is released exactly as release number ``token``, and every
       beat of packet number ``token`` carries the mark, while no beat of any
       other packet does.
   * - Latency
     - The packet of the token ends within 13 cycles of its commit.

The latency job narrows the flow to a fixed case. The profile is the smallest
valid one (``Z`` 16, ``mb`` 4, ``nb`` 8, so one read group per codeword),
``m_axis_pay_tready`` stays high, and every abstract core returns its result
within 8 cycles of the commit. Under these conditions 13 cycles is the exact
bound, since a run with 12 fails. The depth of 24 covers every token committed
in the first 9 cycles after reset. A real core decodes for far longer than 8
cycles and its time depends on the iteration count, so the job bounds the part
of the path that follows the decode, not the latency of the block. The
top-level testbench measures the latency of the real design.

The flow proof is bounded at 16 cycles from reset, which is enough for the
third codeword to reach the end of its packet (the cover job reaches it at
step 14). The unbounded part of the argument is carried by the unit proofs:
the dispatcher commits tag n as the n-th codeword, and the output unit
releases every tag once in order and puts each released codeword in the next
packet. Progress is proved on the output unit, where a checked result with the
next tag is released within 17 cycles and a released codeword's packet ends
within 7 cycles while ``m_axis_pay_tready`` stays high, and the release comes
within a bounded number of ready cycles under backpressure as well.

Flow from the dispatcher input
------------------------------

The chain harness (``czf_chain_formal.sv``) joins the real dispatcher, two
abstract cores and the real output unit at the layout configuration, with the
profile fixed to the smallest valid one (``Z`` 16, ``mb`` 4, ``nb`` 8, so a
codeword fills half a beat). The beats follow the framer rules of the
dispatcher jobs. The harness numbers the input codewords from reset, and it
gives every LLR of one codeword chosen freely at reset (the token) the value 1
and every other LLR the value 0. Each abstract core holds a decoding codeword
and one queued behind it. It frees its input buffer at any time after the
decoding codeword has been read and returns its result after any delay. A
core marks a codeword whose written LLRs carry the value 1, and the mark
travels to the payload stream as in the flow job. Reset is asserted in the
first cycle only.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - One codeword per commit
     - The LLRs written for a commit (the first ``Z`` of every enabled lane)
       are all 1 or all 0, and they are 1 exactly for commit number
       ``token``. Within the depth of the job, the n-th commit therefore
       carries the LLRs of the n-th input codeword and of no other.
   * - Counts
     - Releases never outnumber commits, and packets never outnumber releases.
   * - Token
     - The token is released as release number ``token``, and every beat of
       packet number ``token`` carries the mark, while no beat of any other
       packet does.

The mark does not show where an LLR lands inside its codeword. The dispatcher
jobs prove the block order and the lane offsets of every write.

You run this job with ``make formal-chain``. The order task
(``czf_chain.order``, abc bmc3) lets a run start only at the first LLR of a
beat (``RUN_STEP`` 256), so every codeword starts at LLR 0 or 128 of a beat,
and it is bounded at depth 18. The cover task lets runs start anywhere and
reaches the end of the third codeword's packet at step 23, so depth 18 does
not reach it. On the shared machine the order task passed in 643 s and the
cover task in 370 s (``make formal-chain``), and an earlier run of the order
task at depth 24 was stopped undecided at step 18 after 25 minutes. These
times are past the limit of a CI job, so the job is not part of
``make formal``. With runs that start at any LLR of a beat, neither smtbmc
with yices nor abc bmc3 decided step 11, the first step with a commit, within
five minutes.

Output unit
-----------

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - One release at a time
     - ``res_release`` has at most one bit set.
   * - Release order
     - A core is released only while its ``res_valid`` is high and its tag
       equals the number of releases since reset (modulo 32). Every codeword
       is therefore released exactly once, in tag order.
   * - Reads
     - ``obuf_rd`` of a core is nonzero only while that core holds the oldest
       unreleased result, or the next one in the cycle of a release.
   * - Packet count
     - A packet ends (a ``tlast`` transfer) only while more codewords have been
       released than packets have ended.
   * - Packet order
     - Every beat carries the ``cw_index`` of the oldest codeword whose packet
       has not ended. The harness ties ``cw_index`` to the low bits of the tag
       to make this visible.
   * - Stall cycles
     - In a cycle in which ``m_axis_pay_tready`` is low and no stage moves (no
       load, no read issue, no valid data, group or trimmed group and no
       waiting final beat), no register of the unit changes except those
       recomputed every cycle from the loaded result.
   * - Release progress
     - While ``m_axis_pay_tready`` stays high, a result with the next tag is
       released within 17 cycles of the first cycle in which it is both valid
       and checked.
   * - Read steps
     - Under any backpressure, while a result waits (valid, checked and with
       the next tag), at most 5 cycles that are not stall cycles, and at most
       2 cycles in which ``m_axis_pay_tready`` is high, pass from the start of
       the wait or a read issue to the next read issue or the release, not
       counting the issue cycles.
   * - Packet progress
     - While ``m_axis_pay_tready`` stays high and a released codeword's packet
       has not ended, a packet ends within 7 cycles.

A codeword is read in ``G`` groups, where ``G`` is ``kb`` divided by the
blocks that fit in 256 bits, rounded up (at most 15 in the layout
configuration). The read steps therefore bound the whole wait under
backpressure. A waiting result is released within ``3*G`` cycles in which
``m_axis_pay_tready`` is high, 45 at most, however long the stream is held in
between.

The harness constrains the inputs as follows:

* Reset is asserted in the first cycle and can come again at any time.
* A core holds ``res_valid`` and its result until the cycle of its release,
  and shows no result during reset.
* A result has a valid geometry: ``Z`` from 16 to 64, ``kb`` from 4 to 60, and
  ``align_len`` either 0 or from 32 to 128 and below ``kb*Z``.
* ``checked`` of a held result can rise at any time and never falls before
  the release.
* In the progress jobs, no two valid results carry the same tag. Otherwise a
  checked result could wait behind an unchecked one with the same tag, which
  the tag order of the dispatcher rules out while fewer than 32 codewords are
  in flight.
* The payload (``obuf_data``) and the other decoder status fields are zero.
  They take no part in the properties.

The cores' tags need not be distinct or in order per core. The proofs hold
without either.

Profile switch
--------------

The receive side counts as drained in a cycle in which ``rx_held`` and
``dispatch_idle`` are high and every core reports ``idle`` and ``ibuf_free``.
The transmit side counts as drained while ``tx_held`` is high.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Drained hold
     - A schedule broadcast, a change of the header and a change of the active
       profile happen on a side only while its hold is up and only after the
       side has been drained for two cycles in a row within that hold.
   * - Hold release
     - A hold falls only in the cycle that reports the switch done.
   * - Drained broadcast
     - With the contract that a drained side stays drained while its hold is
       up, the side is drained in every cycle of its broadcast.

The drain job leaves every input free apart from one rule of the register
block: a select never arrives for a side that already has a switch pending. The
contract job adds the rule of the framer, the dispatcher and the cores stated
above.

Invariants and progress
-----------------------

The k-induction proofs need invariants of the units' internal registers, which
the harnesses state and prove together with the properties. They cover the
pipeline valid and last flags, the reserved FIFO space, the tag counter and the
``cw_index`` in every stage of the output unit, the owner, claim and tag
registers, the beat window and the two step plans of the dispatcher (each plan
takes every block that fits from its position, and the next plan starts where
the current one ends except after a reload from a new run position), the
scoreboard, written flags, rotations, entry counts, layer tags and hold
distance of the core control, the Q buffer pointers of the datapath, and the
side and broadcast states of the switch.
These invariants name internal signals. A change to a unit's pipeline can make
a job fail on an invariant rather than on a property, and you then have to
restate the invariant for the new structure. The line of the failing assertion
in the job log shows which of the two failed.

The output progress jobs do not start from reset. They start from every state
that meets the invariants proved by ``czf_output.release`` and
``czf_output.packets``, with the waiting counters at zero, and check a bounded
number of cycles. A bound of ``b`` cycles needs a depth of ``b+3`` in this
harness, so the jobs run to 20 cycles for the bound of 17, 10 for 7 and 8 for
the 5 cycles of a read step. Every reachable state meets the invariants, and a
wait that broke a bound would break it within that many cycles of its first
cycle. For the read steps this holds because stall cycles, which the step
counts skip, change no register (the stall property of
``czf_output.release``). They can be taken out of any run without changing
what follows. The bounded checks therefore prove the bounds for all time.
These jobs assume the invariants without proving them, so they are only sound
while the two safety jobs pass.

Simulation
----------

The same rules are written as concurrent SVA in bind files, which check the
real units instead of the constraints above. The top-level builds of
``make test`` (``make test-top-layout`` and ``make test-top``) include all of
them, the core testbench (``make test-core``) includes the scoreboard and Q
buffer files and the output testbench (``make test-out``) includes the output
file.

.. list-table::
   :header-rows: 1

   * - File
     - Bound to
     - Checks
   * - ``czf_dispatch_props.sv``
     - ``czf_dispatch``
     - Ownership, free buffer, tags, descriptor, blocks
   * - ``czf_core_ctrl_props.sv``
     - ``czf_core_ctrl``
     - Reads, bypass and rotation, drain, and that every pass-two write goes
       to a word that was read, with the shift of its read
   * - ``czf_core_dp_props.sv``
     - ``czf_core_dp``
     - Q buffer occupancy as in the proof, and at most one entry per column
       word in every lane
   * - ``czf_output_props.sv``
     - ``czf_output``
     - Release order, reads, packet count and order, release and packet
       bounds, read steps and the whole wait under backpressure
   * - ``czf_switch_props.sv``
     - ``czf_switch``
     - Drained hold, hold release, drained broadcast
   * - ``czf_flow_props.sv``
     - ``czf_top``
     - A commit never precedes the last LLR of its codeword, the dispatcher
       never holds more than five whole codewords, releases never outnumber
       commits, packets never outnumber releases, and a run ends at a codeword
       boundary

The output file also compares every packet's ``cw_index`` and ``iterations``
with the result that was released for it, since the real ``cw_index`` is not
tied to the tag. The ``uncorrectable`` flag is decided by the final check
after the release, so the properties only require it to be zero before the
``tlast`` beat, and the testbench compares it with the model. At the layout
configuration the output file uses the proved bounds: 17 and 7 ready cycles,
2 ready cycles per read step and 45 ready cycles for a whole wait under
backpressure. The release bound grows with the number of read groups per
codeword (``G`` plus 2, with ``G`` as above), so at other configurations the
file uses that formula and adds 8 cycles to the release, packet and step
bounds as a margin, and the whole wait is ``G`` times the step bound plus one.
Those bounds are not proved.

What is not proved
------------------

* The full-size configuration (six cores, ``Z_MAX`` 256), and the core control
  at the layout or full-size configuration. The Q buffer bound is proved with
  four column words per lane, where it is four entries. The depth of eight at
  ``NB_MAX`` 64 rests on the same argument, one entry per column word with a
  write in flight, which the simulation file checks at those sizes.
* That the LLRs written for the n-th commit are those of the n-th codeword on
  the input, in ``make formal``. The dispatcher jobs show that every commit
  covers its blocks once and in order and that commits carry consecutive
  tags, and the flow jobs start at the commit. The chain job above checks the
  LLRs themselves, outside CI and only for runs that start at a beat
  boundary.
* The payload. Packet contents, beat count, ``last_bits`` and the statistics
  fields are cut or zero in the proofs, and the unit and top-level testbenches
  check them against the reference model.
* The decoder datapath and the framer. The constraints above stand in for
  them, and the flow harness replaces the cores by abstract ones.
* A bound on the time from a codeword's last LLR to the end of its packet
  for the real cores or at any profile but the smallest. The latency job
  covers only the case above. Runs at every valid profile, with bounds of 44
  and 52 cycles at depths of 60 and 66, were stopped undecided after about
  ten minutes, at steps 49 and 57.
* A bound on the time from a codeword's release to its packet end under
  backpressure, counted in ready cycles. A run of the drain job with such a
  count was stopped undecided at step 13 of 20 after about ten minutes.
