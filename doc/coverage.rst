Coverage
========

Coverage is measured on the same testbenches and cases as ``make test``. Each
testbench is built once more with Verilator's line and user coverage and with
the cover point modules of ``dv/cover/`` bound into the RTL, and the counts of
every suite are merged and checked against the targets below. The RTL itself
carries no coverage code.

Running it
----------

You run the whole measurement from the repository root:

.. code-block:: sh

   make coverage

This runs the default code check and the model self-checks, then every suite
of ``make test`` with ``COVERAGE=1`` in its own build folder
(``build/cover``), then the report. ``make ci`` runs ``make coverage`` in
place of ``make test``, so no testbench is built twice. The report fails on a
figure below the minimum, a named cover point with a count of zero or missing
from the builds, a missing data file, a line of the data that it cannot parse
and an exclusion that no longer matches its source line. A point that cannot be
hit is not dropped. It is marked in ``dv/cover/points.tsv`` with its reason,
and the report then lists it as not hit and says that the cover point target
is not met, without failing the run.

.. list-table::
   :header-rows: 1

   * - Target or variable
     - Use
   * - ``make coverage``
     - Every suite on the coverage builds, then the report
   * - ``make coverage-core`` (also ``-core-reduced``, ``-tx``, ``-framer``, ``-framer-layout``, ``-out``, ``-stats``, ``-top-layout``, ``-top``)
     - One suite on its coverage build, counts in ``build/cover/data/<suite>/``
   * - ``make coverage-report``
     - Merge, annotate and check the counts already collected
   * - ``COVERAGE=1``
     - Adds ``--coverage-line --coverage-user`` and the cover point modules to
       any testbench build (for example
       ``make test-core COVERAGE=1 BUILD=build/cover``). Use a build folder of
       its own, because a binary built without the flags is not rebuilt when
       only the flags change.
   * - ``COVER_MIN``
     - Minimum line and branch figure in percent (90)
   * - ``COVER_SUITES``
     - Suites that ``make coverage-report`` requires and merges (all nine)
   * - ``COVER_TOP_LOCK``
     - Command placed in front of the full-size top-level run, for example
       ``flock`` on a lock file of a shared machine

Every testbench writes its counts when its model is deleted, to the folder in
``CZF_COVER_DIR``. The report merges them with ``verilator_coverage`` into
``build/cover/merged.dat``, writes annotated sources to
``build/cover/annotated/`` and lists every unreached line and branch in
``build/cover/uncovered.txt``.

What the figures mean
---------------------

The figures are Verilator's (version 5), taken over the files under ``rtl/``
only.

A line point is a block of procedural code that runs as a unit: the body of an
``always`` block up to its first branch, each ``case`` item, and the statements
of an ``if``, ``else if`` or ``else`` arm where Verilator gives the arm a block
of its own. A continuous assignment has no line point, so the line figure does
not say that every ``assign`` was exercised.

A branch point is one arm of an ``if`` or of a conditional operator (``?:``).
Conditional operators count in continuous assignments as well as in
procedural code. Both arms count, so an ``if`` without an ``else`` has two
points, one of which is reached only when the condition is false. An
``assign`` without a conditional operator has no point of either kind.

A point is reached if any instance of its module reached it in any suite, so
the figures are per source position, not per instance. The full-size and the
layout configuration are merged in the same way. Toggle coverage is not
collected.

Exclusions
----------

Exclusions are listed in ``dv/cover/exclusions.tsv``, one per line, with the
file, the line number, the kind of point (``line``, ``branch`` or ``both``,
optionally followed by one arm such as ``branch/else``), text that must appear
on that line and the reason. The report fails if the text is no longer on the
line or if an exclusion matches no point, so an edit of the RTL cannot move an
exclusion onto other code. Three kinds of point are
excluded:

* default arms of state machines whose every encoding in use has an arm of its
  own,
* arms that only a profile refused by validation could take (the one-layer arm
  of the core control and the arm for a ninth entry in one column block of the
  encoder),
* constant functions that only compute a ``localparam``, because Verilator
  evaluates them while it elaborates the design and they never run.

Assertions need no exclusion, because Verilator gives the concurrent
assertions of the RTL and their ``else $error`` actions no line or branch
points.

Cover points
------------

The named points are ``cover property`` statements in bind modules under
``dv/cover/``, one file per RTL module, and their list with a description is
``dv/cover/points.tsv``. A point with an index is a separate point for every
value in its range. Each point must be hit at least once.

.. list-table::
   :header-rows: 1

   * - Points
     - Module
     - Hit when
   * - ``z17_shift16``
     - ``czf_core_ctrl``
     - A circulant of shift 16 issues at Z = 17
   * - ``shared_columns_next_layer``
     - ``czf_core_ctrl``
     - A layer is loaded that holds every column block of the layer before
       it, so each of its reads can wait on a write of that layer. Two layers
       with the same set of column blocks cannot pass validation, because the
       dual-diagonal parity gives each base row a parity block of its own.
   * - ``all_zero_llr``
     - ``czf_core``
     - A codeword is committed whose written LLRs are all zero
   * - ``row_weight_32``
     - ``czf_core_ctrl``
     - A layer of 32 circulants starts to issue
   * - ``aw_straddle[129]`` to ``aw_straddle[255]``
     - ``czf_rx_framer``
     - The alignment word is found in hunt or confirmed by a check at that
       offset of the beat and runs into the next beat. These are all offsets
       at which a word of up to 128 bits can cross the boundary.
   * - ``six_cores_done_output_stalled``
     - ``czf_output``
     - All six cores hold a result while ``m_axis_pay`` is valid and not ready
   * - ``early_stop_position[0]`` to ``early_stop_position[15]``
     - ``czf_core_ctrl``
     - A stop is decided on the layer at that processing position
   * - ``status_valid`` to ``status_bad_parity``
     - ``czf_profile``
     - A profile status is written with that code, one point per code
   * - ``irq_lock_gained`` to ``irq_tx_switch_done``
     - ``czf_regs``
     - The interrupt cause is set, one point per cause
   * - ``off_to_hunt`` to ``lock_to_hunt``
     - ``czf_rx_framer``
     - The receive framer takes that state transition. The move from presync
       to hunt has one point for a hold and one for a missed word.
   * - ``qbuf_full``, ``qbuf_bypass``
     - ``czf_core_dp``
     - A lane of the Q buffer holds all eight entries (one for each of its
       column blocks), or reads the entry pushed in the same cycle
   * - ``scoreboard_full``, ``scoreboard_bypass``
     - ``czf_core_ctrl``
     - Every remaining entry of a lane waits on a claimed column block, or a
       claimed block issues in the cycle in which stage C clears it
   * - ``tx_profile_switch``, ``rx_profile_switch``
     - ``czf_switch``
     - A selected profile finishes loading on that side

The point with six cores is taken from the output unit testbench
(``make test-out``), which runs the full-size output unit with six result
ports, and from the full-size top level. The layout build has two cores and
does not build that point.

Results
-------

The figures below come from ``make coverage``, which runs every suite of
``make test``, the full-size top level and ``make test-framer-layout``
included, on the coverage builds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
   * - Line coverage of ``rtl/``
     - at least 90%
     - 100.00% (626 of 626, 12 excluded)
   * - Branch coverage of ``rtl/``
     - at least 90%
     - 99.70% (1,005 of 1,008, 4 excluded)
   * - Named cover points hit
     - all 183
     - 183

``qbuf_full`` is the fullest case of the Q buffer that the scoreboard allows,
one entry for each column block of a lane. That this is the most a lane can
hold is proved by the formal job ``czf_core_ctrl.scoreboard`` (see the Decoder
core document, section Stores).
