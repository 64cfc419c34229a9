# Cagayan-FEC

Cagayan-FEC is a 100G OTU4 line-side framer with a hard-decision super-FEC. The code is a true product code of t=3 binary BCH rows and columns over GF(2^10), decoded in the syndrome domain with seven row and column iterations. Every received info word leaves the decoder a fixed number of cycles after it arrived, whatever the errors, so the latency is fixed by construction. The RTL is Verilog-2005, and the testbench is SystemVerilog with a C reference model over DPI.

```
               +---------+  info words   +---------+  corrected info words
  rx_line ---->| cgf_rxa |-------------->| cgf_buf |-----------------------> m_axis
               +---------+               +---------+
                    | info and parity        ^   | readout start
                    v                  flips |   v
               +---------+  handoffs    +---------+      +---------+
               | cgf_syn |------------->| cgf_itr |<---->| cgf_bch |  16 t=3 solvers
               +---------+ column parity+---------+      +---------+

               +---------+                 line words
  s_axis ----->| cgf_txf |------------------------------------------------> tx_line
               +---------+
                  |   ^ parity ring
                  v   |
               +---------+
               | cgf_enc |
               +---------+
```

The specification is `doc/spec.rst`, the ports and unit streams are in `doc/interface.rst`, the reference model is described in `doc/model.rst`, the review findings in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the synthesis flow in `doc/implementation.rst`.

## What works

| Unit | Function | Own test |
|---|---|---|
| `cgf_enc` | Product encoder, row parity 512 bits a cycle, column remainders with a shadow copy, parity ring | `make test-enc` |
| `cgf_txf` | Transmit framer, client framing with frame-start realignment, FAS and MFAS, scrambler, error injector | `make test-txf` |
| `cgf_rxa` | Frame aligner at all 512 bit offsets, hunt, presync and sync, OOF, LOF, multiframe, descrambler, unpacking | `make test-rxa` |
| `cgf_syn` | Syndrome generator with the two-step handoff and column parity updates | `make test-syn` |
| `cgf_bch` | Sixteen pipelined t=3 solvers in closed form | `make test-bch` |
| `cgf_itr` | Iteration scheduler, 14 half-passes of fixed length, crossing accumulators, flip matrix | `make test-itr` |
| `cgf_buf` | Fixed-delay data buffer, three tiled flip bitmaps, readout | `make test-buf` |
| `cgf_term_top` | Terminal build with line and AXI4-Stream client ports | `make test-top` |

Not built yet: dynamic reverting (`cgf_rvt`, the scheduler has its undo and veto ports tied off, so the design decodes without reverting), RS(255,239) mode (`cgf_rs`, the C model has it), monitoring (`cgf_pm`), the APB4 register file (`cgf_csr`, the injector and aligner controls are top-level ports meanwhile) and the regenerator build (`cgf_regen_top`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Highest BER with no residual error in 2,000 seeded blocks, model, reverting on, 7 iterations | | 3.76e-3 | `make threshold` |
| Same, reverting off, 7 iterations | | 3.76e-3 | `make threshold` |
| Same, reverting off, 10 iterations | | 3.83e-3 | `make threshold` |
| Model block error rate against the dead-pattern bound at the two lowest failing BERs | not below | 1.0e-3 and 2.0e-3 against 3.3e-18 and 3.5e-18 | `make bound-check` |
| Block latency, identical within each run (spread, bunched short, bunched long, random, jitter) | at most 1,536 | 1,332, 1,450, 1,331, 1,334, 1,330 to 1,334 | `make test-top` |
| Per-word receive delay | CGF_D_RX on every word | 5,816 on every word | `make test-top` |
| Encoder latency, payload word to line word | constant, at most 64 | 8 | `make test-top`, `make test-txf` |
| RTL against the model, reverting off, sample of seeded blocks at 3.76e-3 and 4.0e-3 | bit-exact | bit-exact | `make test-top` |
| RTL on all 2,000 seeded blocks at 3.76e-3, reverting off | no residual error, flips equal to the model's | 0 residual, 0 flagged, 7,360,694 info-bit flips in both, block latency 1,334 on every block | `make top-2000` |
| Mutants killed (22 drawn, one-line RTL faults on copies) | all | 22 of 22 | `make mutants` |
| `make ci` on a clean clone (8 cores, four targets at a time) | | 19 minutes wall, 92 CPU minutes | `.ci/run` |

Unit timing at 320 MHz (3,125 ps) on ASAP7 at the slow corner, on the netlist before placement, is measured by `make synth-<unit>` and tabulated in `doc/implementation.rst`. The worst setup slack is +1,980 ps for `cgf_enc`, +1,736 ps for `cgf_txf`, +1,946 ps for `cgf_bch` and +1,736 ps for `cgf_buf`. `cgf_rxa`, `cgf_syn` and `cgf_itr` have not been synthesized.

## Running

The test command is `make ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run` installs the Python packages the checks import (numpy, galois, reedsolo) into `build/venv` and calls it. Verilator, slang and Yosys must be on the path. `make threshold`, `make bound-check`, `make top-2000`, `make synth-<unit>` and `make pnr-<unit>` run outside CI.

## Known issues

- Dynamic reverting, with the rules in `doc/model.rst`, gives no threshold gain over plain decoding at 7 iterations in the model (`make threshold`).
- Some 4x4 patterns converge to a wrong codeword instead of being flagged, in the model and in the RTL alike (without reverting). The pattern at rows 100, 300, 500, 700 and columns 200, 400, 600, 800 ends on a weight-49 codeword with no flag (`make test-itr`). The requirement that every 4x4 dead pattern is flagged is not met for such patterns.
- The 2,000-block run (`make top-2000`, about 40 minutes) was measured on the design just before the buffer's per-bank control registers were added. `make test-top` passes after that change, but the 2,000 blocks have not been run again.
- The RTL runs without reverting, so the 2,000-block comparison is against the model with reverting off. The threshold is the same with and without reverting.
- Full-design synthesis (`make synth`) and place and route (`make pnr-<unit>`) have not been run to completion. `cgf_rxa`, `cgf_syn` and `cgf_itr` have not been synthesized, so their timing at 320 MHz is unmeasured.
- Hold slack before placement is exactly 0 ps on the ring read address of `cgf_enc` and on `rxa_first` into the pace ring of `cgf_buf` (`make synth-enc`, `make synth-buf`). Hold repair in layout must cover them.
- The scheduler alone is about 1.23 million generic cells in Yosys, so the whole design is well above the 1.5 million cells of the plan.
- The reduced field and 16 by 16 block are built for the solvers only, so the formal proofs, coverage and the bound checkers' SymbiYosys runs are not in place.
