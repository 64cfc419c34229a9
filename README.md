# Cagayan-FEC

Cagayan-FEC is a 100G OTU4 line-side framer with a hard-decision super-FEC. The code is a true product code of t=3 binary BCH rows and columns over GF(2^10), decoded in the syndrome domain with seven row and column iterations and dynamic reverting. G.709 RS(255,239) is kept as a second FEC mode, and the two ends of a link change mode on the same block through an in-band announcement. Every received info word leaves the decoder a fixed number of cycles after it arrived, whatever the errors, the mode or the alignment state, so the latency is fixed by construction. The RTL is Verilog-2005, and the testbench is SystemVerilog with a C reference model over DPI.

```
Terminal build (cgf_term_top)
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

Regenerator build (cgf_regen_top): the same core, with the readout sent on to the framer
               +----------------------------+   corrected info words, AIS while out of frame
  rx_line ---->| cgf_rxa ... cgf_buf (core) |-----------------+
               +----------------------------+                 v
                      | rx_line_valid        +-----------------+     +---------+
                      +--------------------->| cgf_regen_link  |---->| cgf_txf |----> tx_line
                        delayed D_RX+D_LINK  | (request, MFAS) |     | cgf_enc |
                                             +-----------------+     +---------+
```

Both tops share one core, `cgf_core`. In the regenerator the corrected words go straight to the transmit framer, whose timing is slaved to the receive side, so transmit line word k leaves exactly D_REGEN = 5,826 cycles after receive line word k arrived. The specification is `doc/spec.rst`, the ports, registers and unit streams are in `doc/interface.rst`, the reference model is described in `doc/model.rst`, the review findings in `doc/design_review.rst`, the test plan in `doc/test_plan.rst` and the synthesis flow in `doc/implementation.rst`. Software sees the registers through `sw/cgf_regs.h`.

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
| `cgf_pm` | Corrected ones and zeros over info and parity bits in both FEC modes, block, symbol and codeword counts, BER estimate with SD and SF, PM tick | `make test-pm` |
| `cgf_csr` | APB4 registers, interrupts, line and client loopbacks, sequencing of the two resets | `make test-csr` |
| `cgf_scr_key` | G.709 keystream of a line word, shared by the scrambler and the descrambler | `make test-txf`, `make test-rxa` |
| `cgf_term_top` | Terminal build with line, AXI4-Stream client and APB4 ports, around `cgf_core` | `make test-top`, `make test-top-lof` |
| `cgf_regen_top` | Regenerator build with line and APB4 ports, slaved transmit timing, FEC conversion in both directions, overhead passed through, ODU-AIS while out of frame | `make test-regen` |

`cgf_itr`, `cgf_buf` and `cgf_rvt` also build at the reduced size (`CGF_SMALL`, GF(2^5) and a 16 by 16 array) and pass their own reduced tests (`test-itr-small`, `test-buf-small`, `test-rvt-small`, run by the unit targets above).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Highest BER with no residual error in 2,000 seeded blocks, model, reverting on, 7 iterations | | 3.79e-3 | `make threshold` |
| Same, reverting off, 7 and 10 iterations | | 3.76e-3 and 3.83e-3 | `make threshold` |
| Blocks of 2,000 with a residual error at 3.8e-3, 3.9e-3, 4.0e-3 and 4.2e-3, reverting on, 7 iterations | | 2, 49, 491, 1,925 | `make revert-table` |
| Same, reverting off, 7 iterations | | 5, 102, 684, 1,961 | `make revert-table` |
| Same, reverting off, 10 iterations | | 0, 7, 175, 1,778 | `make revert-table` |
| 200 seeded 4x4 dead patterns, model, reverting on | every one flagged | 200 flagged | `make dead-4x4` |
| The same patterns on seeded blocks with errors at 1e-3 and at 3.76e-3, model | none left on a wrong codeword unflagged | 199 flagged and 1 corrected, 185 flagged and 15 corrected (6 of them by the dead-pattern flag), none unflagged | `make dead-4x4` |
| Seeded blocks at 3.76e-3 flagged by the dead-pattern flag, model | none | 0 of 2,000 | `make dead-4x4` |
| Model block error rate against the dead-pattern bound at the two lowest failing BERs | not below | 1.0e-3 at 3.78e-3 and 3.80e-3, bound below 1e-17 | `make bound-check` |
| RTL on all 2,000 seeded blocks at 3.76e-3, reverting on | no residual error, flips equal to the model's | 0 residual, 0 flagged, 7,360,694 info-bit flips in both, block latency 1,334 on every block | `make top-2000` |
| Block latency, identical within each run (spread, bunched short, bunched long, random, jitter) | at most 1,536 | 1,331 to 1,450 | `make test-top` |
| Per-word receive delay, both FEC modes and across mode changes | CGF_D_RX on every word | 5,816 on every word | `make test-top` |
| Encoder latency, payload word to line word, both FEC modes | constant, at most 64 | 8 | `make test-top`, `make test-txf` |
| RS mode at 2.0e-3 with codewords of 8 and of 9 byte errors | counts equal to the model's | 1,755 corrected and 327 uncorrectable codewords, bit-exact words | `make test-top` (`rs-ber`) |
| Words flagged in frame rows 0 to 17 of the first RS block | exactly 1,076 | 1,076 | `make test-top` (`mode-sf-rs`) |
| Corrected-bit counters against the injected errors, super-FEC at 3.76e-3, injector random and mask | equal on every decoded block | equal on every block, ones and zeros | `make test-top` (`pm-random`, `pm-mask`) |
| Corrected-bit counters against the injected errors, RS at 2.0e-3, injector random and mask | equal on every decoded codeword | equal on every RS-decoded frame row with at most 8 byte errors per codeword (206 and 174 rows), the rest equal to the model's corrections | `make test-top` (`pm-rs-random`, `pm-rs-mask`) |
| LOF declared and cleared, its interrupt and `irq` | after `CGF_LOF_FRAMES` frames each way | 24 frames in the CI build, 2,568 in the default build | `make test-top-lof`, `make top-lof-full` |
| Regenerator delay, every transmitted line word, four conversions, mode change, LOF, each reset alone | D_REGEN on every word, words equal to the model's re-encoding | 5,826 on every word, every word equal | `make test-regen` |
| SymbiYosys proofs at the reduced size (`cgf_bch` lane, `cgf_csr`, `cgf_rxa`, `cgf_itr` with `cgf_rvt`, `cgf_buf` pacing and bitmaps) | every task proved | 9 tasks proved, about 100 CPU seconds | `make formal` |
| Generic cells of `cgf_syn` and `cgf_buf` (Yosys, no ABC) | | 475,876 to 269,135, and 675,855 to 617,526 | `make area-syn`, `make area-buf` |
| Mutants killed (31 drawn, M14's line since removed, one-line RTL faults on copies) | all | 30 of 30 | `make mutants` |
| `make ci` on a clean clone (8 cores, four targets at a time) | about 100 CPU minutes | 30 minutes wall, 124 CPU minutes | `.ci/run` |

The `top-2000` run was made on the design with `cgf_rvt`, `cgf_rs` and `cgf_pm` in place, before the register file took over the controls and before the tops were split around `cgf_core`. `make test-top` passes after those changes, but the 2,000 blocks have not been run again.

Unit timing at 320 MHz (3,125 ps) on ASAP7 at the slow corner, on the netlist before placement, is measured by `make synth-<unit>` and tabulated in `doc/implementation.rst`.

| Unit | Cells | Worst setup slack |
|---|---|---|
| `cgf_enc` | 443,580 | +1,980 ps |
| `cgf_txf` | 30,823 | +1,736 ps |
| `cgf_rxa` | 53,188 | +1,854 ps |
| `cgf_syn` | 477,956 | +1,846 ps |
| `cgf_bch` | 327,695 | +1,946 ps |
| `cgf_buf` | 913,995 | +1,736 ps |
| `cgf_itr` | 1,471,629 (hierarchical, before this tree's reductions) | not measured |
| `cgf_rvt` | 241,052 | +1,523 ps |
| `cgf_rs` | 391,134 | +533 ps |
| `cgf_pm` | 21,462 | +1,317 ps |
| `cgf_csr` | 7,463 | -698 ps (reset net to a port, see known issues), +2,568 ps flop to flop |

## Running

The test command is `make ci`, which runs `lint`, `test` and `elab` and then `mutants`. `.ci/run` installs ccache and the Python packages the checks import (numpy, galois, reedsolo) into `build/venv` and calls it. The Verilator C++ compiles go through ccache when it is installed, so the mutant copies reuse the objects their one-line change leaves alone. Verilator, slang and Yosys must be on the path. `make threshold`, `make revert-table`, `make dead-4x4`, `make bound-check`, `make top-2000`, `make top-lof-full`, `make area-itr`, `make synth-<unit>`, `make synth-regen` and `make pnr-<unit>` run outside CI.

## Known issues

- Reverting beats plain decoding at seven iterations (`make revert-table`), but not plain decoding at ten iterations. The reference letter's claim that seven iterations with reverting beat ten without is not reproduced.
- The RTL threshold target stays 3.76e-3, the figure recorded before any RTL. The model with reverting reaches 3.79e-3, and the RTL has not been run on 2,000 blocks above 3.76e-3. With reverting on, block 1707 fails at 3.72e-3 in the model, below the recorded figure, as it also does without reverting.
- The 4x4 dead patterns are flagged only while the rows that a miscorrection adds were free of errors at load, because the veto keys on rows zero at load (`doc/design_review.rst`, RV3). In the review's probe with random errors at 1e-3 on top of the five patterns that otherwise close into a codeword, 69 of 100 blocks were flagged.
- The terminal testbench's interrupt expectation takes its sources from signals inside the design (the uncorrectable-block count among them), so it checks the register file's event rules but not the sources, and no test checks that RS blocks leave `INT_STATUS.UNCORR` clear.
- After a datapath reset the previous block's mode reads as RS, so the first block after the reset never carries the super-FEC to RS flags.
- The RS encoder's parity for a frame row cut by a reset is wrong. It relies on the framer starting at a frame after the reset. The same holds for the one frame row that a transmit slip of the regenerator cuts short.
- The decoder of `cgf_rs` needs frame rows at least 41 cycles apart. The gearbox envelope gives 63, and the bound checker asserts it, but the RTL does not enforce it.
- In RS mode a miscorrected codeword counts its wrong corrections, so the corrected-bit counters then differ from the injected errors. No test run has produced a miscorrection, so that path is untested. A frame row whose readout is cut (outside the gearbox envelope only) loses its counts.
- The regenerator's transmit slip (the receiver re-framing at another bit position or MFAS) is specified but neither modelled nor tested, and neither are a bit offset, gearbox jitter or errored announcement bytes through the regenerator. RS to RS has no run of its own and is covered only by blocks of `conv-sf-rs` and `mode-change`.
- With `fec_follow` the far end needs its own five frames to re-lock after a receive MFAS jump, so it loses one block more than we do.
- The CI build of the terminal testbench shortens loss of frame to 24 frames through the top's `CGF_LOF_FRAMES` parameter. The default of 2,568 frames is run only by `make top-lof-full`, outside CI.
- The `jitter` test's per-word draw never moves a word by -J. The full -J to +J range is reached only by `jitter-short`, `jitter-long` and `jitter-wander`, and the worst stretch of a span by 2J is not targeted.
- `cgf_itr` mapped to 1,471,629 ASAP7 cells in one hierarchical `make synth-itr` run, on the RTL before this tree's reductions, and its timing is unmeasured because static timing on that netlist had not finished. Three earlier runs were stopped, two by the out-of-memory killer while other builds shared the machine. Its generic Yosys size is 1,139,722 cells after the reductions (`make area-itr`, 1,234,117 before). Full-design synthesis (`make synth`), the regenerator (`make synth-regen`) and place and route (`make pnr-<unit>`) have not been run.
- The whole design is well above the 1.5 million cells of the plan (`cgf_itr` maps to about 1.47 million cells, `cgf_buf` to 914,000 and `cgf_syn` to 478,000).
- `cgf_csr` fails setup before placement by 698 ps on the output port of the both-resets net, because the unbuffered net drives the reset pins of every mode flop. Flop-to-flop paths pass. Layout buffering should close it, but no layout run has been made.
- Hold slack before placement is exactly 0 ps on the ring read address of `cgf_enc` and on `rxa_first` into the pace ring of `cgf_buf`, and -2 ps on the record write data of `cgf_rvt` (`make synth-enc`, `make synth-buf`, `make synth-rvt`). Hold repair in layout must cover them.
- The reduced build of `cgf_buf` keeps its full-size frame side (delay ring, pacing and RS corrections), and its received-parity compares are not valid at that size. The reduced `cgf_itr` test has a single info row, so the hidden part of row pass 1 is not exercised there, and it runs with the testbench's solver model only.
- Formal proofs, the coverage target and the bound checkers' SymbiYosys runs are not in place.
- `make ci` takes 124 CPU minutes (`.ci/run` on a clean clone, 30 minutes wall on 8 cores), above the budget of about 100 CPU minutes, so a two-core machine needs about an hour. Before the regenerator and the new monitoring tests joined it took about 89, measured target by target. The largest parts are `test-top` with `test-top-lof` (about 35, most of it one Verilator build), `make mutants` (about 27), `test-regen` (about 21, again mostly its build) and `elab` of the two builds (about 12).
- `rtl/cgf_regen.f` repeats `rtl/cgf_term.f` with the other top, so a new file must be added to both.
