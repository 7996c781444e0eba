Formal verification
===================

Two units carry the ordering and ownership rules of the receive side, and both
are proved with SymbiYosys at the layout configuration (``CZF_LAYOUT``: two
cores, ``Z_MAX`` 64, 64 column blocks). ``czf_dispatch`` gives each codeword a
tag and one core, and ``czf_output`` releases the decoded codewords in tag
order and packs them into packets. The rules come from the section "Codeword
dispatch and output order" of the Chuzhou-FEC interface specification and the
sections "Dispatcher to cores" and "Cores to output" of the Chuzhou-FEC design.

Each job wraps the unit in a small harness (``dv/formal/czf_output_formal.sv``
or ``dv/formal/czf_dispatch_formal.sv``). The harness drives the unit's inputs
as the protocol allows, keeps a few counters of its own (the tag expected at
the next release, the packets ended, the blocks written so far) and states every
property as a plain expression over these counters and the unit's ports.

Running the proofs
------------------

You run the proofs from the repository root:

.. code-block:: sh

   make formal

Every job prints one line with its name, result, engine, kind of proof and run
time, and the target fails unless every job passes. A failed, undecided or
timed-out proof and a tool error all count as failures. The job folders and
logs are placed in ``build/formal/``, and a failing job leaves its trace
(``engine_0/trace*.vcd``) in its folder. A k-induction job whose induction step
fails reports ``UNKNOWN``, and its trace (``trace_induct.vcd``) can start from
a state that is not reachable. To get a trace from reset, you run the same task
in ``mode bmc`` with a larger depth. ``FORMAL_TIMEOUT`` sets the limit of one
job in seconds (600 by default).

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Engine
     - Proof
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
   * - ``czf_dispatch.owner``
     - Ownership, tags, descriptor
     - smtbmc, yices
     - k-induction at depth 3, unbounded
   * - ``czf_dispatch.blocks``
     - Block writes and commit
     - smtbmc, yices
     - k-induction at depth 3, unbounded
   * - ``czf_dispatch.cover``
     - Reachability
     - smtbmc, yices
     - Cover, depth 24

The cover jobs show that the constrained inputs still let the unit do its work
(three packets ended, a release from the second core while the first one
waits, a codeword committed to the second core, three codewords committed), so
the proofs are not vacuous.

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
     - While ``m_axis_pay_tready`` stays high, a waiting result with the next
       tag is released within 17 cycles.
   * - Packet progress
     - While ``m_axis_pay_tready`` stays high and a released codeword's packet
       has not ended, a packet ends within 7 cycles.

The harness constrains the inputs as follows:

* Reset is asserted in the first cycle and can come again at any time.
* A core holds ``res_valid`` and its result until the cycle of its release,
  and shows no result during reset.
* A result has a valid geometry: ``Z`` from 16 to 64, ``kb`` from 4 to 60, and
  ``align_len`` either 0 or from 32 to 128 and below ``kb*Z``.
* The payload (``obuf_data``) and the decoder status fields are zero. They
  take no part in the properties.

The cores' tags need not be distinct or in order per core. The proofs hold
without either.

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
       the cycle before (the start cycle), and no core is written between a
       commit to it and the next time it reports ``ibuf_free``.
   * - Tags
     - The n-th commit after reset carries tag n (modulo 32), and its
       descriptor carries the ``z``, ``nb`` and ``kb`` of the active profile.
   * - Blocks
     - The writes of a codeword cover column blocks 0 to ``nb-1`` in order,
       each exactly once, with block ``8*address+lane`` on each enabled lane,
       and the commit comes exactly when the last block has been written.

The harness constrains the inputs as follows:

* Reset is asserted in the first cycle and can come again at any time.
* The profile is valid (``Z`` from 16 to 64, ``mb`` from 4 to 16, ``nb`` from
  ``2*mb`` to 64, ``kb = nb - mb``) and changes only in a cycle in which
  ``dispatch_idle`` is high and no beat is offered.
* ``ibuf_free`` of a core is low in the cycle after a commit to that core.
  Otherwise it is free, and so are ``beat_valid``, ``idle`` and
  ``decode_tag``.
* The beat contents are zero.

Invariants and progress
-----------------------

The k-induction proofs need invariants of the units' internal registers, which
the harness states and proves together with the properties. They cover the
pipeline valid and last flags, the reserved FIFO space, the tag counter
against the harness counters and the ``cw_index`` carried by every stage and
FIFO entry of the output unit, and the owner, claim and tag registers and the
two step plans of the dispatcher. These invariants name internal signals of
``czf_output`` and ``czf_dispatch``. A change to either unit's pipeline can
make a job fail on an invariant rather than on a property, and you then have
to restate the invariant for the new structure. The line of the failing
assertion in the job log shows which of the two failed.

The progress jobs do not start from reset. They start from every state that
meets the invariants proved by ``czf_output.release`` and
``czf_output.packets``, with the waiting counter at zero, and check a bounded
number of cycles (19 for a bound of 17, 9 for a bound of 7). Every reachable
state meets the invariants, and a wait that broke the bound would break it
within that many cycles of its first cycle. The bounded check therefore proves
the bound for all time. The progress jobs assume the invariants without
proving them, so they are only sound while the two safety jobs pass.

Simulation
----------

The same properties are written as concurrent SVA in two bind files,
``dv/formal/czf_output_props.sv`` and ``dv/formal/czf_dispatch_props.sv``. They
bind to every instance of the unit and check the real cores and framer instead
of the constraints above. Both top-level builds of ``make test`` include them,
so every top-level case runs them. The output properties also compare every
packet's ``cw_index`` and ``iterations`` with the result that was released for
it, since the real ``cw_index`` is not tied to the tag. The ``uncorrectable``
flag is decided by the final check after the release, so the properties only
require it to be zero before the ``tlast`` beat, and the testbench compares it
with the model.

The output harness gives every result with ``checked`` already set, so the
proofs do not cover the wait of the last read group for ``checked``. The
harness of ``czf_dispatch.blocks`` still assumes that every codeword starts at
the first LLR of a beat, which the dispatcher no longer requires, and it does
not elaborate against the current dispatcher. That job fails until the harness
is rewritten.

At the layout configuration the bind file uses the proved bounds, 17 and 7
cycles. The release bound grows with the number of read groups per codeword
(``kb`` divided by the blocks that fit in 256 bits, rounded up, plus 2), so at
other configurations the bind file uses that formula and adds 8 cycles to both
bounds as a margin. Those bounds are not proved. The dispatcher's own assertions
already check one write and one commit at a time, so its bind file does not
repeat them.

What is not proved
------------------

* The full-size configuration (six cores, ``Z_MAX`` 256).
* The payload. Packet contents, beat count, ``last_bits`` and the statistics
  fields are cut or zero in the proofs, and the unit and top-level testbenches
  check them against the reference model.
* That tags follow the order in which the framer delivers the codewords. The
  proof shows that commits carry consecutive tags and cover every block in
  order, but it does not count the beats behind each codeword.
* The decoder cores and the framer. The constraints above stand in for them.
