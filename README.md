# Cagayan-FEC

Cagayan-FEC is a 100G OTU4 line-side framer with a hard-decision super-FEC. The code is a true product code of t=3 binary BCH rows and columns over GF(2^10), decoded in the syndrome domain with seven row and column iterations and dynamic reverting. G.709 RS(255,239) is kept as a second FEC mode, and the two ends of a link change mode on the same block through an in-band announcement. Every received info word leaves the decoder a fixed number of cycles after it arrived, whatever the errors, the mode or the alignment state, so the latency is fixed by construction. The RTL is Verilog-2005, and the testbench is SystemVerilog with a C reference model over DPI.

```
               +---------+  info words   +---------+  corrected info words
  rx_line ---->| cgf_rxa |-------------->| cgf_buf |-----------------------> m_axis
               +---------+               +---------+
                 |  |  info and parity    ^  ^   |  readout start,      +--------+
                 |  v                flips|  |   +--------------------->| cgf_pm |
                 | +---------+ handoffs +---------+     +---------+     +--------+
                 | | cgf_syn |--------->| cgf_itr |<--->| cgf_bch |  16 t=3 solvers
                 | +---------+          +---------+     +---------+
                 |                         ^  |
                 |   RS records            |  v
                 +-->+---------+        +---------+
                     | cgf_rs  |        | cgf_rvt |  reverting and flip bounds
                     +---------+        +---------+
                         ^ RS parity
               +---------+                 line words
  s_axis ----->| cgf_txf |------------------------------------------------> tx_line
               +---------+
                  |   ^ parity ring
                  v   |
               +---------+                 +---------+
               | cgf_enc |        APB4 --->| cgf_csr |---> irq, controls, loopbacks, resets
               +---------+                 +---------+
```

The specification is `doc/spec.rst`, the ports, registers and unit streams are in `doc/interface.rst`, the reference model is described in `doc/model.rst`, the review findings in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the synthesis flow in `doc/implementation.rst`. Software sees the registers through `sw/cgf_regs.h`.

## What works

| Unit | Function | Own test |
|---|---|---|
| `cgf_enc` | Product encoder, row parity 512 bits a cycle, column remainders with a shadow copy, parity ring | `make test-enc` |
| `cgf_txf` | Transmit framer, client framing with frame-start realignment, FAS, MFAS and the mode announcement, scrambler, error injector, super-FEC or RS parity per frame row | `make test-txf`, `make test-mode` |
| `cgf_rxa` | Frame aligner at all 512 bit offsets, hunt, presync and sync, OOF, LOF, multiframe, descrambler, unpacking, 5-of-8 vote on the mode announcement | `make test-rxa`, `make test-mode` |
| `cgf_syn` | Syndrome generator with the two-step handoff and column parity updates | `make test-syn` |
| `cgf_bch` | Sixteen pipelined t=3 solvers in closed form | `make test-bch` |
| `cgf_itr` | Iteration scheduler, 14 half-passes of fixed length, crossing accumulators, flip matrix | `make test-itr` |
| `cgf_rvt` | Dynamic reverting (clean-row snapshot, marks, tentative records, undos, vetoes on rows zero at load), flip bounds | `make test-rvt` |
| `cgf_buf` | Fixed-delay data buffer, three tiled flip bitmaps, received parity store, RS corrections at readout | `make test-buf` |
| `cgf_rs` | 16-way interleaved RS(255,239) encoder and pipelined t=8 decoder | `make test-rs` |
| `cgf_pm` | Corrected ones and zeros over info and parity bits, block counts, BER estimate with SD and SF, PM tick | `make test-pm` |
| `cgf_csr` | APB4 registers, interrupts, line and client loopbacks, sequencing of the two resets | `make test-csr` |
| `cgf_term_top` | Terminal build with line, AXI4-Stream client and APB4 ports | `make test-top` |

Not built yet: the regenerator build (`cgf_regen_top`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Highest BER with no residual error in 2,000 seeded blocks, model, reverting on, 7 iterations | | 3.79e-3 | `make threshold` |
| Same, reverting off, 7 and 10 iterations | | 3.76e-3 and 3.83e-3 | `make threshold` |
| Blocks of 2,000 with a residual error at 3.8e-3, 3.9e-3, 4.0e-3 and 4.2e-3, reverting on, 7 iterations | | 2, 49, 491, 1,925 | `make revert-table` |
| Same, reverting off, 7 iterations | | 5, 102, 684, 1,961 | `make revert-table` |
| Same, reverting off, 10 iterations | | 0, 7, 175, 1,778 | `make revert-table` |
| 200 seeded 4x4 dead patterns, model, reverting on | every one flagged | 200 flagged | `make dead-4x4` |
| Model block error rate against the dead-pattern bound at the two lowest failing BERs | not below | 1.0e-3 at 3.78e-3 and 3.80e-3, bound below 1e-17 | `make bound-check` |
| RTL on all 2,000 seeded blocks at 3.76e-3, reverting on | no residual error, flips equal to the model's | 0 residual, 0 flagged, 7,360,694 info-bit flips in both, block latency 1,334 on every block | `make top-2000` |
| Block latency, identical within each run (spread, bunched short, bunched long, random, jitter) | at most 1,536 | 1,331 to 1,450 | `make test-top` |
| Per-word receive delay, both FEC modes and across mode changes | CGF_D_RX on every word | 5,816 on every word | `make test-top` |
| Encoder latency, payload word to line word, both FEC modes | constant, at most 64 | 8 | `make test-top`, `make test-txf` |
| RS mode at 2.0e-3 with codewords of 8 and of 9 byte errors | counts equal to the model's | 1,755 corrected and 327 uncorrectable codewords, bit-exact words | `make test-top` (`rs-ber`) |
| Words flagged in frame rows 0 to 17 of the first RS block | exactly 1,076 | 1,076 | `make test-top` (`mode-sf-rs`) |
| Corrected-bit counters against the injected errors, super-FEC at 3.76e-3, injector random and mask | equal on every decoded block | equal on every block, ones and zeros | `make test-top` (`pm-random`, `pm-mask`) |
| Mutants killed (30 drawn, one-line RTL faults on copies) | all | 30 of 30 | `make mutants` |
| `make ci` on a clean clone (8 cores, four targets at a time) | | 31 minutes wall, CPU time not measured | `.ci/run` |

The `top-2000` run was made on the design with `cgf_rvt`, `cgf_rs` and `cgf_pm` in place, before the register file took over the controls. `make test-top` passes after that change, but the 2,000 blocks have not been run again.

Unit timing at 320 MHz (3,125 ps) on ASAP7 at the slow corner, on the netlist before placement, is measured by `make synth-<unit>` and tabulated in `doc/implementation.rst`.

| Unit | Cells | Worst setup slack |
|---|---|---|
| `cgf_enc` | 443,580 | +1,980 ps |
| `cgf_txf` | 30,823 | +1,736 ps |
| `cgf_rxa` | 53,188 | +1,854 ps |
| `cgf_syn` | 477,956 | +1,846 ps |
| `cgf_bch` | 327,695 | +1,946 ps |
| `cgf_buf` | 913,995 | +1,736 ps |

## Running

The test command is `make ci`, which runs `lint`, `test`, `elab` and `mutants`. `.ci/run` installs the Python packages the checks import (numpy, galois, reedsolo) into `build/venv` and calls it. Verilator, slang and Yosys must be on the path. `make threshold`, `make revert-table`, `make dead-4x4`, `make bound-check`, `make top-2000`, `make synth-<unit>` and `make pnr-<unit>` run outside CI.

## Known issues

- The regenerator build (`cgf_regen_top`) is not built, so D_REGEN is given as a formula only.
- Reverting beats plain decoding at seven iterations (`make revert-table`), but not plain decoding at ten iterations. The reference letter's claim that seven iterations with reverting beat ten without is not reproduced.
- The RTL threshold target stays 3.76e-3, the figure recorded before any RTL. The model with reverting reaches 3.79e-3, and the RTL has not been run on 2,000 blocks above 3.76e-3. With reverting on, block 1707 fails at 3.72e-3 in the model, below the recorded figure, as it also does without reverting.
- The 4x4 dead patterns are flagged only while the rows that a miscorrection adds were free of errors at load, because the veto keys on rows zero at load (`doc/design_review.rst`, RV3). In the review's probe with random errors at 1e-3 on top of the five patterns that otherwise close into a codeword, 69 of 100 blocks were flagged.
- RS corrections are not counted by `cgf_pm`: its RS inputs are tied to zero in the top, so the corrected-bit counters in RS mode read zero and the RS-mode counter test is not written. The top status shows the corrected and uncorrectable codeword counts of `cgf_buf` instead.
- After a datapath reset the previous block's mode reads as RS, so the first block after the reset never carries the super-FEC to RS flags.
- The RS encoder's parity for a frame row cut by a reset is wrong. It relies on the framer starting at a frame after the reset.
- The decoder of `cgf_rs` needs frame rows at least 41 cycles apart. The gearbox envelope gives 63, and the bound checker asserts it, but the RTL does not enforce it.
- The two synchronizer flops of `cgf_csr_rst` are written inline, not behind a `cgf_` wrapper.
- The LOF interrupt is tested only in `make test-csr`. A top-level LOF needs 2,568 frames.
- The `jitter` test's per-word draw never moves a word by -J. The full -J to +J range is reached only by `jitter-short`, `jitter-long` and `jitter-wander`, and the worst stretch of a span by 2J is not targeted.
- `make synth-itr` and `make synth-rs` were stopped by the out-of-memory killer while other builds ran on the same machine, so the timing of `cgf_itr` and `cgf_rs` is unmeasured. `cgf_rvt`, `cgf_pm` and `cgf_csr` have not been synthesized, and full-design synthesis (`make synth`) and place and route (`make pnr-<unit>`) have not been run.
- The scheduler alone is about 1.23 million generic cells in Yosys and `cgf_syn` maps to about 478,000 cells, so the whole design is well above the 1.5 million cells of the plan.
- Hold slack before placement is exactly 0 ps on the ring read address of `cgf_enc` and on `rxa_first` into the pace ring of `cgf_buf` (`make synth-enc`, `make synth-buf`). Hold repair in layout must cover them.
- The reduced field and 16 by 16 block are built for the solvers only, so the reduced builds of `cgf_itr`, `cgf_buf` and `cgf_rvt`, the formal proofs, coverage and the bound checkers' SymbiYosys runs are not in place.
- The CPU time of `make ci` was not measured on the last run. With 35 top tests, 30 mutants and four more units it is likely above the budget of about 100 CPU minutes, which a two-core machine needs to stay well inside the CI time limit. It must be measured and cut before the next units join.
