# Chuzhou-FEC

Chuzhou-FEC is a 100 Gb/s soft-decision QC-LDPC FEC and superframe framer for a
coherent optical DSP, written in SystemVerilog for one 533 MHz clock on ASAP7.
The transmit side encodes a payload stream with a run-time programmable
quasi-cyclic LDPC profile and frames it into superframes of eight codewords.
The receive side finds the superframe alignment in a stream of 256 five-bit
LLRs per cycle, decodes each codeword on one of six layered offset min-sum
cores and releases the payload in input order.

```
 s_axis_txp --> czf_tx_framer --> czf_encoder --> czf_tx_gearbox --> m_axis_txc

 s_axis_llr --> czf_rx_framer --> czf_dispatch --+--> czf_core 0 --+--> czf_output --> m_axis_pay
                                                 +--> ...        --+
                                                 +--> czf_core 5 --+

 APB <--> czf_regs <--> czf_profile (four profiles, validator, schedule broadcast)   --> irq
```

The block has every feature below and no known data corruption or hang. It is
not yet a release, because the layout of every unit (`make pnr`) and the
gate-level test of every unit's netlist (`make gate-units`) have not passed.
The known issues at the end list the targets and checks that it does not yet
meet.

## Features

- Layered offset min-sum decoding with 5-bit channel LLRs, 6-bit check messages
  and 8-bit APP values, programmable offset and iteration limit (1 to 16), and
  early stop when every layer's checks hold.
- Four resident code profiles loaded over APB and validated in hardware: Z from
  16 to 256, 4 to 16 row blocks, up to 64 column blocks, row weight up to 32,
  column weight up to 8, dual-diagonal parity.
- A default code (Z = 256, 8 x 40 base matrix, 160 circulants, rate 0.8)
  built by progressive edge growth with a cycle model of the decoder schedule.
- Encoder taking 256 payload bits per cycle with back-substitution over the
  dual-diagonal parity.
- Superframe framer with a 32- to 128-bit alignment word, hunt at every bit
  offset, presync, lock and loss thresholds and a mismatch tolerance.
- Statistics readable over APB through a snapshot: corrected bits, decoded and
  uncorrectable codewords, a 16-bin iteration histogram, superframes,
  alignment-word errors and lock losses.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
and the software register header is [sw/czf_regs.h](sw/czf_regs.h).

## Build and test

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with its
solvers, eqy, a C++17 compiler, GNU make, ccache and Python 3. The test
command, which CI runs, is:

```
make ci
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout configuration |
| `make elab` | Yosys reads the whole design (layout configuration) and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Default code check, model self-checks, the core testbench at full size and in the reduced configuration of its layout (`make test-core-reduced`, two lanes, Z_MAX 16), the transmit, framer (with the hunt group of its layout, `make test-hunt-group`, and again in the layout configuration, `make test-framer-layout`), output and statistics testbenches, and the top-level testbench on the layout build (`make test-top-layout`, two cores, Z_MAX 64, with 15 seeded stress cases `stress_*`, transmit stop cases `tx_stops_*`, 23 transmit boundary cases `tx_boundary_*` on stops, switches and cancelled stops against the boundary rule, 11 transmit start cases `tx_start_*` and 7 transmit resume cases `tx_resume_*` on the windows after a start and after a switch end, receive hold cases `rx_hold_*` (also in the full-size build), probes of resets, switches and validation, 18 control-plane cases `ctrl_*` on registers, validation, selects, interrupts and statistics, and datapath boundary cases `data_*`) and the full-size build (`make test-top`, six cores, Z_MAX 256) |
| `make coverage` | Every suite of `make test` on coverage builds, then line, branch and named cover point figures, failing under 90% ([doc/coverage.rst](doc/coverage.rst)) |
| `make formal` | SymbiYosys proofs of dispatcher ownership and block order, core scoreboard and Q buffer occupancy, output release order, progress and read steps under backpressure, codeword flow and its latency at the smallest profile, and the profile-switch drain, 17 jobs ([doc/formal.rst](doc/formal.rst)) |
| `make formal-chain` | Codeword flow from the dispatcher input with the LLRs of one codeword marked, bounded at depth 18, runs starting at a beat boundary (outside CI, about 11 minutes) |
| `make mutants-prove` | eqy proof of the mutant row listed as equivalent |
| `make mutants-ci` | Runs each named test once without a fault, then every deliberate test bug of `dv/mutants/mutants.tsv`, each in a copy of the tree against its test |
| `make ci` | `lint`, `elab`, `coverage` (in place of `test`, so the suites are built once), `formal` and `mutants-prove`, with `mutants-ci` running beside them |
| `make test-top-long` | The long top-level runs: every alignment offset at both word lengths, the accuracy codewords and 1,000 superframes at 2e-2 (outside CI, about 20 minutes) |
| `make accuracy` | Frame error rate of the bit-exact model against a floating-point layered sum-product decoder (outside CI) |
| `make synth` | Unit-by-unit synthesis to ASAP7 and static timing at the slow corner (outside CI) |
| `make pnr` | Layout of units on ASAP7 with the OpenROAD flow, checked at both corners (outside CI) |
| `make gate-units` | ASAP7 netlists of each unit from the layout flow's synthesis, run a few at a time in the layout top on `e2e_layout_z64`, and each started from X in Icarus (outside CI, [doc/gate.rst](doc/gate.rst)) |
| `make code` | Regenerates the default code tables |

The top-level testbench (`build/top_tb/layout/Vtop` and `build/top_tb/full/Vtop`)
takes `--only=NAME` for one case, `--only='PREFIX*'` for a group and `--list`
to name the cases without running them.

The layout configuration comes out of reset without an active profile, because
its cores cannot decode the default code. You load and select a profile with Z
up to 64 first (interface specification, Layout configuration).

The documents are in `doc/`: the interface specification, the design, the
decoder core, the transmit and receive units, the default code, the accuracy
run, the synthesis run, the layout, the gate-level test, the formal proofs,
coverage and the design review.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Cycles per iteration, default code | at most 30 (aim 28) | 30 | `make test-core` |
| Core time per default codeword at 8 iterations, failing or corrected in iteration 8 | at most 261 (aim 240) | 253 cycles | `make test-core` |
| Payload throughput, 64 default codewords at 8 iterations, from the last beat of the first packet to the last beat of the 64th, input at the full rate | at least 100 Gb/s | 105 Gb/s | `make test-top` |
| Payload throughput, 64 default codewords corrected in iteration 8, same window and input | at least 100 Gb/s | 105 Gb/s | `make test-top` |
| Latency, last LLR to last payload bit, input at 125 Gb/s | at most 320 cycles | 301 cycles (worst 400 at the full input rate) | `make test-top` |
| Latency, codewords corrected in iteration 8 | at most 320 cycles | 301 cycles | `make test-top` |
| Bit-exact model against floating-point sum-product at FER 1e-2 | within 0.3 dB | 0.10 dB | `make accuracy` |
| RTL against the model on the 336 accuracy codewords (84 of block 0 at each of the four grid points) | bit for bit | 0 of 336 differ | `make test-top-long` |
| Framer lock from a random offset at a sign-bit error rate of 2e-2 | within 4 superframes | 3.01 superframes (2.735 at the top level) | `make test-framer`, `make test-top` |
| False losses of lock over 1,000 superframes at 2e-2 | none | none in the framer testbench, none at the top level with 8,000 codewords compared | `make test-framer`, `make test-top-long` |
| Alignment word at every bit offset, AW_LEN 32 and 128 | every offset | 256 of 256 at both lengths | `make test-top-long` |
| Transmit line busy while payload is offered, Z = 17, 64, 100, 256 and n = 128, 136, 192, 255, 256, and from the first beat after an enable | every cycle | every cycle | `make test-tx`, `make test-top` |
| Transmit line against the model with payload gaps and line stalls, Z = 17 and n = 306, and stops with a slow payload source | bit for bit, idle after every stop | passes (`n306_gaps`, `slow_source_stops`) | `make test-tx` |
| Receive input rate in lock, framer and dispatcher with stand-in cores that take a codeword within a few cycles, Z = 32 (nb = 24), 60 (nb = 13), 64 (nb = 16), 100 (nb = 20) and 128 (nb = 16), from lock to the 400th codeword | every cycle | 1.000 line beats per cycle | `make test-framer` |
| Receive input rate in lock at the top level, six cores, clean input, Z = 64 (nb = 32) and 128 (nb = 16), from the lock superframe to the end of 40 superframes | every cycle | 1.000 beats per cycle | `make test-top` |
| Line coverage of `rtl/` over every suite of `make test` | at least 90% | 100.00% (626 of 626, 12 excluded with reasons) | `make coverage` |
| Branch coverage of `rtl/` | at least 90% | 99.70% (1,005 of 1,008, 4 excluded with reasons) | `make coverage` |
| Named cover points of the test plan | every point hit | 183 of 183 | `make coverage` |
| Formal proofs | every job passes | 17 of 17 | `make formal` |
| Formal flow from the dispatcher input, depth 18 | passes | passes | `make formal-chain` |
| Mutants (deliberate test bugs) | every row killed, proved equivalent or waived (at most two) | 28 of 30 killed, m10 proved equivalent, m01 waived | `make mutants-ci`, `make mutants-prove` |
| Layout of `czf_regs`, whole, current port constraints | routed, no DRC, no negative slack | 12,307 cells, WC +249.8/+37.3 ps, BC +691.4/+39.8 ps (setup/hold), 0 DRC | `make pnr-czf_regs` |
| Layout of `czf_profile`, whole with 16 `fakeregfile_128x64` macros, current port constraints | routed, no DRC, no negative slack | 23,372 cells, WC +91.4/+54.8 ps, BC +573.8/+32.8 ps, 0 DRC | `make pnr-czf_profile` |
| Layout of `czf_qsn_stage`, one lane of core stage A at Z_MAX 64 between registers, port delays from the ideal clock, not run again with the current port constraints | routed, no DRC, no negative slack | 31,756 cells, WC +402.6/+81.4 ps, BC +1,109.9/+38.9 ps, 0 DRC | `make pnr-czf_qsn_stage` |
| Layout of `czf_core_ctrl`, whole, virtual port clock of 230 ps at both corners (input hold at BC about 100 ps looser than the 50 ps budget) and a hold margin of 40 ps, not run again with the current port constraints | routed, no DRC, no negative slack | 31,101 cells, WC +35.7/+75.7 ps, BC +566.0/+10.2 ps, 0 DRC | `make pnr-czf_core_ctrl` |
| Layout of `czf_core_reduced_shell`, core without its datapath, reduced configuration (two lanes, Z_MAX 16), current port constraints | routed, no DRC, no negative slack | 10,760 cells, WC +277.5/+41.8 ps, BC +711.5/+29.1 ps, 0 DRC | `make pnr-czf_core_reduced_shell` |
| Layout of `czf_cnu_stage`, 8 rows of the check-node unit at Z_MAX 64 between registers, current port constraints | routed, no DRC, no negative slack | 10,320 cells, WC +279.1/+25.5 ps, BC +1,151.4/+34.0 ps, 0 DRC | `make pnr-czf_cnu_stage` |
| Layout of `czf_rx_check` with `czf_rx_funnel`, whole, current port constraints | routed, no DRC, no negative slack | 7,119 cells, WC +369.3/+24.7 ps, BC +925.0/+39.6 ps, 0 DRC | `make pnr-czf_rx_check` |
| Layout of `czf_rx_align`, whole, current port constraints | routed, no DRC, no negative slack | 8,995 cells, WC +247.2/+21.2 ps, BC +652.4/+30.1 ps, 0 DRC | `make pnr-czf_rx_align` |
| Layout of `czf_hunt_group`, `czf_hunt` at 8 start positions between registers, current port constraints | routed, no DRC, no negative slack | 10,970 cells, WC +857.2/+37.2 ps, BC +1,409.1/+41.3 ps, 0 DRC | `make pnr-czf_hunt_group` |
| Layout of `czf_tx_short_plan`, whole, current port constraints | routed, no DRC, no negative slack | 4,292 cells, WC +119.8/+50.2 ps, BC +640.9/+36.4 ps, 0 DRC | `make pnr-czf_tx_short_plan` |
| Layout of `czf_reset_sync`, whole, current port constraints | routed, no DRC, no negative slack | 82 cells, WC +1,338.8/+36.3 ps, BC +1,413.4/+33.8 ps, 0 DRC | `make pnr-czf_reset_sync` |
| Gate level, ASAP7 netlists of the layout flow's synthesis in the layout top, `e2e_layout_z64` | every unit passes against the model | 6 of 8 units pass (`czf_reset_sync`, `czf_regs`, `czf_profile` and `czf_output` in `make gate-units-control`, `czf_dispatch` in `make gate-units-dispatch`, `czf_rx_framer` in `make gate-units-receive`), `czf_tx` and `czf_core` not run | `make gate-units-<group>` |
| Gate level, each unit netlist started from X in Icarus | control outputs known after reset | 6 of 8 units pass, `czf_output` after its `tlast` change, `czf_tx` and `czf_core` not run | `make gate-reset-<unit>` |

Synthesis at the slow corner against 1.875 ns (`make synth`, details in
doc/synthesis.rst). Every run meets 1.875 ns. "Current" rows were synthesized
from the RTL of this tree, and "unchanged" rows from an earlier RTL whose
sources for that run have not changed. Parts runs time a unit without some of
its blocks, and the synthesis document gives the paths across each cut. The
encoder is also timed with fewer lanes and with fewer column entries, which
give the slack of each of its register groups.

| Run | Cells | Worst slack (ps) | RTL |
|---|---|---|---|
| `full/czf_qsn` | 117,024 | +90.0 | unchanged |
| `full/czf_cnu` | 228,874 | +104.0 | unchanged |
| `full/czf_core_ctrl` | 29,642 | +109.4 | unchanged |
| `full/czf_core_unload` with the final check | 306,761 | +220.3 | unchanged |
| `full/czf_core_check` | 148,607 | +622.5 | unchanged |
| `full/czf_core_dp_lanes2` (two of eight lanes) | 572,143 | +302.3 | current |
| `full/czf_hunt` | 278,282 | +476.4 | current |
| `full/czf_encoder` | 1,407,291 | +468.3 | current |
| `full/czf_encoder_lanes2` (two of eight lanes) | 437,885 | +562.9 | current |
| `full/czf_encoder_weight2` (two column entries) | 553,014 | +422.3 | current |
| `full/czf_tx_short_encoder` | 172,844 | +679.9 | unchanged |
| `full/czf_tx_framer` | 46,981 | +111.3 | current |
| `full/czf_tx_gearbox` | 145,938 | +476.1 | current |
| `full/czf_rx_framer_shell` (receive framer without `czf_hunt`) | 65,406 | +794.6 | current |
| `full/czf_dispatch_shell` (dispatcher without its lane funnels) | 60,330 | +188.2 | current |
| `full/czf_dispatch_funnel` (one lane funnel) | 37,323 | +494.6 | current |
| `full/czf_output` | 93,068 | +661.1 | current |
| `full/czf_regs` | 9,180 | +549.8 | current |
| `full/czf_profile_macro` (tables behind the macro stand-in) | 16,223 | +439.6 | current |
| `layout/czf_core_macro` (arrays as macros) | 539,960 | +99.5 | current |
| `layout/czf_encoder` (whole encoder, layout size) | 441,998 | +446.8 | current |
| `layout/czf_rx_framer_shell` | 66,455 | +811.5 | current |
| `layout/czf_dispatch` | 245,748 | +264.0 | current |
| `layout/czf_output` | 40,982 | +686.5 | current |
| `layout/czf_profile` | 172,072 | +374.4 | unchanged |

## Known issues

Each line is a failing test, a missed target or a part not yet built or run.

- Synthesis: the receive framer and the full-size dispatcher are timed by
  parts, the whole layout-size receive framer was not run again after the
  package change, and the whole full-size design does not fit this machine
  (`make synth`, doc/synthesis.rst).
- Layout (`make pnr`, doc/layout.rst): these modules are in no passing
  layout: `czf_top`, `czf_core`, `czf_core_dp`, `czf_output`, `czf_dispatch`,
  `czf_rx_framer`, `czf_tx`, `czf_tx_framer`, `czf_encoder`,
  `czf_tx_short_encoder`, `czf_tx_gearbox` and `czf_fifo`. Each but the last
  is far past the 30,000 cells that one layout may have on this machine (the
  transmit framer 50,145, the output unit 42,513, the others 100,000 or more
  after the flow's synthesis), and none can be cut between registers without
  copying its RTL. The smallest core that the profile rules allow has 57,836
  cells with its stores in flops and 31,744 with every store in macros. Both
  runs of that layout (`make pnr-czf_core_reduced`) stopped in clock tree
  synthesis, the first at the flow's buffer limit for hold repair and the
  second when 16 hold buffers on the `ibuf_llr` inputs could not be placed.
  The transmit encoder and gearbox stay at 186,615 and 68,299 cells even at
  the smallest configuration that the RTL allows (`MB_MAX` 4, `NB_MAX` 16,
  `COL_WEIGHT_MAX` 3, with the eight lanes at `Z_MAX` 64 that a 256-bit beat
  needs), and the transmit line width is fixed at 256 bits by the package.
  `czf_fifo`, whole with its default parameters, missed hold at BC by 4.0 ps,
  and its second run stopped when the hold repair reached the flow's buffer
  limit, both under the earlier virtual port clock and not run again. `czf_core_sched`, `czf_core_unload` and `czf_core_check` pass only in
  the reduced configuration, `czf_cnu` only as 8 of its 64 rows and
  `czf_hunt` only as 8 start positions. Neither receive unit can be built
  smaller through its configuration, because both take positions modulo the
  package's 256-LLR line. The dispatcher without its lane funnels
  (`czf_dispatch_shell`, 23,759 cells) stopped on its first run when the hold
  repair of its input registers reached the flow's buffer limit, because its
  die, sized for 9,341 pins, gave a clock tree of 330 to 640 ps against the
  230 ps of the earlier virtual port clock. Its second run, with the pins on
  two layer pairs and a quarter of the die, stopped at the same limit with
  -9.8 ps of hold slack left after 7,076 buffers, so it is listed as a miss.
  Neither it nor the whole reduced core was run again with the current port
  constraints. The framer without its correlators, late check and
  delivery stage is still 51,209 cells (`czf_rx_framer_pipeline`, not laid
  out).
- Layout port constraints: the port delays are counted from the clock pin of
  one flop of each unit (`syn/pnr/czf.sdc`), so the far side of every port is
  taken to have a clock tree like the unit's own at each corner. A port check
  against another flop of the unit is off its budget by up to the skew of the
  tree (up to 80 ps at WC, in `czf_profile`), and the far side of a small unit
  gets that unit's small tree. `czf_reset_sync`, `czf_tx_short_plan`,
  `czf_rx_check`, `czf_rx_align`, `czf_hunt_group`, `czf_cnu_stage`,
  `czf_core_reduced_shell`, `czf_regs` and `czf_profile` pass with these
  constraints, without hold buffers from the flow's repair in all but
  `czf_rx_align`. `czf_core_ctrl` and `czf_qsn_stage` were not laid out again.
  The pass of `czf_core_ctrl` is of a virtual port clock with the WC insertion
  delay of 230 ps at both corners, under which every input hold check at BC
  ran about 100 ps looser than the 50 ps minimum input delay, and the pass of
  `czf_qsn_stage` is of port delays from the ideal clock. `make pnr` has not
  run as a whole.
- `czf_output` whole (`make pnr-czf_output`, 43,776 cells after the flow's
  synthesis), `czf_output_half` (the output unit with 128-bit lines) and
  `czf_funnel_stage` (one dispatcher lane funnel) are set up and have not
  been laid out, and no testbench runs the 128-bit output configuration.
- Gate level (`make gate-units`, doc/gate.rst): six of the eight ASAP7 unit
  netlists have run `e2e_layout_z64` in the layout top and the reset check
  from X (`czf_reset_sync`, `czf_regs`, `czf_profile`, `czf_output`,
  `czf_dispatch`, `czf_rx_framer`). The synthesis of `czf_tx` has not
  completed (the out-of-memory handler stopped its first run, and the
  second ended without a netlist in `abc` after more than 45 minutes), and
  `czf_core` has not been synthesized again since the Q buffer change, so
  neither has run the reset check or its group. `czf_tx`, `czf_rx_framer` and
  `czf_core` are synthesized with the flow's `SYNTH_HIERARCHICAL`, so their
  netlists are not optimized across their kept submodules. The
  `czf_rx_framer` netlist is of this RTL (`make gate-reset-czf_rx_framer`,
  `make gate-units-receive`), and the other passing netlists are of RTL that
  has not changed since their runs. The `control` and
  `dispatch` groups passed before the cells were written out as statements
  for Verilator and have not been built again that way. The top is never
  simulated as one netlist, because one core alone is about a million cells.
  The reset check found `m_axis_pay_tlast` unknown after reset, because it
  came from unreset FIFO slots. The output unit now holds `tlast` low while
  `tvalid` is low, and its new netlist passes the reset check and
  `e2e_layout_z64` with the register, profile and reset netlists
  (`make gate-units-control`).
- Formal: the flow from the dispatcher input (`make formal-chain`) is
  bounded at depth 18, covers only runs that start at a beat boundary and
  runs outside CI (about 11 minutes). The codeword flow proof in CI is
  bounded at 16 cycles and starts at the commit. The latency bound (a packet
  ends within 13 cycles of its commit) is proved only at the smallest
  profile with abstract cores that return within 8 cycles, and no bound from
  release to packet end under backpressure is proved. The core control is
  proved at a reduced configuration (2 lanes, 4 column words, Z_MAX 16),
  and so is the Q buffer bound of one entry per column word, four entries
  there. The eight-entry depth at `NB_MAX` 64 is checked by an assertion in
  simulation (`make test-core`, `make test-top`) (`make formal`,
  doc/formal.rst).
- Mutants: m01 (dispatcher descriptor write) survives and is waived, because
  the cores sample the descriptor only with its commit pulse. An eqy proof on
  a wrapper that shows the descriptor only with that pulse did not finish.
- The receive input runs below the line rate where Z x nb is below
  256 x ceil(nb/8), because the dispatcher writes at most eight blocks of one
  codeword per cycle, and by up to about 10% for some profiles with Z from 33
  to 56, depending on the alignment offset (`rate_z40_window`: 0.962 line
  beats per cycle, `make test-framer`). At the top level the six cores, not
  the framer, limit profiles with short codewords. They take a Z = 32,
  nb = 24 profile and a Z = 60, nb = 13 profile below the line rate even at
  one iteration of clean input, by an amount that depends on the circulants.
  The interface specification allows this, and no case of `make test-top`
  measures these profiles.
- In the layout configuration the transmit line misses the line rate for long
  profiles at Z = 17 to 30 and 33 to 56. At Z = 17, mb = 4, nb = 20 the line
  is busy 69.13% of the cycles at `AW_LEN` 32 and 128, measured over 4,000
  cycles after warm-up with payload every cycle and the line always ready
  (case `rate_tx_z17`, `make test-top-layout`, listed as an expected failure
  there). The full-size build meets the line rate at that profile
  (`rate_tx_z17_full`).
- The default code models 30 cycles per iteration against the aim of 28, and a
  codeword takes 253 cycles of core time against the aim of 240.
- The `CTRL` refusal of an enable for the alignment length cannot be reached
  from the registers, because the `FRAMER_CFG` write and the profile select
  refuse every route to it first. `make test-top` tests those routes, and an
  assertion in `czf_regs` states the rule.
- Not tested: the wrap of the 32- and 48-bit statistics counters and the carry
  from `_LO` to `_HI` (the counters cannot be preloaded), and the exact cycle
  of the superframe and lock-loss counters against a snapshot (no port shows
  those events). The transmit switch is checked against a bound of four
  beats, and the transmit payload intake rate is printed, not checked. The
  interface specification gives no latency from an event to its interrupt
  cause, so no test checks it. `TX_PENDING` and `RX_PENDING` without a
  pending switch are checked only after reset (`ctrl_register_map`). No case
  offers an LLR beat in the access phase of the write that enables the
  receive side, and none checks at which superframe a disable or a select in
  lock takes effect against the cycle rules of the interface specification
  (`mode_rx_enable_toggle` accepts any whole-superframe prefix).
- Transmit boundary rule (interface specification, Transmit path): no
  top-level case checks the split in the transfer cycle itself (a clear acts
  at the boundary, a select at the one after). The unit testbench checks it
  at the transmit unit's inputs (`boundary_sweep`, `make test-tx`). The two
  windows after a start and after a switch end are checked by the
  `tx_start_*` and `tx_resume_*` cases (`make test-top-layout`) and by
  `start_window_sweep` and `resume_window_sweep` (`make test-tx`), not by a
  proof. The latest clear that departed from the transfer rule completed
  four cycles after the set (`tx_start_after_empty_run`) and one cycle after
  the switch end (`tx_resume_clear_loaded_beats`), the ends of the windows.
  For a set while the side is still stopping with the line stalled, the end
  of the start window rests on reading the RTL. There the latest departure
  in the committed cases came 45 cycles before the last line beat
  (`tx_start_stalled_clear_sweep`), and one cycle after it in a unit probe
  that is not part of the suite. The top-level cases sweep clears in the
  switch window from the last line beat of the old profile on, not between
  the select and that beat, and the unit sweeps start their requests at the
  switch end. The stress check of
  cancelled clears (`stress_tx_switch_*`) cannot see a stop where the line
  and the payload both end on a beat boundary, and does not require a stop
  next to a run start or a switch.
- The address checks of the RAM wrapper fire in the first power-up cycle of
  the top-level builds, because the Q buffer pointers hold random values
  until the first clock edge in reset. The top-level testbench counts no
  assertion in the first two power-up cycles and says how many it saw.
- CI time: `.ci/run` on a clean clone of this tree, with an empty compiler
  cache and an empty HOME, took 985 s on this 8-core machine with no other
  work running. That misses the ten minutes that CI aims at.
  `make test-top-long` (about 19 minutes) runs outside CI, and its four
  cases pass on this RTL.
- `make elab` reads the whole design in the layout configuration. The
  full-size elaboration needed more than 9 GB and did not finish here.
