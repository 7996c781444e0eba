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

You need Verilator 5, slang, Yosys with `read_slang`, a C++17 compiler, GNU
make, ccache and Python 3. The test command, which CI runs, is:

```
make ci
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout configuration |
| `make elab` | Yosys reads the whole design (layout configuration) and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Default code check, model self-checks, the core, transmit, framer, output and statistics testbenches, and the top-level testbench on the layout build (`make test-top-layout`, two cores, Z_MAX 64) and the full-size build (`make test-top`, six cores, Z_MAX 256) |
| `make mutants-ci` | Every deliberate test bug of `dv/mutants/mutants.tsv`, each in a copy of the tree against its test, after one run of each test without a fault |
| `make ci` | All four above |
| `make accuracy` | Frame error rate of the bit-exact model against a floating-point layered sum-product decoder (outside CI) |
| `make synth` | Unit-by-unit synthesis to ASAP7 and static timing at the slow corner (outside CI) |
| `make pnr` | Layout of units on ASAP7 with the OpenROAD flow, checked at both corners (outside CI) |
| `make formal` | SymbiYosys proofs of in-order release and exclusive ownership (outside CI) |
| `make code` | Regenerates the default code tables |

The layout configuration comes out of reset without an active profile, because
its cores cannot decode the default code. You load and select a profile with Z
up to 64 first (interface specification, Layout configuration).

The documents are in `doc/`: the interface specification, the design, the
decoder core, the transmit and receive units, the default code, the accuracy
run, the synthesis run, the layout, the formal proofs and the design review.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Cycles per iteration, default code | at most 30 (aim 28) | 30 | `make test-core` |
| Core time per default codeword at 8 iterations, failing or corrected in iteration 8 | at most 261 (aim 240) | 253 cycles | `make test-core` |
| Payload throughput, 64 default codewords at 8 iterations | at least 100 Gb/s | 105 Gb/s | `make test-top` |
| Payload throughput, 64 default codewords corrected in iteration 8 | at least 100 Gb/s | 105 Gb/s | `make test-top` |
| Latency, last LLR to last payload bit, input at 125 Gb/s | at most 320 cycles | 301 cycles (worst 400 at the full input rate) | `make test-top` |
| Latency, codewords corrected in iteration 8 | at most 320 cycles | 301 cycles | `make test-top` |
| Bit-exact model against floating-point sum-product at FER 1e-2 | within 0.3 dB | 0.10 dB | `make accuracy` |
| Framer lock from a random offset at a sign-bit error rate of 2e-2 | within 4 superframes | 3.01 superframes | `make test-framer` |
| False losses of lock over 1,000 superframes at 2e-2 | none | none | `make test-framer` |
| Transmit line busy while payload is offered, Z = 17, 64, 100, 256 and n = 128, 136, 192, 255, 256 | every cycle | every cycle | `make test-tx`, `make test-top` |
| Receive input rate, Z = 32, 60, 64, 100, 128 | every cycle | 1.000 beats per cycle | `make test-framer`, `make test-top` |
| Layout of `czf_regs`, whole, layout configuration | routed, no DRC, no negative slack | 12,794 cells, WC +260.5/+37.4 ps, BC +691.2/+26.0 ps (setup/hold), 0 DRC | `make pnr-czf_regs` |

Synthesis at the slow corner against 1.875 ns (`make synth`, details in
doc/synthesis.rst). Units marked "before" were synthesized from an RTL version
older than this release and must be run again.

| Run | Cells | Worst slack (ps) | RTL |
|---|---|---|---|
| `full/czf_qsn` | 117,024 | +90.0 | current |
| `full/czf_cnu` | 228,874 | +104.0 | current |
| `full/czf_core_ctrl` | 29,642 | +109.4 | current |
| `full/czf_core_unload` with the final check | 306,761 | +220.3 | current |
| `full/czf_core_check` | 148,607 | +622.5 | current |
| `full/czf_core_dp_lanes2` (two of eight lanes) | 579,161 | +353.7 | current |
| `full/czf_hunt` | 278,282 | +476.4 | before |
| `full/czf_encoder` | 1,335,758 | +559.0 | before |
| `full/czf_tx_short_encoder` | 172,844 | +679.9 | current |
| `full/czf_tx_framer` | 45,397 | -177.6 | current |
| `full/czf_tx_gearbox` | 137,465 | +456.4 | before |
| `full/czf_output` | 86,878 | +570.4 | before |
| `full/czf_regs` | 9,096 | +494.8 | before |
| `layout/czf_core_macro` (arrays as macros) | 509,463 | +9.9 | before |
| `layout/czf_rx_framer` | 379,374 | +794.2 | before |
| `layout/czf_dispatch` | 146,593 | +763.2 | before |
| `layout/czf_output` | 41,036 | +707.1 | before |
| `layout/czf_profile` | 172,072 | +374.4 | current |
| `layout/czf_regs` | 9,226 | +513.3 | current |

## Known issues

Each line is a failing test, a missed target or a part not yet built.

- Timing: the transmit framer misses 1.875 ns by 178 ps at the slow corner
  (`full/czf_tx_framer`, `make synth`) since codewords of one beat or less got
  their own plan. One attempt to shorten the path (12-bit arithmetic) gave
  -190 ps. The transmit gearbox, the receive framer and the dispatcher have not
  been timed since their changes in this release, the full-size receive
  framer, dispatcher and profile table have never been synthesized, and the
  whole full-size design does not fit this machine.
- Layout (`make pnr`): only `czf_regs` has been laid out and passes.
  `czf_profile` with its tables as macros (18,553 cells) stopped after
  detailed placement, and the core slice `czf_qsn_stage` has not run, so
  `make pnr` fails. No layout covers a core, the output unit, the dispatcher or
  the framers. One core at the layout size has about 369,000 cells of logic
  outside its arrays, far past the 40,000 cells a layout unit may have.
- The receive input runs below the line rate where Z x nb is below
  256 x ceil(nb/8), because the dispatcher writes at most eight blocks of one
  codeword per cycle, and by up to about 10% for some profiles with Z from 33
  to 56, depending on the alignment offset (`rate_z40_window`: 0.962 line
  beats per cycle, `make test-framer`).
- In the layout configuration the transmit line misses the line rate for long
  profiles at Z = 17 to 30 and 33 to 56 (72% at Z = 17, nb = 20, case
  `rate_tx_z17` run on the layout build, as the transmit document describes).
- The default code models 30 cycles per iteration against the aim of 28, and a
  codeword takes 253 cycles of core time against the aim of 240.
- `make formal`: seven of eight jobs pass. `czf_dispatch.blocks` no longer
  elaborates, because its harness assumes codewords that start at the first LLR
  of a beat, which the dispatcher no longer requires. The proofs run outside
  CI. Their simulation twins (`dv/formal/*_props.sv`) are bound into both
  top-level builds, so `make test` runs them as assertions.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs) all run in
  `make mutants-ci`, the top-level rows on the layout build. The table holds 28
  rows, because m14 and m15 left with the limit sweep whose lines they were
  drawn on, and no refill has been drawn. In the last full run m01 (dispatcher
  descriptor write) and m10 (validator reset value of `check_first`) survived
  and are listed in `dv/mutants/known.tsv` with reasons that are not proved by
  eqy. Every other row that finished was killed. The transmit rows m33, m34
  and m35 had not finished in that run when this release was landed.
- CI time: `.ci/run` is expected to take about an hour on this 8-core machine
  against the aim of ten minutes. In the last run lint, elab and the test
  suites took 19 minutes, and each transmit mutant takes about 16 minutes,
  mostly its two builds of the transmit testbench.
- The `CTRL` refusal of an enable for the alignment length cannot be reached
  from the registers, because the `FRAMER_CFG` write and the profile select
  refuse every route to it first. `make test-top` tests those routes, and an
  assertion in `czf_regs` states the rule.
- Not tested at the top level: a stalled `tlast` beat of an uncorrectable
  codeword, and profiles whose final check outlasts their payload (large
  W_total with short packets). The review of the final check (design review
  rows 20 to 25) lists them.
- The address checks of the RAM wrapper fire in the first power-up cycle of
  the top-level builds, because the Q buffer pointers hold random values
  until the first clock edge in reset. The top-level testbench counts no
  assertion in the first two power-up cycles and says how many it saw.
- The long top-level runs (`make test-top-long`: all 256 offsets, all 336
  accuracy codewords, 1,000 superframes at 2e-2) have not been run.
- Not built yet: the coverage target and its cover points, the gate-level test
  of the synthesized netlist.
- `make elab` reads the whole design in the layout configuration. The
  full-size elaboration needed more than 9 GB and did not finish here.
