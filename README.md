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
| `make test` | Default code check, model self-checks, and the core, transmit, framer, output and top-level testbenches |
| `make mutants-ci` | The deliberate test bugs of the units whose own tests pass, each in a copy of the tree |
| `make ci` | All four above |
| `make accuracy` | Frame error rate of the bit-exact model against a floating-point layered sum-product decoder (outside CI) |
| `make synth` | Unit-by-unit synthesis to ASAP7 and static timing at the slow corner (outside CI) |
| `make formal` | SymbiYosys proofs of in-order release and exclusive ownership (outside CI) |
| `make code` | Regenerates the default code tables |

The documents are in `doc/`: the interface specification, the design, the
decoder core, the transmit and receive units, the default code, the accuracy
run, the synthesis run, the formal proofs and the design review.

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Cycles per iteration, default code | at most 30 (aim 28) | 30 | `make test-core` |
| Core time per default codeword at 8 iterations | at most 261 (aim 240) | 260 cycles | `make test-core` |
| Payload throughput, 64 default codewords at 8 iterations | at least 100 Gb/s | 102.3 Gb/s | `make test-top` |
| Latency, last LLR to last payload bit, input at 125 Gb/s | at most 320 cycles | 307 cycles (476 at the full input rate) | `make test-top` |
| Bit-exact model against floating-point sum-product at FER 1e-2 | within 0.3 dB | 0.10 dB | `make accuracy` |
| Framer lock from a random offset at a sign-bit error rate of 2e-2 | within 4 superframes | 3.01 superframes | `make test-framer` |
| False losses of lock over 1,000 superframes at 2e-2 | none | none | `make test-framer` |
| Transmit line busy while payload is offered, Z = 17, 64, 100, 256 | every cycle | every cycle | `make test-tx`, `make test-top` |
| Receive input rate, Z = 64 and 128 | every cycle | 0.9996 beats per cycle | `make test-top` |
| Slow-corner worst slack, every timed unit (doc/synthesis.rst) | at least 0 | -5.9 ps (core control, port budget), every path between flops positive | `make synth` |

## Known issues

Each line is a failing test, a missed target or a part not yet built.

- `reg_access_rules` (`make test-top`, expected failure): after a receive
  disable in hunt, `STATUS.RX_IDLE` rises one cycle after `RX_STATE` shows off.
- `rate_rx_z64` and `rate_rx_z128` (`make test-top`, expected failures): the
  receive input takes 0.9996 beats per cycle instead of every cycle.
- `mode_rx_switch_after_loss` (`make test-top`, expected failure): the test
  cannot keep six cores busy at the loss of lock, so the receive switch after a
  loss of lock (design review finding 5) is not covered at the top level.
- Transmit line rate misses for a codeword shorter than one beat (Z = 16,
  n = 128): the line is busy 50% of the cycles (`make test-tx`).
- The default code models 30 cycles per iteration against the aim of 28, and a
  codeword takes 260 cycles of core time against the aim of 240. A codeword that
  reaches the iteration limit with every layer flag clear and passes the limit
  sweep costs a sweep of the whole iteration, about 277 cycles as computed from
  the documents (not measured).
- Timing (`make synth`, figures in doc/synthesis.rst): every path between
  flops of the timed units fits 1.875 ns at the slow corner, but core control
  misses its 400 ps port budget by 5.9 ps on a path from the static header
  input `z` through an abc buffer chain. The full-size transmit framer,
  receive framer, dispatcher and profile table have not been synthesized, the
  encoder figure comes from its previous version, and the whole full-size
  design does not fit this machine. One core at the layout size has about
  369,000 cells of logic outside its arrays, far past the 40,000 cells a
  layout unit may have.
- `make elab` reads the whole design in the layout configuration. The
  full-size elaboration needed more than 9 GB and did not finish here.
- Mutants (`dv/mutants/mutants.tsv`, 30 deliberate test bugs): the core and
  transmit shares run in CI. Of the core share, six were killed and m28 (core
  unload busy flag) survives `make test-core`. Of the transmit share, m02 was
  killed here and the rest run for the first time in this landing's CI. The
  framer share (four rows) is not in CI, because after a fault the framer
  testbench runs every case to its cycle watchdog and one mutant took more than
  eight minutes here. The six rows whose test is the six-core top-level suite
  (dispatcher, registers and validator) are not in CI either, because each needs
  its own build of the whole top level (about 16 minutes here). Neither share
  has been run to completion.
- The long top-level runs (`make test-top-long`: all 256 offsets, all 336
  accuracy codewords, 1,000 superframes at 2e-2) have not been run. Not tested
  at the top level: an interrupt cause set in the cycle of its clear, counter
  wrap, and a `CTRL` enable refused for the alignment length.
- The formal proofs (`make formal`, eight jobs, all passing) run outside CI, and
  their simulation twins (`dv/formal/*_props.sv`) are not yet bound into the
  top-level testbench build.
- Not built yet: `make pnr`, the coverage target and its cover points.
- In the layout configuration (Z_MAX 64) the preloaded default code (Z = 256)
  cannot be decoded, and that configuration is only linted, elaborated and
  synthesized.
- The validator takes more than 600 cycles when software reads entries of the
  profile under validation, one cycle per read.
