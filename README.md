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

## Release 1.0

Release 1.0 is the terminal build `cgf_term_top` and the regenerator build `cgf_regen_top` with every unit below, the C reference model over DPI, the unit and top testbenches, the coverage, formal and mutant checks of `make ci`, and the synthesis, layout and gate-level targets outside CI. Its measured results were:

- `.ci/run` on a clean clone of 4784fde: lint, 17 test targets (48 terminal and 24 regenerator top tests among them) pass, coverage 1,684 of 1,686 lines and 1,049 of 1,050 branches with every cover point hit, 8 formal targets proved, 30 of 30 mutants killed, in 11.4 minutes wall and 71.2 CPU minutes on 8 cores with one layout run beside it (`.ci/run`).
- Decoding at the threshold BER over 2,000 blocks, every word equal to the model (`make top-2000`, `make top-2000-above`).
- Every unit timed at 320 MHz on ASAP7 before placement (`make synth-<unit>`); 15 units, parts and reduced units routed with setup and hold met at both corners and no router DRC violation (`make pnr-<unit>`).
- Netlists from X leave reset with their control outputs known, and netlists in place of the RTL pass a top test, for the units listed in the table (`make gls-reset-<run>`, `make gls-top`, `make gls-regen`, `make gls-csr`, `make gls-regen_link`).

Since the release, main has the G.709 keystream in place of its reciprocal, a block slot given only 6,000 line words after its last grant with the received parity store sealed from a block's last parity word, port budgets that add up to the period with the unit reset timed from the clock, the bypass request registered at the aligner, two testbench checkers that no longer stop on legal input, and a delay ring whose every word carries its own receive mode and bypass, so that two blocks in a row without a slot each leave with their own. The tables below give the figures of this tree, each with the tree it was measured on, and the known issues say what was not run again.

Its known issues are listed under "Known issues" below. None is known data corruption or a hang inside the operating envelope of the specification. The nearest is outside it: the RS parity of a frame row that a reset or a frame slip cuts short is not sent, because the row itself is cut short. The open items are layouts (`cgf_syn_par`, the reduced `cgf_buf` and the full-size parts `cgf_buf_rs` and `cgf_buf_delay` not routed; `cgf_regen_link`, `cgf_txf` and `cgf_pm` routed only with the earlier SDC; the large units only in parts), and gate-level runs of the units whose netlists do not fit the simulators here.

## What works

| Unit | Function | Own test |
|---|---|---|
| `cgf_enc` | Product encoder, row parity 512 bits a cycle, column remainders with a shadow copy, parity ring | `make test-enc` |
| `cgf_txf` | Transmit framer, client framing with frame-start realignment, FAS, MFAS and the mode announcement, scrambler, error injector, super-FEC or RS parity per frame row | `make test-txf`, `make test-mode` |
| `cgf_rxa` | Frame aligner at all 512 bit offsets, hunt, presync and sync, OOF, LOF, multiframe, descrambler, unpacking, block slots given 6,000 line words after their last grant, 5-of-8 vote on the mode announcement | `make test-rxa`, `make test-mode` |
| `cgf_syn` | Syndrome generator with the two-step handoff and column parity updates | `make test-syn` |
| `cgf_bch` | Sixteen pipelined t=3 solvers in closed form | `make test-bch` |
| `cgf_itr` | Iteration scheduler, 14 half-passes of fixed length, crossing accumulators, flip matrix | `make test-itr` |
| `cgf_rvt` | Dynamic reverting (clean-row snapshot, marks, tentative records, undos, vetoes on rows zero at load), flip bounds | `make test-rvt` |
| `cgf_buf` | Fixed-delay data buffer whose words carry their own mode and bypass, three tiled flip bitmaps, received parity store sealed from each block's last parity word, RS corrections at readout | `make test-buf` |
| `cgf_rs` | 16-way interleaved RS(255,239) encoder and pipelined t=8 decoder | `make test-rs` |
| `cgf_pm` | Corrected ones and zeros over info and parity bits in both FEC modes, block, symbol and codeword counts, BER estimate with SD and SF, PM tick | `make test-pm` |
| `cgf_csr` | APB4 registers, interrupts, line and client loopbacks, sequencing of the two resets | `make test-csr` |
| `cgf_scr_key` | G.709 keystream of a line word, shared by the scrambler and the descrambler | `make test-txf`, `make test-rxa`, `make test-top` (`scr-g709`, `far-sfec`) |
| `cgf_term_top` | Terminal build with line, AXI4-Stream client and APB4 ports, around `cgf_core` | `make test-top`, `make test-top-lof` |
| `cgf_regen_top` | Regenerator build with line and APB4 ports, slaved transmit timing, FEC conversion in both directions, overhead passed through, ODU-AIS while out of frame | `make test-regen` |

`cgf_itr`, `cgf_buf` and `cgf_rvt` also build at the reduced size (`CGF_SMALL`, GF(2^5) and a 16 by 16 array) and pass their own reduced tests (`test-itr-small`, `test-buf-small`, `test-rvt-small`, run by the unit targets above).

The RS corrections of `cgf_buf` are kept by the delay ring position of the word that opens each frame row, so a receive MFAS jump in RS mode leaves every frame row that arrives in frame and in multiframe RS decoded. The store is in `cgf_core`, so the terminal build has the same fix. The jump in RS mode is tested in both builds (`slip-rs` of `test-regen` and of `test-top`).

`make formal` proves at the reduced size, with SymbiYosys, that a solver lane of `cgf_bch` locates every pattern of up to three errors exactly and never names a position beyond its length, the APB4 handshake, reset sequencing and interrupt rule of `cgf_csr`, the frame states of `cgf_rxa` at their frame counts, that `cgf_itr` with `cgf_rvt` drains every half-pass before the next and ends every block exactly `CGF_DECODE_CYCLES` after its handoff or cleanly at a cut, that every stored row and column syndrome of `cgf_itr` equals the loaded syndrome plus the syndrome of every flip sent to the bitmap at each half-pass boundary (by induction, for every cycle), the pacing delay and bitmap port schedule of `cgf_buf`, and that the delay ring of `cgf_buf` never gives a bank a read and a write in one cycle while the line stays within its gearbox envelope, with up to one frame slip per frame (at full size), and that the readout of `cgf_buf` never fetches a flip bitmap while an uncut decode owns it and applies a bitmap only to the block that was decoded into it. The test plan lists each proof with its depth and run time, and every property also runs as SVA in the Verilator tests.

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
| Block latency with every span stretched by 2J (J = 32) | at most 1,536 | 1,267 on every block | `make test-top` (`jitter-stretch`) |
| Far-end restart that re-frames at another phase of a bunched placement | D_RX on every word, latency moved only by the span | D_RX on every word, 1,450 cycles before and 1,331 after | `make test-top` (`restart`) |
| RS codeword miscorrected by the decoder (9 byte errors at distance 8 from another codeword) | corrections, words and counters equal to the model's | equal, 8 wrong symbols corrected and counted as in the model | `make test-top` (`rs-miscorrect`) |
| `INT_STATUS.UNCORR` from super-FEC and from RS blocks, expected interrupts taken from the model | set by an uncorrectable super-FEC block, clear through 304 uncorrectable RS codewords | as expected | `make test-top` (`uncorr-rs`) |
| Receive MFAS jump of three frames (far end drops frames 18 to 20), client words and flags against the regenerator model's receive side | every word equal | all 9,082 equal in super-FEC at 3.76e-3, all 9,107 equal in RS at 2.0e-3 | `make test-top` (`slip-sfec`, `slip-rs`) |
| Per-word receive delay, both FEC modes and across mode changes | CGF_D_RX on every word | 5,816 on every word | `make test-top` |
| Encoder latency, payload word to line word, both FEC modes | constant, at most 64 | 8 | `make test-top`, `make test-txf` |
| RS mode at 2.0e-3 with codewords of 8 and of 9 byte errors, received from a far end that runs RS | counts equal to the model's | 2,037 corrected and 327 uncorrectable codewords, bit-exact words | `make test-top` (`rs-ber`) |
| Words flagged in frame rows 0 to 17 of the first RS block | exactly 1,076 | 1,076 | `make test-top` (`mode-sf-rs`) |
| Corrected-bit counters against the injected errors, super-FEC at 3.76e-3, injector random and mask | equal on every decoded block | equal on every block, ones and zeros | `make test-top` (`pm-random`, `pm-mask`) |
| Corrected-bit counters against the injected errors, RS at 2.0e-3, injector random and mask | equal on every decoded codeword | equal on every RS-decoded frame row with at most 8 byte errors per codeword (206 and 142 rows), the rest equal to the model's corrections | `make test-top` (`pm-rs-random`, `pm-rs-mask`) |
| LOF declared and cleared, its interrupt and `irq` | after `CGF_LOF_FRAMES` frames each way | 24 frames in the CI build, 2,568 in the default build | `make test-top-lof`, `make top-lof-full` |
| Regenerator delay, every transmitted line word, four conversions, mode change, LOF, each reset alone | D_REGEN on every word, words equal to the model's re-encoding | 5,826 on every word, every word equal | `make test-regen` |
| Regenerator frame rows of an RS block that arrive in sync but are not RS decoded, `rst_n` alone in frame 0 and in frame 6 of the first RS block | words equal to the model's, line errors left in those rows | 6 rows (12 to 17) and 14 rows (4 to 17 of the next block), every word equal | `make test-regen` (`reset-rs-first`, `reset-rs-late`) |
| Regenerator receive MFAS jump in RS mode (three frames dropped by the far end, errors at 2.0e-3 on both sides of the jump), every frame row that arrives in frame and in multiframe RS decoded | words equal to the model's | every word equal (13,519 transmitted line words), 1 slip | `make test-regen` (`slip-rs`) |
| Regenerator receive MFAS jump that cuts a block short (one frame dropped in RS and in super-FEC, three frames dropped from frame 6 in super-FEC, errors on both sides of the jump): the short block is not handed to the decoder and cannot cut the decode of an earlier block, and in super-FEC the block after it gets no slot | words equal to the model's, no assertion | every word equal (13,519 transmitted line words in each of the three runs), 1 slip each | `make test-regen` (`slip-rs-short`, `slip-short`, `slip-short-three`) |
| Keystream of the scrambler against G.709 (1 + x + x^3 + x^12 + x^16, all ones at the MFAS byte), first four frames after reset with a request in every cycle | the G.709 sequence, FF FF 4E 91 05 D2 13 1F 77 E7 from the MFAS byte | bytes 7 to 13 of line word 0 FF 4E 91 05 D2 13 20, all 1,020 line words equal to a keystream built in the testbench from the polynomial | `make test-top` (`scr-g709`), `make test-model` |
| Clean far end of the model (G.709 keystream) on `rx_line` | every word as sent | all 5,762 words of blocks 1 to 3 decoded, unflagged and equal to the far end's client words | `make test-top` (`far-sfec`) |
| Far-end restart at another frame phase in mid-frame (22,528 bits later, from MFAS 137), errors at 1e-3 and 3e-3, and four such restarts at 2e-3 | every word, flag and count equal to the model, a block whose slot is not free passed flagged | equal in all 16 variants of the single restart and all 8 seeds of the four restarts, with the checkers on (11,984 and 21,548 words each), of which `far-restart-1`, `far-restart-4`, `far-restart-14` and `four-restarts-1` run in CI | `make test-top`, `make top-far-restart`, `make top-four-restarts` |
| Receive MFAS jump after a whole block (far-end frames 15 to 17 lost at 1.5e-3), `PM_ONES` and `PM_ZEROS` after a tick 1,161 cycles after its word 1911 | the model's split of the block's flips by received value | equal in `jump-pm-2`, `jump-pm-3` and `jump-pm-4` | `make test-top` |
| Two blocks in a row without a slot in RS mode, with `FEC_CTRL.BYPASS` set between their block starts or a receive switch to super-FEC between them | each block leaves with its own mode and bypass, every word and flag equal to the model | every word equal, the block of MFAS 24 RS corrected in all four runs, in the terminal and the regenerator build | `make test-top`, `make test-regen` (`noslot-bypass`, `noslot-mode`), `make test-buf` (`noslot-pair`) |
| Slot rule and sealed parity store in the units | block starts within 6,000 line words of the last grant of their slot get no slot, the rotation waits, a sealed store takes no write | as specified, against the unit references | `make test-rxa` (`slot`), `make test-buf` (`jump`, `noslot`), `make test-syn`, `make test-rs`, `make test-pm` |
| Client word held on `s_axis` from power-up while `LOOP_CTRL.CLIENT` is set, and an APB read in the wait states of a register reset with `pwdata` changing | the run goes on, no slot carries the held word, the read completes in the first cycle out of reset | as expected | `make test-top` (`client-loop-switch`), `make test-csr` |
| Line and branch coverage of the shipped RTL, merged over the CI test runs, every exclusion with its reason | 90% of lines and of branches, per unit and for the whole design | every unit at 98.1% or above, whole design 99.9% of lines and 99.9% of branches (Verilator points on procedural blocks and branch arms, `make -j2 coverage` on this tree) | `make coverage` (in `make ci`) |
| Cover points of the test plan | every one hit, or listed with its reason | every one hit, none listed (`C11_col153_row1` and `C12_full_group` once each, in `test-itr` and `test-rvt`) | `make coverage` |
| Decode cut by the readout after a pause of the receive line, in row pass 1 and in a later half-pass | received words out, every word flagged, latency shorter by exactly the pause | as expected, block latency 958 cycles after a pause of one 374-cycle gearbox period | `make test-top` (`decode-cut`, `decode-cut-late`) |
| SymbiYosys proofs at the reduced size (`cgf_bch` lane, `cgf_csr`, `cgf_rxa`, `cgf_itr` with `cgf_rvt`, the `cgf_itr` syndrome invariant, `cgf_buf` pacing and bitmaps, `cgf_buf` delay ring with its gearbox envelope, `cgf_buf` bitmap ownership) | every task proved | all 15 tasks proved, 209 CPU seconds for `make formal` in the 6-core CI run of b2dea83 | `make formal` |
| Generic cells of `cgf_syn` and `cgf_buf` (Yosys, no ABC) | | 475,876 to 269,135, and 675,855 to 617,526 | `make area-syn`, `make area-buf` |
| Mutants killed (31 drawn, M14's line since removed, one-line RTL faults on copies) | all | 30 of 30 | `make mutants` |
| `cgf_csr` netlist in Icarus from X beside the RTL, 1,000 random APB transfers and the three resets | every output known from reset on and equal to the RTL | equal, on the netlists of `make synth-csr` and `make pnr-csr` (the current testbench on the netlist of `make synth-csr` and on a routed one), and again on the netlist of `make synth-csr` of af7a27c and of f705aea (3,096 cycles, 3,093 compares of 627 output bits) | `make gls-csr` |
| Routed `cgf_regen_link` netlist in Icarus from X beside the RTL, with the macro model for its pace ring, random inputs over two pace delays and a reset | every output known from reset on and equal to the RTL | equal on the routed netlist of `make pnr-regen_link` of f705aea with the current SDC (14,649 cycles, 14,646 compares of 524 output bits), and earlier on the netlists of `make pnr-regen_link` and of `make synth-regen_link` of cd5a0f5 | `make gls-regen_link` |
| One top-level test with a unit's netlist of `make synth-<unit>` in place of its RTL, the rest in RTL, from random flop state (Verilator) | the synthesized netlist passes one top-level test | `cgf_csr` and `cgf_rxa` pass `ber-threshold` (3 blocks at 3.76e-3), `cgf_pm` passes `pm-random`, and `cgf_regen_link` passes `conv-sf-sf` in the regenerator testbench, on the netlists of af7a27c and cd5a0f5. Not run again on this tree. The builds of `cgf_syn` and `cgf_bch` were stopped for memory on a shared machine | `make gls-top`, `make gls-regen` |
| Synthesized netlists from X in Icarus, inputs at 0, resets held 5 cycles | every control output known on the 200 cycles after release | known in the netlists of the current RTL of `cgf_csr`, `cgf_bch` and `cgf_regen_link` (f705aea), `cgf_pm` (b0cad8e), `cgf_txf` (0470b6b with the G.709 taps), `cgf_rxa` (36abc7e), and the parts `cgf_buf_rs` (the netlist of the synthesis step of `make pnr-buf_rs`) and `cgf_buf_delay` (`make synth-buf_delay`) of `cgf_buf` (e1cead7). `cgf_syn` and the terminal top did not compile in two attempts each in earlier runs, and the rest were not run | `make gls-reset-<run>` |
| `.ci/run` on a clean clone with an empty HOME and a cold compiler cache, package installs included | about 100 CPU minutes and 30 minutes wall on 8 cores, within 70 minutes on 2 cores | 78.3 CPU minutes and 16.7 minutes wall on 6 cores (`taskset -c 2-7`) on 9139823, beside a layout run with four threads and `make synth-buf`, with 17 test targets (60 terminal and 27 regenerator top tests among them), coverage 1,696 of 1,698 lines and 1,059 of 1,060 branches, 8 formal targets and 30 of 30 mutants killed. Earlier, 70.8 CPU minutes and 12.4 minutes wall on 6 cores (`taskset -c 0-5`) on 27876b3, beside two layout runs. Before that, 72.0 CPU minutes and 12.6 minutes wall on 6 cores (`taskset -c 0-5`), 71.0 CPU minutes and 35.8 minutes wall on 2 cores (`taskset -c 6,7`), both on the tree of b2dea83, the two side by side and the 2-core run with the threshold runs on the other cores for its last 20 minutes. The same run spread by 10 to 30% with the machine's load in earlier measurements (test plan, "CI time") | `.ci/run` |

`make top-2000` and `make top-2000-above` have not been run since the G.709 taps and the slot rule. `make top-2000` was run on the RTL of b2dea83 in six parts of 334 and 330 seeded blocks side by side (`TOP_LONG_BASE` 0, 334, 668, 1002, 1336 and 1670), 71 CPU minutes and 11.8 minutes wall in all. Every part passed, and the info-bit flips of the six parts add up to 7,360,694 in the RTL and in the model, as in the earlier runs. `make top-2000-above` compares every block at 3.9e-3 with the model, failures included. It was run on the same RTL on all 2,000 blocks in eight parts of 250 side by side (8.8 minutes wall, 69 CPU minutes): every part passed, with every word, flag, residual and info-bit flip count equal to the model's, 49 blocks flagged with 8,998 residual bits in both, 7,632,185 info-bit flips in both, and a block latency of 1,337 on every block.

Unit timing at 320 MHz (3,125 ps) on ASAP7 at the slow corner, on the netlist before placement, is measured by `make synth-<unit>`, and after layout by `make pnr-<unit>`. Both are tabulated in `doc/implementation.rst`. The worst setup slack covers paths from flops, macros and input ports into flops, macros and output ports, and the flop-to-flop figure is given where it was measured. `cgf_itr` does not fit the machine as one flat run, so it is synthesized in three parts. The port budgets of `syn/cgf.sdc` add up to the period: a unit has 625 ps to its output pins and 1,875 ps from its input pins, 625 ps are left for the wires and glue between them, and the few paths that cross a unit within the cycle have their own split (`doc/implementation.rst`, "Constraints"). The rows marked "earlier SDC" were timed with the budgets before that split (625 ps on either side), which let an output reach its pin as late as 2,500 ps, so their port figures do not hold under the current budgets. Before placement the reset nets are unbuffered and a port straight into a macro pin has no hold margin (-25 ps against the 25 ps minimum input delay), and the layout repairs both.

| Unit | Cells | Worst setup slack | Tree | Synthesis target |
|---|---|---|---|---|
| `cgf_enc` | 441,416 | +313 ps (parity ring read row to the output `enc_par_data`), +2,017 ps flop to flop, hold -25.0 ps (`txf_par_index` into a parity ring macro address) | b0cad8e | `make synth-enc` |
| `cgf_txf` | 34,190 | +84 ps (`s_axis_tvalid` to `s_axis_tready`, 541 ps of the 625 ps of a path across the unit), +2,039 ps flop to flop, hold +13.5 ps | 0470b6b with the G.709 taps of ad74adf | `make synth-txf` |
| `cgf_rxa` | 54,901 | +116 ps (`rxa_info_index` to the output `rxa_info_prev_rs`, 10 levels), +1,911 ps flop to flop, hold +13.5 ps | 36abc7e | `make synth-rxa` |
| `cgf_syn` | 357,802 | +1,983 ps, +2,135 ps flop to flop, earlier SDC, before the slot rule | d90c718 | `make synth-syn` |
| `cgf_bch` | 327,695 | +508 ps (solver output flop to `bch_out_fail`), +2,446 ps flop to flop, hold +13.5 ps | f705aea | `make synth-bch` |
| `cgf_buf` | 977,226 | +225 ps (`itr_flip_map` to a bitmap mask flop, 13 levels), +1,015 ps flop to flop, hold -25.0 ps (`rxa_first` into the pace ring write data) | e1cead7 | `make synth-buf` |
| `cgf_itr` own logic, `cgf_itr_state` and `cgf_itr_flip` as black boxes | 279,612, about 171,000 of them logic | +1,533 ps, +2,452 ps flop to flop, earlier SDC | 2f5af1d | `make synth-itr-own` |
| `cgf_itr_state` | 660,190 | +527 ps (`itr_nonzero_q` to its output), +2,378 ps flop to flop, hold +17.1 ps | b0cad8e | `make synth-itr_state` |
| `cgf_itr_flip` | 594,623 | +2,041 ps, +2,578 ps flop to flop, earlier SDC | 8084fb6 | `make synth-itr_flip` |
| `cgf_rvt` | 296,187 | +111 ps (`itr_flip_group` to `rvt_flip_map`, 514 ps of the 625 ps of a path across the unit), +2,309 ps flop to flop, hold -25.0 ps (`itr_pre_group` into a record macro address) | netlist of f705aea, timed with the SDC of b0cad8e (`make sta-rvt`) | `make synth-rvt` |
| `cgf_rs` | 391,957 | +874 ps, +1,487 ps flop to flop, earlier SDC, before the slot rule | c2391d4 | `make synth-rs` |
| `cgf_pm` | 30,892 | +511 ps (`pm_sf` to its output), +1,685 ps flop to flop, hold +13.5 ps | b0cad8e | `make synth-pm` |
| `cgf_csr` | 7,737 | -2,573 ps (the both-resets net to its port, unbuffered), +2,515 ps flop to flop, hold +6.1 ps | f705aea | `make synth-csr` |
| `cgf_regen_link` | 3,735 | +522 ps (`rgn_mfas` to its output), +2,671 ps flop to flop, hold -25.0 ps (`core_rx_valid` into the pace ring write data) | f705aea | `make synth-regen_link` |
| `cgf_term_top` with its units as black boxes | 119,055, about 10,000 of them glue | +1,417 ps, hold +45.4 ps, earlier SDC | 85e9515 | `make synth` |
| `cgf_regen_top` with its units as black boxes (`cgf_regen_link` synthesized with it) | 111,851 | +583 ps (`csr_dp_run` of `cgf_csr` to `rx_line_valid` of `cgf_rxa`, one gate of glue), +2,678 ps flop to flop, hold -6.9 ps (`rx_line_valid` into the pace ring write data) | netlist of 36abc7e, timed with the SDC of f4ffdce (`make sta-regen`) | `make synth-regen` |

The RTL of `cgf_buf` is that of e1cead7. The RTL of `cgf_csr`, `cgf_bch`, `cgf_rvt`, `cgf_regen_link`, `cgf_itr_state`, `cgf_pm` and `cgf_enc` is the same on this tree as on the trees of their rows, apart from comments. `make synth-syn`, `make synth-rs` and `make synth` were started on 36abc7e and stopped, first by the out-of-memory killer beside three layouts and then to leave the memory to the layouts, so `cgf_syn` and `cgf_rs`, whose RTL the slot rule changed, have not been synthesized on their current RTL, and `cgf_itr_flip`, the own logic of `cgf_itr` and the terminal top have not been timed with the current budgets.

Layout runs the stock ORFS flow to a routed block at both corners (`make pnr-<unit>`). The target for every unit is setup, hold, recovery and removal slack of at least 0 ps at the slow and the fast corner, with every net routed and no router DRC violation. `syn/config.mk` repairs hold to a 20 ps margin, because the extracted routes move hold by up to about 14 ps against the estimates the repair works on. The datapath reset `rst_n` of every unit but `cgf_csr` comes from the reset flop of `cgf_csr_rst` and is timed like a data input, so the recovery and removal checks of the clears against it are part of these figures. The setup and hold columns are the worst over every check, recovery and removal included.

| Unit | Cells | Setup WNS, slow corner | Hold WNS, fast corner | Recovery, removal (slow, fast) | Router DRC | Tree | Command |
|---|---|---|---|---|---|---|---|
| `cgf_csr` | 10,580 | +1.5 ps (`paddr` to `prdata`, a path across the unit) | +24.7 ps | +2,361 ps, +39.0 ps | 0 | b0cad8e | `make pnr-csr` |
| `cgf_regen_link` (one `fakeregfile_128x64`) | 6,116 | +473 ps | +3.5 ps (pace ring write data into the macro) | +1,680 ps, +29.9 ps | 0 | f705aea | `make pnr-regen_link` |
| `cgf_rs_kes` | 6,245 | +407 ps | +35.9 ps | no clears | 0 | f705aea | `make pnr-rs_kes` |
| `cgf_rs_chien` | 8,460 | +107 ps (count to the output `rs_cw_zeros`) | +30.9 ps | no clears | 0 | f705aea | `make pnr-rs_chien` |
| `cgf_itr` at the reduced size | 12,739 | +374 ps | +20.8 ps | +1,695 ps, +21.7 ps | 0 | f705aea | `make pnr-itr-small` |
| `cgf_rxa_mode` (part of `cgf_rxa`) | 1,249 | +2.4 ps (`rxa_info_index` to `mode_tag_rs`, the 375 ps of the part) | +21.2 ps | +1,774 ps, +22.5 ps | 0 | b0cad8e | `make pnr-rxa_mode` |
| `cgf_rvt` at the reduced size (records in flops, no macro) | 5,921 | +468 ps | +22.3 ps (`itr_flip_map` to `rvt_flip_map`) | +1,539 ps, +29.0 ps | 0 | b0cad8e | `make pnr-rvt-small` |
| `cgf_enc_row` (part of `cgf_enc`) | 13,860 | +490 ps | +27.0 ps | +1,779 ps, +30.0 ps | 0 | f705aea | `make pnr-enc_row` |
| `cgf_txf` | 37,759 | +71.5 ps (`rst_n` to `s_axis_tready`, a path across the unit) | +22.2 ps | +1,570 ps, +29.3 ps | 0 | 0470b6b with the G.709 taps of ad74adf | `make pnr-txf` |

Misses of this tree, each with the figures of its last full routed run, which used the SDC before the current port budgets and the timed unit reset:

| Unit | Cells | Setup WNS | Hold WNS | Router DRC | What happened with the current SDC |
|---|---|---|---|---|---|
| `cgf_rxa_unpack` (part of `cgf_rxa`, descrambler and slot rule) | 36,420 | +576 ps | +46.1 ps | 0 | Run on 757040d with the slot rule of 4c6b1a9 and stopped in the router's first optimization pass (10.7 GB) to leave memory to the CI run of this tree. After global routing, 34,547 cells, +104 ps setup and +27.4 ps hold (removal). |
| `cgf_rxa_fas` (part of `cgf_rxa`) | 21,035 | +1,419 ps | +18.3 ps | 0 | Stopped in the router to leave memory to `pnr-txf` and `pnr-rxa_unpack`. After global routing +359 ps setup and +31.0 ps hold. |
| `cgf_syn_cpar` (part of `cgf_syn`) | 15,503 | +1,074 ps | +46.4 ps | 0 | Killed by the out-of-memory killer in the router, and its second run stopped there for memory. After global routing +414 ps setup and +23.9 ps hold. |
| `cgf_syn_irow` (part of `cgf_syn`) | 18,788 | +859 ps | +45.7 ps | 0 | Killed by the out-of-memory killer in the router. After global routing +97 ps setup and +29.1 ps hold. |
| One `cgf_bch` solver lane (`cgf_bch_solver`) | 19,775 | +1,845 ps | +25.5 ps | 0 | Not run. |
| `cgf_pm` | 40,055 | +1,225 ps | +28.8 ps | 0 | Not run (11.3 GB in the router in its last run). |

`cgf_buf`, whose delay ring and RS readout now carry the mode and bypass of every word, has no layout (see the known issues on `make pnr-buf-small`). Its two changed parts were run on their own at full size on e1cead7, and both miss. `make pnr-buf_rs` (52,671 cells, 33 record macros) met timing after global routing, +216 ps setup at the slow corner and +20.0 ps hold at the fast one, and its detailed router ran out of memory twice, at the 14 GB limit with four threads (13.7 GB peak) and at 20 GB with two threads (16.0 GB at a fifth of its first pass, stopped). `make pnr-buf_delay` (5,433 cells, the 42 macros of the delay ring) stopped twice in the hold repair after the clock tree, out of hold buffers, at -3,810 ps hold into a macro write enable with the stock clock tree and at -927 ps into a macro's write data with the macro clock pins clustered in pairs (`syn/config.mk`). `doc/implementation.rst` ("Reduced buffer") has the figures.

The runs of this tree went up to four side by side with three threads each, beside synthesis and test builds, on a machine with 23 GB, and three routers were killed by the out-of-memory killer (that of `cgf_enc_row` was run again to the end), so the rest were stopped or not started. After global routing the figures are the estimates that the repair works on, not routed results. `make pnr` runs, one after the other, `pnr-csr`, `pnr-regen_link`, `pnr-rs_kes`, `pnr-rs_chien`, `pnr-rvt-small`, `pnr-itr-small`, `pnr-bch_solver`, `pnr-pm` and `pnr-txf`, then the parts `pnr-rxa_mode`, `pnr-rxa_fas`, `pnr-rxa_unpack`, `pnr-syn_cpar`, `pnr-syn_irow` and `pnr-enc_row` (1,249 to 38,901 cells), and fails at the end if any of them failed. It has not been run in one go on this tree. It does not lay out `cgf_syn_par` (43,165 cells: `make pnr-syn_par` stopped in the router at the 14 GB limit, 13.6 GB peak, on 4784fde), the reduced `cgf_buf` (`make pnr-buf-small` misses after its runs, see the known issues), `cgf_syn_rows` (172,467 cells), `cgf_syn_col` (114,889), `cgf_enc_col` (374,828), the own logic of `cgf_syn` and `cgf_enc` (not modules of their own), or the full-size `cgf_buf`, `cgf_itr`, `cgf_rvt`, `cgf_bch` and `cgf_rs`, because each is above the roughly 45,000 cells that the router gets through in 14 GB.

## Running

The test command is `make ci`, which runs `lint`, `test` with its coverage report (`make coverage`), `elab` and `formal`, and then `mutants`. `lint` includes a Verible format check of every RTL module and include file. `.ci/run` installs ccache and the Python packages the checks import (numpy, galois, reedsolo) into `build/venv` and calls it with one make job per core, at most eight. The Verilator C++ compiles go through ccache when it is installed. Each mutant copy starts from the tree's built unit testbenches, so make rebuilds only the testbenches that include the mutated file, ccache serves the objects the one-line change leaves alone, and the testbench stops at its first failed check (`+first_fail`). The test builds are the coverage builds. Each instruments only the RTL that it is responsible for (`dv/coverage/*.vlt`), every run writes its own coverage file, and `make coverage` merges them and checks the figures and the cover points (see the test plan, section "Coverage"). `COVERAGE=0` gives plain builds. Verilator, slang, Verible, Yosys and SymbiYosys must be on the path. A top or regenerator test that fails on the RTL today is listed below and in `TOP_KNOWN_FAIL` or `REGEN_KNOWN_FAIL`. It runs with the others and its result is printed, but it does not fail CI. `make threshold`, `make revert-table`, `make dead-4x4`, `make bound-check`, `make top-2000`, `make top-2000-above`, `make top-far-restart`, `make top-four-restarts`, `make top-lof-full`, `make area-itr`, `make area-syn`, `make area-buf`, `make synth-<unit>`, `make synth`, `make synth-regen`, `make pnr-<unit>`, `make cts-classes-<unit>-small`, `make gls-csr`, `make gls-regen_link`, `make gls-reset-<run>`, `make gls-top`, `make gls-top-<unit>`, `make gls-top-rtl`, `make gls-regen` and `make pnr` run outside CI.

## Known issues

- Reverting beats plain decoding at seven iterations (`make revert-table`), but not plain decoding at ten iterations. The reference letter's claim that seven iterations with reverting beat ten without is not reproduced.
- The RTL threshold target stays 3.76e-3, the figure recorded before any RTL. The model with reverting reaches 3.79e-3. With reverting on, block 1707 fails at 3.72e-3 in the model, below the recorded figure, as it also does without reverting.
- The dead-pattern flag is not applied to the flips of column pass 7, because no row pass follows it. Pattern 144 at 3.76e-3 is flagged although it decodes correctly (`make dead-4x4`). The area of the flag alone in `cgf_rvt` (about 7,000 flops) is not measured (the whole unit with the flag meets timing before placement, `make synth-rvt`), and the reference decoder of `cgf_model_test` does not implement the flag independently.
- The terminal tests with a dropped frame (`slip-rs`, `slip-sfec`) compare `m_axis_tuser[2]` with the model only on words where out of frame and out of sync agree, so the flag of the frame that is in frame but out of multiframe after the jump is not compared there.
- A block start gets no slot whenever the slot it asks for was given less than 6,000 line words before, also where the real margin would allow less. After the far end drops one frame in frame 2 of a block, the next block starts 5,865 line words after the last grant of its slot and is passed flagged although 5,672 would be enough. In `slip-short` and `slip-short-three` of `test-regen` the block after the short one starts 5,865 and 5,355 line words after its slot's last grant, and the design and the model pass it flagged and uncorrected.
- The far-end restart tests of `test-top` (`far-restart-<seed>`, `four-restarts-<seed>`) do not reproduce the bitmap clash of the filed restart on the RTL before the slot rule. In this testbench the slot that the first new block asks for was last held by the acquisition block, which is never decoded, so that RTL fails them on the slot rule itself and on parity counts only, and no checker fires there. The regenerator's `far-restart` runs at a frame phase of 30,100 bits instead of the filed 22,528, because its stream check frames `tx_line` by FAS alone and would take the new far end's FAS, carried on in the old frames, for a frame start.
- The reuse assertions of `cgf_buf_chk` (`a_reuse_store`, `a_reuse_bitmap`, `a_reuse_record`) hold inside the gearbox envelope only, and outside it the next block given a slot can still spoil the parity counts of the block before. `formal-bufmap` takes receive words of every slot tag, 3 included, but the parity store and its seal are outside that proof and are checked in simulation only.
- The RS encoder's parity for a frame row cut by a reset is wrong. It relies on the framer starting at a frame after the reset. The same holds for the one frame row that a transmit slip of the regenerator cuts short. The encoder also relies on every info word that is not a frame start following the one before it in index order, because it registers the window flags of the next index.
- The decoder of `cgf_rs` needs frame rows at least 41 cycles apart. The gearbox envelope gives 63, and the bound checker asserts it, but the RTL does not enforce it.
- A frame row whose RS readout is cut (outside the gearbox envelope only) loses its counts.
- With `fec_follow` the far end needs its own five frames to re-lock after a receive MFAS jump, so it loses one block more than we do.
- With the G.709 keystream an all-ones line descrambles byte 13 to 0xE0, a reserved mode, so the check of `ais-follow` (`make test-regen`) that no block on `tx_line` votes for RS no longer tells a received byte passed on in AIS from the 0xFF that the specification asks for. Its check that every AIS byte 13 is 0xFF still does. No test sends an all-zeros dead input, which reads 0x1F (super-FEC, d = 31) and would vote. The keystream is checked against the first ten bytes of G.709 and its polynomial, and no test runs against a G.709 implementation other than the C model.
- The layouts of `cgf_rxa_unpack` (descrambler and slot rule), `cgf_rxa_fas`, `cgf_syn_cpar` and `cgf_syn_irow` were stopped or killed in the router with the current SDC, and the `cgf_bch` solver lane and `cgf_pm` were not run with it (see the misses below the layout table). Their routed figures are from the SDC before the split port budgets and the timed unit reset, and from `cgf_rxa_unpack` before the G.709 taps and the slot rule. `cgf_syn` and `cgf_rs`, whose RTL the slot rule changed, have not been synthesized on their current RTL, and `cgf_itr_flip`, the own logic of `cgf_itr` and the terminal top have not been timed with the current budgets.
- The CI build of the terminal testbench shortens loss of frame to 24 frames through the top's `CGF_LOF_FRAMES` parameter. The default of 2,568 frames is run only by `make top-lof-full`, outside CI.
- With the per-word jitter draw, the bunched placements put far more words at -J than at +J (10,866 against 29 on the receive side in `jitter-stretch`).
- The syndrome invariant of the scheduler is proved only at the reduced size (`formal-itrsyn`, GF(2^5) and 16 by 16, by k-induction at depth 2, so for every block and every cycle rather than to a bounded depth). At full size it is checked by the SVA `a_syn_inv` of `cgf_itr_chk` and against the C model in `test-itr`. The proof takes the bitmap as `cgf_itr` sends it, before the bounds check of `cgf_rvt`, and free solver results rather than `cgf_bch`. At about 145 CPU seconds it is the slowest proof and adds to the CI time. The bitmap ownership proof (`formal-bufmap`) takes the bank exclusion, the ring trail and the decode timing of the specification as assumptions (the first two are what `formal-bufring` proves inside the gearbox envelope), so it holds inside the envelope only, and it covers the readout's row fetches but not the parity count fetches, which only `a_par_count_done` watches. It adds about 78 CPU seconds to `make formal`. `formal-bch` covers one solver lane at GF(2^5), with `locate` and `explain` bounded at depth 10, and `formal-rxa` cuts the FAS compare (hunt hit and wrong-bit count are free inputs).
- The delay ring's bank exclusion is proved (`formal-bufring`) for a line within its gearbox envelope with up to one frame slip per frame, and with the bound of four open words of `cgf_rxa` taken as given (`a_open_range` checks it in simulation). The slips enter the proof as a bound on how far a slip can move the start count (four starts, counted on the frame layout by `ring_slip.py`), not through the framer itself. A line that stops and restarts within the delay, which is outside the gearbox envelope, is not covered. A pause of whole gearbox periods lowers the trail by 239 words a period, so seven periods can bring it below one bank (2,048 words), as they could with the earlier 1,912-word banks at the lowest trail of the envelope. `decode-cut` pauses four periods and went down to 2,750 words. The ring part reads the pacing delay from `formal-buf` rather than proving it again.
- After a cut, `cgf_rvt` can write one stale record and raise one stale veto. Both are harmless, because every record is rewritten before it is read and the veto is ignored without a valid, and `formal-itr` exempts that cycle.
- The `cgf_csr` proof assumes that the address, direction, write data and strobes hold from the setup phase to the end of every transfer, reads included, so `formal-csr` does not cover a read whose `pwdata` moves. `test-csr` runs one such read, and `cgf_csr_chk` holds `pwdata` in writes only. No checker looks at `pprot`.
- `cgf_itr` is timed only in three parts (`make synth-itr-own`, `make synth-itr_state`, `make synth-itr_flip`), because a flat `make synth-itr` was stopped by the out-of-memory killer (42 minutes, 4.2 GB) on a machine shared with other builds. A path that crosses from the scheduler into its state or flip module is therefore timed only against the port budgets at the module pins, and `cgf_itr_flip` and the own logic only with the earlier budgets. Its generic Yosys size is 1,139,722 cells (`make area-itr`).
- The whole design is well above the 1.5 million cells of the plan: `cgf_itr` maps to about 1.43 million cells in its three parts, `cgf_buf` to 977,226 and `cgf_syn` to 357,802 (478,000 before the area rework), with `make synth-<unit>`. `cgf_buf` has gained logic and macros since its run before the rework, so its saving is known in generic cells only (`make area-buf`).
- The record read port of `cgf_buf_rs` has not been routed since it was moved onto flops: `make pnr-buf_rs` of e1cead7 met timing after global routing and ran out of memory in the detailed router twice (above). In the reduced layout (`make pnr-buf-small`, of the store before the records were keyed by ring position) the buffer tree of the read enable across the 33 record macros took about 1.0 ns, and the path from the RS frame row `buf_rs_frow_s4` through that enable missed setup by 208 ps at the slow corner before the clock tree. The fetch decision and the fresh mark lookup now end in flops, and the read enable and address of the macros come straight from flops one cycle later. `make synth-buf` of ceea4bf gave +970 ps worst setup before placement, on the record write side (it was +709 ps on the read enable path), and that of e1cead7 gives +1,015 ps flop to flop. On the ceea4bf netlist the decision path has +2,017 ps and the enable flop into the macros +1,926 ps, of which one unbuffered INVx1 into the 33 macro pins takes 1,072 ps. A third `make pnr-buf-small` (b209dc8, 74,539 instances, port delays from the unit's own tree) was stopped after 76 minutes in global placement on a machine at a load of 17 to 25, and a fourth (4784fde) stopped in detailed placement (DPL-0036, cells it could not legalize, after 52 minutes). The record read port on flops and the new port delays have therefore not been through layout, and `make pnr` leaves `pnr-buf-small` out.
- `make pnr-buf-small` (72,306 cells and 83 macros, because the reduced build keeps its full-size delay ring) misses. In its second run, with the macro clock pins clustered in pairs (`syn/config.mk`) and the earlier SDC, setup came to +1.6 ps after repair and hold stopped at -952 ps after 25,986 buffers, on the port `rs_rec_ent_value[534]` into the write data of a record macro, because the block's own clock tree (about 1.0 ns at the fast corner) was far above the 200 ps that the earlier SDC took for the launching tree. `syn/cgf.sdc` now measures the port delays from the clock at one of the unit's own flops; the two runs with it did not get past placement (above). `make pnr-rxa` (56,868 cells) ran out of its 14 GB in the router twice, so `cgf_rxa` is laid out in parts, all three routed with timing met. `make pnr-syn_par` (43,165 cells) stopped in the router at the 14 GB limit (13.6 GB peak, 4784fde), so the parity stream of `cgf_syn` has no layout. `cgf_syn_rows` (172,467), `cgf_syn_col` (114,889) and `cgf_enc_col` (374,828) do not fit. The `cgf_bch` solver lane needed its own larger core (30% utilization, placement density 0.4) to get through the router. `make synth` and `make synth-regen` time only the glue of the tops, with their units as black boxes. The whole flat design (about 4.5 million cells) is not synthesized on these machines.
- The hold margin of 20 ps is set from one unit. In `cgf_regen_link` the extracted routes took about 16 ps off the repaired hold of the pace ring write data, which leaves +3.5 ps with the current SDC (+6.2 ps with the earlier one). A unit whose routes move hold further can still miss it.
- Before placement a port straight into a macro pin has -25.0 ps of hold against the 25 ps minimum input delay (`txf_par_index` into the parity ring read address of `cgf_enc`, `itr_pre_group` into a record macro address of `cgf_rvt`, `core_rx_valid` into the pace ring write data of `cgf_regen_link`, `rxa_first` into the pace ring write data of `cgf_buf`), and -6.9 ps through one buffer in the regenerator top, so the hold repair after the clock tree has to cover them. It does in `cgf_regen_link` (+3.5 ps, `make pnr-regen_link`). The reduced `cgf_rvt` that is laid out keeps its records in flops, so the record macro path has not been through layout.
- The two load flags of the column step in `cgf_syn` drive 15,360 gates between them, so layout must buffer them.
- The reduced build of `cgf_buf` keeps its full-size frame side (delay ring, pacing and RS corrections), and its received-parity compares are not valid at that size. The reduced `cgf_itr` test has a single info row, so row pass 1 has no hidden part at that size (the full `test-itr` runs it).
- Two paths across a unit meet their share of the port budgets with no margin after layout: `paddr` to `prdata` of `cgf_csr` by 1.5 ps of its 625 ps, and `rxa_info_index` to `mode_tag_rs` of `cgf_rxa_mode` by 2.4 ps of its 375 ps. The split of the paths across `cgf_txf`, `cgf_csr`, `cgf_rvt` and between the parts of `cgf_rxa` is a set of exceptions in `syn/cgf.sdc`, each with its reason, and the units on both sides of each were timed against it only as far as the tables say.
- The reset check from X (`make gls-reset-<run>`) has passed on the netlists of the current RTL of `cgf_csr`, `cgf_bch`, `cgf_regen_link` (f705aea), `cgf_pm` (b0cad8e), `cgf_txf` (0470b6b with the G.709 taps), `cgf_rxa` (36abc7e), and the parts `cgf_buf_rs` and `cgf_buf_delay` of `cgf_buf` (e1cead7), and on no other. Icarus did not compile `cgf_syn` (62,744 port bits) or the terminal top (215,632 port bits) in two attempts each in earlier runs. The regenerator top, `cgf_rs`, `cgf_rvt`, the whole `cgf_buf` and the parts of `cgf_itr` have not been run. The data outputs of the two `cgf_buf` parts are unknown after release until words pass, as their valids allow (`scripts/gls_reset_ports.py` lists them). `cgf_enc` and `cgf_itr_flip` have data outputs only. The inputs are held at 0, so an unknown that reaches a control output only with traffic is not found.
- The gate-level top tests (`make gls-top`, `make gls-regen`) were not run again on the netlists of this tree, so they cover the netlists of `cgf_csr`, `cgf_pm`, `cgf_rxa` and `cgf_regen_link` of earlier trees only (af7a27c and cd5a0f5), before the G.709 taps, the slot rule and the registered bypass request of `cgf_rxa`. The Verilator builds of `cgf_syn` (357,802 cells) and `cgf_bch` (327,695) were stopped when the shared machine ran short of memory, twice for `cgf_syn` and once for `cgf_bch`, and the other units have no netlist of the current RTL. The builds use flop models of our own (`dv/syn/gls_top_cells.v`), because Verilator 5.052 runs the platform's flop tables differently from Icarus, so a netlist with another flop type does not build. Verilator is 2-state, so these runs start from random values rather than X.
- `make pnr` as a whole has not been run in one go: its layouts were run one by one, up to four side by side, and on this tree only the rows of the layout table were routed to the end (above).
