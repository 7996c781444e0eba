Default code
============

The default code is the quasi-cyclic LDPC code that the loader writes into
profile 0 after reset. It has Z = 256, a base matrix of 8 rows by 40 column
blocks (32 systematic, 8 parity) and 160 circulants, so ``n`` = 10240,
``k`` = 8192 and the rate is 0.8. The iteration limit is 8 and the min-sum
offset is 1.

The parity part has the dual-diagonal form of the interface specification,
section Code profiles, with ``x`` = 3 and ``a`` = 61. Every systematic column
block has weight 4 or 5 (15 of weight 5, 17 of weight 4). Four base rows (0, 1,
3 and 4) hold 24 circulants, three per lane, and the other four hold 16, two
per lane.

The code and its schedule are written by ``util/czf_peg.py`` into two tables:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``rtl/czf_default_code_pkg.sv``
     - Package ``czf_default_code_pkg``, read by the profile loader
   * - ``dv/model/czf_default_code.h``
     - The same values in namespace ``czf::default_code``, read by the
       reference model and the testbenches

Both tables list the entries grouped by base row, and each row's entries in the
order the core issues them. ``DEFAULT_ORDER`` maps a processing position to a
base row. ``DEFAULT_CYCLES_PER_ITER`` (``CYCLES_PER_ITER`` in C++) is the
iteration length that the generator's model of the core schedule gives for the
code.

Rows and schedule
-----------------

The core walks the layers in the processing order below. Issue cycles count
from the first issue of a layer to the first issue of the next. A stalled cycle
is one beyond the least the layer could take, which is its own lane depth or
the lane depth of the layer before, whichever is larger. Shared blocks are
counted over all eight lanes.

.. list-table::
   :header-rows: 1

   * - Position
     - Base row
     - Weight
     - Lane depth
     - Blocks shared with the layer before
     - Blocks shared with the layer two before
     - Issue cycles
     - Stalled cycles
   * - 0
     - 0
     - 24
     - 3
     - 8
     - 12
     - 4
     - 1
   * - 1
     - 1
     - 24
     - 3
     - 14
     - 6
     - 5
     - 2
   * - 2
     - 2
     - 16
     - 2
     - 8
     - 6
     - 4
     - 1
   * - 3
     - 6
     - 16
     - 2
     - 0
     - 12
     - 2
     - 0
   * - 4
     - 3
     - 24
     - 3
     - 7
     - 14
     - 4
     - 1
   * - 5
     - 4
     - 24
     - 3
     - 13
     - 6
     - 5
     - 2
   * - 6
     - 5
     - 16
     - 2
     - 8
     - 6
     - 4
     - 1
   * - 7
     - 7
     - 16
     - 2
     - 0
     - 13
     - 2
     - 0

An iteration takes 30 cycles in steady state, which is exactly the required
maximum. The first iteration of a codeword takes 29, because no earlier write
is pending when it starts. Both figures come from the generator's cycle model
and are printed by ``make code``. ``make test-core`` measures the iteration
gaps on the RTL from the ``iteration_start`` pulses and fails unless they match
the schedule rules and ``CYCLES_PER_ITER``. On these tables it measures 29 for
the first iteration and 30 for every later one.

Pass two of a layer starts 4 cycles after its final issue, because the last
group still has to pass stages A, B1 and B2. A block that the next layer reads
is therefore free no earlier than the fourth cycle of that layer, and every
transition that shares a block costs at least 4 issue cycles. Two layers of
depth 3 always share a block in each lane, because a lane holds only five
blocks. The two transitions that share nothing (into positions 3 and 7) take 2
cycles each. Note that the order within each layer matters as much as the
order of the layers. In each lane the blocks that the next layer reads are
issued early, so that they are written early in pass two, and the blocks that
the layer before writes late are issued last.

The aim of 28 cycles is not met. The search below finds no frame shorter than
30 cycles for which every lane has a schedule and a processing order exists,
with systematic column weights of 4 and 5.

Girth
-----

The generator proves that the lifted graph (2048 checks by 10240 variables) has
no 4-cycle, by checking that no two checks share two variables, and it checks
the base-matrix shift condition for every pair of rows. It also counts the
6-cycles of the lifted graph as triangles of checks joined through three
different variables, and compares that count with Z times the number of base
6-cycles whose shifts cancel. Both counts are zero, so the girth is at least 8.
The generator stops with an error if any of these checks fails.

How the code is built
---------------------

The generator searches the row-weight profile, the layer lengths and the
processing order first, and places the shifts last.

1. It lists every cyclic pattern of lane depths (two or three column blocks per
   lane in each layer) that holds exactly 160 circulants, which takes four
   layers of each depth. For each pattern it lists every frame, that is a
   number of issue cycles for each position, from the least the position can
   take up to 1 cycle more, and keeps the frames of at most 30 cycles. The least
   is the larger depth of the layer and the one before, and 4 where both depths
   are 3.
2. A lane holds five column blocks (its four systematic blocks and one parity
   block), so the frame fixes its timeline and each lane can be searched on its
   own. A depth-first search places the lane's blocks in the layers and orders
   them so that, under the greedy issue of the core, no layer needs more cycles
   than the frame gives it, including the wrap into the next iteration. The
   systematic blocks take weights 4 and 5, and the parity block weight 3 in lane
   0 and 2 in the other lanes. Frames are first tested from the longest down
   with the parity block free to take any positions, and a frame that no lane
   fits rules out every frame that is no longer at any position, because shorter
   layers only leave less time for the writes.
3. From the shortest remaining frame up, it searches processing orders (never
   base-row order) in which every lane's parity block lands on positions that
   the lane search can serve, and tries the first twelve combinations of order
   and ``x``. For each, it draws several lane solutions and keeps the
   combination whose base matrix has the fewest 4-cycles. The first frame that
   gives a code is used, and within it the code with the fewest cycles and then
   the fewest base 4-cycles.
4. It grows the shifts by progressive edge growth. The parity shifts are fixed
   (``a`` is drawn), and then the systematic column blocks are taken in order of
   weight. Each circulant takes the shift that closes no 4-cycle and the fewest
   6-cycles with the circulants already placed. Shifts on any 6-cycle that
   still closes are then picked again until none is left.
5. It runs the full cycle model over 16 iterations on the finished tables, runs
   the girth checks, checks the profile rules (row weights, at most three
   blocks per lane, column weights, parity form) and writes the tables.

Note that the ruling-out in step 2 is a shortcut, not a proof. A longer layer
can make the greedy issue take two blocks in the other order, so a frame ruled
out this way could in rare cases still fit.

All random choices come from the named seed ``SEED_DEFAULT_CODE``, and nothing
depends on hash order, so the output is the same on every run. A run takes
about 20 seconds.

The cycle model is the issue rule set of the Chuzhou-FEC design, section
Decoder core schedule, with pass two starting ``PASS_TWO_DELAY`` = 4 cycles
after a layer's final issue. If the core pipeline changes that delay, you must
change the constant and regenerate.

Regenerating
------------

You regenerate both tables from the repository root with ``make code``, which
runs:

.. code-block:: text

   python3 util/czf_peg.py --out-rtl rtl/czf_default_code_pkg.sv \
     --out-model dv/model/czf_default_code.h

``--offset N`` sets the min-sum offset written to ``DEFAULT_OFFSET`` (default
1). It does not change the code. ``make code-check`` runs the generator with
``--check``, which regenerates into a temporary folder and fails if either
committed table differs. Without ``--offset`` the check takes the offset
recorded in the committed package. The program needs Python 3.11 and numpy.
