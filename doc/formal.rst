Formal verification
===================

Two units carry the ordering and ownership rules of the receive side, and both
are proved with SymbiYosys at the layout configuration (``CZF_LAYOUT``: two
cores, ``Z_MAX`` 64, 64 column blocks). ``czf_dispatch`` gives each codeword a
tag and one core, and ``czf_output`` releases the decoded codewords in tag
order and packs them into packets. The rules come from the sections "Codeword
dispatch and output order" of the interface specification and "Dispatcher to
cores" and "Cores to output" of the design description.

Each job wraps the unit in a small harness (``dv/formal/czf_output_formal.sv``
and ``dv/formal/czf_dispatch_formal.sv``). The harness drives the unit's inputs
as the protocol allows, keeps a few counters of its own (the next tag expected
at a release, the packets finished, the blocks written so far) and states every
property as a plain expression over these counters and the unit's ports.

Running the proofs
------------------

Run the proofs from the repository root:

.. code-block:: sh

   make formal

Every job prints one line with its name, result, engine, kind of proof and
run time, and the target fails unless every job passes. A failed, undecided or
timed-out proof counts as a failure. The job folders and logs are placed in
``build/formal/``, one per job, and a failing job leaves its counterexample
trace (``engine_0/trace*.vcd``) there. ``FORMAL_TIMEOUT`` sets the time limit
of one job in seconds (600 by default).

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
     - Engine
     - Proof
   * - ``czf_output.release``
     - Release order, reads
     - smtbmc, yices
     - Unbounded, k-induction at depth 3
   * - ``czf_output.packets``
     - Packet count and order
     - smtbmc, yices
     - Unbounded, k-induction at depth 3
   * - ``czf_output.progress``
     - Release and packet progress
     - abc bmc3
     - Bounded, depth 44
   * - ``czf_output.cover``
     - Reachability of the harness
     - smtbmc, yices
     - Cover, depth 20
   * - ``czf_dispatch.owner``
     - Ownership, tags, descriptor
     - smtbmc, yices
     - Unbounded, k-induction at depth 3
   * - ``czf_dispatch.blocks``
     - Block writes and commit
     - smtbmc, yices
     - Unbounded, k-induction at depth 3
   * - ``czf_dispatch.cover``
     - Reachability of the harness
     - smtbmc, yices
     - Cover, depth 24

The cover jobs show that the constrained inputs still let the unit do its work
(three packets out, a release from the second core while the first one waits,
a codeword committed to the second core, three codewords committed), so the
proofs are not vacuous.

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
       equals the harness count of releases since reset (modulo 32), so every
       codeword is released exactly once and in tag order.
   * - Reads
     - ``obuf_rd`` of a core is nonzero only while that core holds the oldest
       unreleased result (the next one, in the cycle of a release).
   * - Packet count
     - A packet ends (``tlast`` transfer) only while more codewords have been
       released than packets ended, and at most nine are pending.
   * - Packet order
     - Every beat carries the ``cw_index`` of the oldest packet not yet ended.
       The harness ties ``cw_index`` to the low bits of the tag for this.
   * - Release progress
     - While ``m_axis_pay_tready`` stays high, a waiting result with the next
       tag is released within 19 cycles.
   * - Packet progress
     - While ``m_axis_pay_tready`` stays high and a released codeword has no
       packet end yet, a packet ends within 12 cycles.

The harness constrains the inputs as follows:

* Reset is asserted in the first cycle and can come again at any time.
* A core holds ``res_valid`` and its result until the cycle of its release,
  and shows no result during reset.
* Two cores never show the same tag at once.
* A result has a valid geometry: ``Z`` from 16 to 64, ``kb`` from 4 to 60 and
  ``align_len`` either 0 or from 32 to 128 and below ``kb*Z``.
* The payload data (``obuf_data``) is zero and the decoder status fields are
  zero. Both are data and play no part in the properties.

Per-core tag order is not assumed. The release proof holds without it.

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
       write, and the commit goes to that core too.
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
* ``ibuf_free`` of a core is low in the cycle after a commit to that core and
  falls at no other time. It may rise again at any time after that.
* ``beat_valid``, ``idle`` and ``decode_tag`` are free, and the beat contents
  are zero.

Invariants
----------

The k-induction proofs need the harness to state invariants of the unit's
internal registers, which are proved together with the properties: the
pipeline valid and last flags, the reserved FIFO space, the tag counters
against the harness counters, the ``cw_index`` carried by each stage and FIFO
entry, and for the dispatcher the owner, claim and tag registers and the two
block plans. These invariants name internal signals of ``czf_output`` and
``czf_dispatch``. A change to either unit's pipeline can therefore make a job
fail on an invariant rather than on a property, and the harness then needs the
invariant restated for the new structure. The failing assertion's line in the
log shows which of the two it is.

Simulation
----------

The same properties are written as concurrent SVA in two bind files,
``dv/formal/czf_output_props.sv`` and ``dv/formal/czf_dispatch_props.sv``. They
are bound to every instance of the unit and check the real cores and framer
instead of the constraints above. To run them, add both files after
``rtl/czf.f`` to a Verilator build with ``--assert``. Assertions that
``czf_dispatch`` already holds itself (one write and one commit at a time, a
start only on a free buffer) are not repeated there.

What is not proved
------------------

* The full-size configuration (six cores, ``Z_MAX`` 256). The proofs run at
  the layout configuration only.
* The payload: packet contents, beat count, ``last_bits`` and the statistics
  fields are cut or constrained to zero. The unit and top-level testbenches
  check them against the reference model.
* The progress bounds are proved only up to 44 cycles after reset
  (``czf_output.progress`` is a bounded proof). Longer runs are covered by
  the SVA in simulation only.
* That tags follow the order of the beats delivered by the framer. The proof
  shows that commits carry consecutive tags and cover every block in order,
  but it does not count the beats behind each codeword.
* The decoder cores and the framer. They are replaced by the constraints
  listed above.
