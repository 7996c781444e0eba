Formal verification
===================

The rules that keep codewords in order and intact between the framer and the
payload stream are proved with SymbiYosys on four units and on the path that
joins them. The units are the dispatcher (``czf_dispatch``), the core control
with its scoreboard (``czf_core_ctrl``), the output unit (``czf_output``) and
the profile switch (``czf_switch``). The path is a flow of abstract cores in
front of the output unit. The dispatcher, output, switch and flow proofs use
the layout configuration (``CZF_LAYOUT``: two cores, ``Z_MAX`` 64, 64 column
blocks). The core control proof uses a smaller configuration of its own (two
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
``FORMAL_TIMEOUT`` sets the limit of one job in seconds (600 by default).
With two jobs at a time the whole target took 301 s on a shared 8-core machine
(``make formal``), most of it in ``czf_dispatch.blocks``.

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
     - Reads against writes in flight, bypass, drain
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
   * - ``czf_flow.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 16
   * - ``czf_output.release``
     - Release order, reads
     - smtbmc, boolector
     - k-induction at depth 3, unbounded
   * - ``czf_output.packets``
     - Packet count and order
     - smtbmc, boolector
     - k-induction at depth 3, unbounded
   * - ``czf_output.progress``
     - Release within 17 cycles
     - abc bmc3
     - Depth 19 from every invariant state, unbounded with the invariants
   * - ``czf_output.drain``
     - Packet end within 7 cycles
     - abc bmc3
     - Depth 9 from every invariant state, unbounded with the invariants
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
(dispatcher), a full decode of two layers and two iterations and the start of
the next codeword (core control), the end of the packet of the third codeword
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

The flow proof is bounded at 16 cycles from reset, which is enough for the
third codeword to reach the end of its packet (the cover job reaches it at
step 14). The unbounded part of the argument is carried by the unit proofs:
the dispatcher commits tag n as the n-th codeword, and the output unit
releases every tag once in order and puts each released codeword in the next
packet. Progress is proved on the output unit, where a checked result with the
next tag is released within 17 cycles and a released codeword's packet ends
within 7 cycles while ``m_axis_pay_tready`` stays high.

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
   * - Release progress
     - While ``m_axis_pay_tready`` stays high, a result with the next tag is
       released within 17 cycles of the first cycle in which it is both valid
       and checked.
   * - Packet progress
     - While ``m_axis_pay_tready`` stays high and a released codeword's packet
       has not ended, a packet ends within 7 cycles.

The harness constrains the inputs as follows:

* Reset is asserted in the first cycle and can come again at any time.
* A core holds ``res_valid`` and its result until the cycle of its release,
  and shows no result during reset.
* A result has a valid geometry: ``Z`` from 16 to 64, ``kb`` from 4 to 60, and
  ``align_len`` either 0 or from 32 to 128 and below ``kb*Z``.
* ``checked`` of a held result can rise at any time and never falls before
  the release.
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
distance of the core control, and the side and broadcast states of the switch.
These invariants name internal signals. A change to a unit's pipeline can make
a job fail on an invariant rather than on a property, and you then have to
restate the invariant for the new structure. The line of the failing assertion
in the job log shows which of the two failed.

The output progress jobs do not start from reset. They start from every state
that meets the invariants proved by ``czf_output.release`` and
``czf_output.packets``, with the waiting counter at zero, and check a bounded
number of cycles (19 for a bound of 17, 9 for a bound of 7). Every reachable
state meets the invariants, and a wait that broke the bound would break it
within that many cycles of its first cycle. The bounded check therefore proves
the bound for all time. These jobs assume the invariants without proving them,
so they are only sound while the two safety jobs pass.

Simulation
----------

The same rules are written as concurrent SVA in bind files, which check the
real units instead of the constraints above. The top-level builds of
``make test`` (``make test-top-layout`` and ``make test-top``) include all of
them, and the core testbench (``make test-core``) includes the scoreboard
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
   * - ``czf_output_props.sv``
     - ``czf_output``
     - Release order, reads, packet count and order, release and packet bounds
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
configuration the output file uses the proved bounds, 17 and 7 cycles. The
release bound grows with the number of read groups per codeword (``kb``
divided by the blocks that fit in 256 bits, rounded up, plus 2), so at other
configurations the file uses that formula and adds 8 cycles to both bounds as a
margin. Those bounds are not proved.

What is not proved
------------------

* The full-size configuration (six cores, ``Z_MAX`` 256), and the core control
  at the layout or full-size configuration.
* That the LLRs written for the n-th commit are those of the n-th codeword on
  the input. The dispatcher proofs show that every commit covers its blocks
  once and in order and that commits carry consecutive tags, and the flow
  proof starts at the commit. A bounded check of the whole chain with the
  real dispatcher did not finish within the time of a CI job.
* The payload. Packet contents, beat count, ``last_bits`` and the statistics
  fields are cut or zero in the proofs, and the unit and top-level testbenches
  check them against the reference model.
* The decoder datapath and the framer. The constraints above stand in for
  them, and the flow harness replaces the cores by abstract ones.
* A bound on the time from a codeword's last LLR to the end of its packet.
  The flow job is too shallow to reach any useful bound, and the decode time
  of a real core depends on the iteration count.
