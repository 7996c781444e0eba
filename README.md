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
RESULTS_TABLE

## Known issues

KNOWN_ISSUES
