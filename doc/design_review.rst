Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and saw only the requirements and the plan. They worked concrete cases through it and recomputed its budgets. A second review of the plan, with the same rules, found R1 to R6. A review of the reverting rules, with the same rules, found RV1 to RV4. Every finding below has a fix in the specification. RG1 to RG3 come from a review of the regenerator with the same rules. F1 to F3, F5 and F6 were found after the design by a proof and by tests, and their fixes changed the buffer, the handoff rule and the slot rule of the aligner. F4 was found by reading the scrambler against G.709, and its fix changed the keystream. F7 was found after the design in a filed top-level case, and its fix changed the delay ring and the RS readout of the buffer. They had no separate review. TB1 and TB2 were found in the bound checkers of the testbench, which stopped runs on legal input, and their fixes changed only the checkers. The last column names the make target and run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 31 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Block b's information ends in line word 2035 and block b+1's starts in line word 2040. A single handoff at frame row 32, FEC lane 7 (line word 2101) lets the first words of block b+1 overwrite b's column syndromes and rows 0 to 30, on every block.
     - critical
     - Handoff in two steps: information columns and rows 0 to 886 at the end of b's information, rows 887 to 985 and columns 993 to 1022 after the last row parity bit (FEC lane 7, not lane 6). A third strobe loads the parity rows at the last input word.
     - test-syn (consecutive blocks overlapping each other's handoffs, every syndrome at A, B and C), test-top (ber-threshold, ber-above)
   * - DR2
     - With the gap placement redrawn every period, block spans differ by up to 238 cycles (4,366 and 4,604, for example). No D_RX gives the long block its decode budget and still meets 1,536 cycles on the short one, and block latencies differ.
     - critical
     - The gearbox envelope is pinned: one placement per run, repeated every period, and jitter of at most J per word. The half-pass budget went from 96 to 88 cycles.
     - test-top (clean-spread, clean-short, clean-long, clean-random, jitter: block latency identical within each run)
   * - DR3
     - A far-end restart re-frames at another phase of a bunched gap pattern. The arrival span changes by up to 119 cycles, and the block latency with it.
     - critical
     - None to the per-word delay, which the regenerator's constant end-to-end delay needs. Loss of frame from errors keeps the framing phase. The specification states that only a change of framing against the gearbox period moves the span and that the per-word delay never moves.
     - test-top restart (re-framing at another phase of the bunched placement: D_RX on every word, block latency 1,450 cycles before and 1,331 after, as the spans give), test-top jitter-stretch (every span stretched by 2J)
   * - DR4
     - In line loopback the receiver reaches a block boundary up to about 64 cycles after the transmitter. A mode write in that window switches the receiver one block early. It super-FEC decodes an RS block, where a random syndrome decodes with a probability of about 0.17, and miscorrects about 164 rows of clean data.
     - critical
     - Mode changes commit at a given block on each side, and a register reset keeps the active mode. The block number was later replaced by the in-band announcement (R3), and the reset rule by R2.
     - test-top mode-sf-rs, mode-rs-sf and lead-62 (both ends switch on the announced block), test-top mode-preset (a register reset during the announcement leaves the switch in place)
   * - DR5
     - The client misses info slot 100 and zeros are sent there. Client word 238 then lands in slot 0 of the next frame, and every later frame is off by one info word.
     - critical
     - The client word marked as frame start always goes to info slot 0. Unmarked words offered before it are discarded and counted, so the client is realigned within one frame.
     - test-txf (underrun, early and late frame start, realignment within one frame)
   * - DR6
     - A reset during block X's readout leaves X's flips in its bitmap. The next block in that slot decodes cleanly, yet its readout applies X's flips without a flag. Random SRAM contents at power-up do the same.
     - critical
     - Row pass 1 writes every tile without a read, with the masks of tile row 30 held across the split of the pass. The readout applies only the bitmap of a decoded block.
     - test-buf (seed 4: reset during a decoded readout, then a clean block, RAMs random at start in every run)
   * - DR7
     - A resync that starts a block about 60 words early puts the buffer write on the same one-port macro as the read, when the buffer is addressed by block slot.
     - critical
     - Free-running write pointer over 6,144 words in three banks of 2,048. The read trails by 3,581 to 3,824 words with a fixed framing and by 3,453 to 3,952 with a slip in every frame, so it is always in another bank. Slot tags select only the bitmap.
     - test-buf (seed 5: block started 60 words early, bank assertion), test-buf-ring (a four-word slip at the edge of the gearbox envelope), formal-bufring
   * - DR8
     - An info word with its first three lanes in line word 59 and its last lane in line word 63 completes up to 123 cycles after its first lane with bunched gaps. Releasing words at completion needs a 124-word FIFO on the regenerator's transmit side and gives a varying delay.
     - critical
     - Info word i leaves D_RX after the line word holding its first lane, and the transmitter takes a word at the line slot of its first lane.
     - test-buf (delay of every word, including the word that straddles line words 59 to 63), test-top (delay of every word), test-regen (D_REGEN on every transmitted word)
   * - DR9
     - Column 5 undoes three tentative flips (rows 100, 200 and 300) and then corrects three new errors (rows 40, 500 and 700). With all 16 columns of a group like that, one group carries 96 flips, not 48.
     - major
     - The flip-matrix builder, the bitmap masks and the accumulator inputs are sized for three undos and three flips per column.
     - test-itr (undo and veto: three undos on all 16 lanes of one group, 96 events)
   * - DR10
     - A column pass reads the previous pass's record of group i in the same cycle as it writes the record of a group issued some stages earlier. A one-port store cannot do both.
     - minor
     - A 1R1W record store, or two one-port sets alternating by pass.
     - test-rvt (records compared after every column pass)
   * - R1
     - ``rst_n`` falls between clock edges while the register side is sampling a datapath status. The datapath flops clear at once, so the register side captures a mix of old and cleared bits, or a spurious edge sets a sticky status. A ``presetn`` assertion corrupts the datapath's view of its controls the same way.
     - critical
     - Every reset request is synchronized. Signals crossing between the two reset domains are held from the synchronized request until after release, and the internal reset asserts a few clocks after the request.
     - test-top reset-first-cycle, preset-alone and both-resets (ports and register reads in the first cycles after each release), test-csr
   * - R2
     - The link runs RS. A datapath reset alone clears the active-mode flop to its default, super-FEC, while the far end keeps sending RS, so the receiver decodes RS frames as super-FEC blocks until software acts.
     - critical
     - The active FEC mode and bypass are held in flops that are reset only when both resets are asserted together.
     - test-top mode-reset (``rst_n`` alone keeps both active modes at RS), test-top reset-rs-prev (``rst_n`` alone in the first RS block keeps its frame rows 0 to 17 flagged), test-regen reset-rs-first and reset-rs-late (the same in the regenerator, with the previous mode held up to the first block start in sync)
   * - R3
     - Software at the two ends of a link writes the switch block number (MFAS[7:3]) at different times. The number repeats every multiframe (32 blocks, about 0.3 ms), so a write that lands just after that block began at one end and just before it at the other makes the ends switch 32 blocks apart.
     - critical
     - The transmitter announces the next mode and the blocks left until the switch in-band, in frame row 0, byte 13 of every frame, for at least one multiframe. The receiver switches on the announced block when at least 5 of a block's 8 frames agree.
     - test-top mode-sf-rs (3 of 8 announcement bytes errored, 4 of 8 agreeing on another value), mode-rs-sf, lead-62, test-mode
   * - R4
     - A frame loss stops block b's decode in row pass 1 after some group. The accumulators still hold the partial sums of the groups issued, and the next block's row pass 1 adds onto them, so every column syndrome it folds is wrong and the next block is miscorrected.
     - critical
     - The first group of every half-pass loads the accumulators as if they were zero. Revert marks and the clean snapshot are cleared at the start of row pass 1.
     - test-itr (cut in row pass 1 followed by a clean and a correctable block), test-top (lof-mid-block)
   * - R5
     - After a super-FEC to RS change, the FEC area of frame rows 0 to 17 of the first RS block holds the last super-FEC block's parity. RS decoding is skipped there, so errors in those 18 frame rows reach the client uncorrected and unflagged.
     - major
     - Words of those frame rows carry the not-corrected flag, and their RS codewords are counted as uncorrectable.
     - test-top mode-sf-rs (all 1,076 words of frame rows 0 to 17 of block 33 flagged), rs-ber and pm-rs-random (288 uncorrectable codewords counted)
   * - R6
     - With the slot taken as the block number mod 3, block 30 and the next multiframe's block 0 both use slot 0, two blocks (64 frame rows) apart. A bitmap is live for about 80 frame rows, so the later block's row pass 1 overwrites block 30's bitmap before its readout and parity count end.
     - critical
     - The slot comes from a modulo-3 counter that advances at every block start.
     - test-rxa (wrap: 276 frames across the MFAS wrap, slot of every block start)
   * - RV1
     - Block 1997 of seed 1 at 3.9e-3. Row pass 1 miscorrects row 851, which holds five errors, onto a codeword of weight 8. Column passes 1 to 5 correct two or three of its bits each, and every next row pass flips them straight back, because a clean row with three or fewer tentative flips decodes to exactly those bits. Column pass 6 corrects four, row pass 7 fails and marks the row, and column pass 7 undoes the four and withholds all eight single-error columns on it, and ten more on row 390. The block is flagged with the 18 errors that the withheld corrections would have fixed, while it decodes without reverting. In the 2,000 blocks at 3.9e-3, 13,580 of the 14,174 withheld columns would have corrected real errors only.
     - major
     - Adopted. The withholding is dropped, and column pass 7 applies its undos and corrections like those of any other pass. A correction there that no row accounts for leaves a nonzero row syndrome, so the block is still flagged. This change alone leaves 2, 64, 535 and 1937 of 2,000 blocks with a residual error at 3.8e-3, 3.9e-3, 4.0e-3 and 4.2e-3, and together with RV3 it leaves 2, 49, 491 and 1925, against 5, 102, 684 and 1961 without reverting. No block ends unflagged with an error.
     - revert-table (rule sets 5 and 6), test-model (product decoder against the reference), test-rvt
   * - RV2
     - ``top_revert_4err.txt`` (block 56 of seed 1 at 3.9e-3) stands for the four-error row that row pass 1 miscorrects and reverting must undo. Row pass 1 flips row 465 at columns 825, 632 and 631. Column passes 2 and 3 undo ten tentative flips on the row, and each column makes its flip again in the same pass. Row pass 4 then corrects columns 924, 632 and 320, exactly as it does without reverting. The 11 residual errors without reverting lie in columns 340 and 403, away from row 465. In blocks 0 to 1999 at 3.9e-3 and at 4.0e-3, no block that decodes with these rules has a four-error row, miscorrected by row pass 1 and touched by an undo, that ends wrong without reverting.
     - major
     - Adopted. ``cgf_revert_case`` now requires an undo on the row that the same column does not make again, and the row wrong without reverting. Its first hit, and the new ``top_revert_4err.txt``, is block 1 of seed 1 at 4.0e-3 under the adopted rules. Row 536 holds four errors (columns 230, 353, 723 and 767), column pass 6 undoes its tentative flip at column 602 without making it again, and the block decodes. Without reverting it is flagged with 75 errors.
     - test-model (case file regenerated byte for byte and decoded with reverting on and off), test-top four-error-row
   * - RV3
     - Dead pattern 97 of seed 1 (rows 830, 435, 578 and 420, columns 968, 256, 473 and 689). Row pass 1 adds columns 961, 713 and 703 to all four rows, and column pass 1 adds rows 822, 248 and 99 to all seven columns as tentative flips. Each of those three rows now holds a row codeword, so its syndrome stays zero and no row pass marks it. The block ends on a product codeword of weight 49 with no flag, with reverting on or off. Five of the 200 seeded patterns end this way.
     - critical
     - Adopted. Every column pass vetoes a correction that touches a row whose syndrome was zero at load (the 1016-bit vector zero, set at the handoffs). The column's new flips are not applied and its undos are. Such a row holds no error unless its errors form a row codeword, so the flip is a miscorrection. All 200 patterns are flagged, with 16 or 28 wrong bits. With the five patterns on 20 seeded blocks of random errors each, the review found every block flagged at 1e-4, and 69 of 100 at 1e-3, where one of the three added rows must be free of errors. Every random block still decodes at 3.76e-3. With each of the 200 patterns on its own seeded block of background errors, 1 ends unflagged at 1e-3 and 5 at 3.76e-3. The dead-pattern flag (specification, section "Dead-pattern flag") was then added. It flags a block when a quiet component takes flips only from three-flip decodes onto quiet crossings and reads zero again, and it changes no flip. Every pattern is then flagged at both BERs, and none of the 2,000 seeded blocks at 3.76e-3.
     - dead-4x4 (all 200 flagged, alone and with background errors at 1e-3 and 3.76e-3, and no seeded block flagged at 3.76e-3), test-model (load vector and vetoed columns against the reference, case file ``top_dead_4x4_mixed.txt``), test-rvt (dead-pattern flag against the model on three patterns with background errors, and against the rules at the reduced size)
   * - RV4
     - The specification clears the records only at row pass 1 and does not say that a column pass rewrites the record of a column where it made no tentative flip. If it does not, and the store is two one-port sets alternating by pass, column pass 4 of block 1 (seed 1, 3.9e-3) reads the record that column pass 1 left for column 91 (rows 989 and 111), because column pass 3 made no tentative flip there. Row pass 4 marks row 989, and the correct flip (989, 91) is undone. Blocks 0 to 199 see 2,293 such undos, and block 1 ends with 37 wrong bits instead of the model's 22. A single 1R1W set goes stale in the same way.
     - major
     - Adopted. Column passes 1 to 6 write the record of every column, an empty one included, so column pass k+1 reads only what column pass k wrote. The records are no longer cleared at row pass 1, and a cut block leaves nothing that a later pass reads.
     - test-model (records of every column and pass against the reference), test-rvt (records compared after every column pass)
   * - RG1
     - The link runs super-FEC with ``fec_follow`` high, and ``rx_line_data`` is all ones from MFAS 8 to MFAS 39 (a dead receiver input). The aligner flywheels, and after descrambling byte 13 of every frame reads 0x6B (0xFF XOR byte 0x94 of the keystream that F4 replaced), which announces RS with d = 43. With the G.709 keystream an all-ones line reads 0xE0, a reserved mode, but an all-zeros line reads 0x1F (super-FEC, d = 31), and on an RS link that does the same damage the other way round. Our receiver sees only MFAS 8 to 11 in frame, four frames, so it never votes. The transmitter sends all 32 frames with valid FAS and MFAS and passes the byte on, in the data frames and the AIS frames alike. The far end agrees 8 of 8 in blocks 1 to 4 and schedules RS at block 47. When the input returns we keep sending super-FEC with the received 0x3F, which never votes, so from block 47 on the far end RS-decodes super-FEC blocks. Nearly every codeword is uncorrectable, every word is flagged and the downstream span has no FEC left.
     - critical
     - Byte 13 of a word sent as AIS is 0xFF like the rest of the word, and a mode of 3 never votes. The far end then sees only the bytes of frames our receiver could vote on. The regenerator model changes the same way.
     - test-regen ais-follow (``fec_follow`` high and an all-ones line for 32 frames: every AIS byte 13 is 0xFF and no block on ``tx_line`` votes for RS), lof-mid-block (AIS words equal to the model's, ``fec_follow`` low) and mode-change (``fec_follow`` high, byte 13 passed on)
   * - RG2
     - The link runs RS, so every frame announces 0x7F (RS, d = 63). The regenerator is powered up, or both resets are applied, and its active modes return to super-FEC. The receiver takes only votes with d from 1 to 62, and ``FEC_CMD`` reaches only the transmitter, so nothing on our side brings the receive mode to RS. Every RS frame is decoded as super-FEC blocks whose parity stream holds RS parity, about 0.17 of the random component syndromes decode, and clean rows are miscorrected. With ``fec_follow`` low the transmitter re-encodes that output as valid super-FEC, so the far end sees no error. ``rst_n`` alone for 10 cycles in MFAS 249 of a change that switches at MFAS 0 does the same. The scheduled switch is dropped, even on a clean line the aligner is in multiframe again only from MFAS 252, and four frames of block 31 cannot agree. A far-end datapath reset during its own countdown fails the other way round, because the far end drops its change while our receiver keeps the schedule and switches alone.
     - critical
     - The vote also agrees on d = 63. Such a vote naming a mode other than the active receive mode schedules a switch at the next block, replacing any schedule, and one naming the active mode drops any schedule. In normal operation neither acts. Both cases then recover within two blocks, and with ``fec_follow`` high the transmitter follows.
     - test-mode (joins after a far end already in RS, far-end resets and dropped changes), test-regen conv-rs-rs (RS in and out with 3 of 8 announcement bytes wrong), rs-join (``rst_n`` alone during the countdown, then both resets) and rs-join-mf (both resets at the far end's first RS block)
   * - RG3
     - The port table gives ``tx_line_valid`` exactly D_REGEN after every ``rx_line_valid`` cycle that the datapath took, and section "Regenerator delay" gives one transmitted word for every received word in every reset sequence. A word taken in cycle 0 after ``rst_n`` falls, while the ports still work, is due 5,826 cycles after the fall. The reset rules lose it with the other words in flight and keep ``tx_line_valid`` low until D_REGEN after the first word taken after the release, so a checker built from the port table fails on every datapath reset.
     - minor
     - Both texts give the exception. A word taken in cycle t leaves in cycle t + 5,826 unless cycle 1 after a ``rst_n`` fall comes after t and no later than t + 5,826, and then it is lost.
     - test-regen rst-alone, rs-join-mf (both resets, where the words from the cycle of the fall on are lost)
   * - F1
     - Bunched gaps, the words of one gearbox period 32 cycles late and those of the period 15 later 32 cycles early, and a frame slip that starts the frame four words early, so the four words without an info word start are skipped. The delay ring then holds 3,827 info words between read and write, three more than two banks of 1,912, and bank 0 gets a read and a write in one cycle. One slip needs J of at least 31, so the case lies inside the gearbox envelope.
     - critical
     - Each bank holds 2,048 words, the depth of its fakeram7_2048x39 column, at no macro cost. The read stays one or two banks behind the write for a trail of 2,048 to 4,096 words, against 3,453 to 3,952 with a slip in every frame.
     - formal-bufring (ring, envelope with slips, fixed framing and cover tasks), test-buf (test-buf-ring runs the case above)
   * - F2
     - The link runs RS and the far end drops three frames at frame 2 of block 2. The MFAS count runs 16 to 21 and takes the received 25, so it never passes a block start and the slot stays 2 up to MFAS 31. The RS records were kept by slot and frame row, so the records of MFAS 25 to 29 overwrote the unread records of frames 17 to 21, and 1,593 transmitted words of the regenerator differed from the model.
     - critical
     - Each record is kept at the delay ring position of the info word that opens its frame row, in sections of 59 ring words, and the readout takes a record only at that position, so a frame row gets exactly the record of its own arrival whatever the MFAS count does.
     - test-regen slip-rs, test-top slip-rs (every word equal to the model), test-pm (tb_pm_rs with repeated frames after a jump)
   * - F3
     - The far end drops one frame at frame 2 of block 2, so the MFAS count takes the received value at the fifth mismatch and block 2 has no frame 6. Its info word 1911 arrives a frame early and raised handoff A (with ``syn_hand_ok`` low) while block 1 was still decoding, which cut block 1's decode. The same happens with three frames dropped from frame 6 of a block, in either FEC mode.
     - critical
     - ``cgf_syn`` raises handoff A only for a block whose words 0 to 1911 all arrived in sync, in order and in one slot since its word 0. Any word 1911 still ends the previous block, so no handoff B or C of a cut block follows.
     - test-regen slip-rs-short, slip-short and slip-short-three (every transmitted word equal to the model), test-syn (frame count jumps, no strobe for a broken block)
   * - F4
     - The keystream ran s = {s[14:0], s[15]^s[14]^s[12]^s[3]}, the reciprocal polynomial 1 + x^4 + x^13 + x^15 + x^16, and started FF FF 0F 09 F6 36 C7 94. G.709 takes the stages at x, x^3, x^12 and x^16 of 1 + x + x^3 + x^12 + x^16, whose keystream starts FF FF 4E 91 05 D2 13 1F 77 E7. Both start with 16 ones, so FAS and MFAS read right at a G.709 far end and every loop test passed, but the first frame after reset left with bytes 7 to 13 of line word 0 as FF 0F 09 F6 36 C7 AB instead of FF 4E 91 05 D2 13 20, and a G.709 far end received every word wrong from byte 8 of its frame on, with no block decoded.
     - critical
     - The feedback is s[15]^s[11]^s[2]^s[0] (``SCR_TAPS`` 16'h8805 in ``cgf_scr_key``), in the RTL, the C model and the testbench references alike.
     - test-top scr-g709 (the first four frames after reset against a keystream built in the testbench from the polynomial, and its first ten bytes against the figures of G.709), test-top far-sfec (every word from a clean super-FEC far end of the model equal to what it sent), test-model (the model's keystream against the same figures)
   * - F5
     - A far end restarts at another frame phase (22,528 bits later, from MFAS 137) in the middle of its frame 11, MFAS 16. The receiver hunts, re-frames and takes the received MFAS, so the block start at MFAS 144 comes a few frames after the one at MFAS 16. The slot counter advanced at every block start, so that block got the slot of a block still being read out. Its row pass 1 wrote the bitmap that the readout still fetched, and info words 123 to 126 of the new block left with wrong bits and no flag.
     - critical
     - A block start gets the next slot of the rotation only when at least 6,000 line words have arrived since that slot was last given, and otherwise no slot (tag 3). Such a block is never decoded and leaves flagged, and the rotation does not advance.
     - test-rxa slot (four far-end restarts: block starts with no slot, the same slot asked again, the tags of frame rows 0 to 17 around them, against the reference aligner and the checker's own count), test-syn (whole blocks with no slot never handed), test-buf noslot (a block with no slot passes unmasked and flagged and fetches no bitmap), test-rs and test-pm (frame rows of blocks with no slot RS decoded, corrected and counted), test-top far-restart-1, far-restart-4 and four-restarts-1 (the filed restart and the four restarts against the regenerator model's receive side from the first line word: every word, flag and decoded block count, the block of MFAS 144 passed flagged), test-regen far-restart (the restart on the regenerator)
   * - F6
     - Far-end frames 15 to 17 are lost, so the MFAS count takes the received 27 where 24 was due. The frames after the jump carry frame rows 12 to 17 under the slot of block 1, and their FEC lanes overwrote its column parity words 104 to 117 before its count read them. ``PM_ONES`` and ``PM_ZEROS`` came out 793 and 725 against 794 and 724.
     - minor
     - A slot's received parity store is sealed once word 117 of its block is written and takes no write until word 0 of the next block given the slot.
     - test-buf jump (the same jump: 14 words held off the sealed store, every row and column parity compare equal to the store model, and the count of the sealed block equal to its own parity), test-top jump-pm-2 and jump-pm-3 (the filed jump: ``PM_ONES``, ``PM_ZEROS``, ``PM_BLOCKS`` and ``PM_UNCORR`` after the tick equal to the model's split of the block's flips), test-top far-restart-14 (a restart whose new frames reach the sealed store)
   * - F7
     - The link runs RS and ``FEC_CTRL`` keeps its reset value. The block start of MFAS 24 comes 4,336 line words after the grant of slot 0 and gets no slot, the far end's frames 25 to 27 are lost, and the count takes 32 at the fifth mismatch, whose block start gets no slot either. ``BYPASS`` is set about 200 cycles after the first of these block starts and cleared about 200 cycles after the second. The buffer kept the mode, previous mode and bypass of the newest word written to each slot tag and gave them to a block at its word 0, 2,048 to 4,096 words later, so the block of MFAS 24 took the bypass of the block of MFAS 32 and left 715 words uncorrected, 510 of them unflagged. A receive mode switch between the two blocks did the same with the mode.
     - critical
     - Every delay ring entry carries the ``rxa_info_rs`` and ``rxa_info_bypass`` of its word, and the readout corrects and flags each word with its own. The RS record of a frame row is judged with the mode and previous mode of the word that opened the row, noted beside the row's record section. The readout keeps no mode or bypass per slot tag.
     - test-top noslot-bypass and noslot-mode, test-regen noslot-bypass and noslot-mode (the filed pair with bypass, and with a mode switch, every word equal to the model), test-buf noslot-pair (seeds 10 to 12, and 13 in the reduced build: the pair in bypass, RS then super-FEC and super-FEC then RS, against the unit reference), ``a_word_mode`` of ``cgf_buf_chk`` in every test of the buffer, the top and the regenerator
   * - TB1
     - After power-up the client offers a frame-start word on ``s_axis`` before the first ``tx_line_req`` and holds it. ``LOOP_CTRL`` is then written to 2 and requests start. The client input of ``cgf_txf`` comes from the loopback multiplexer, so setting ``CLIENT`` moves it from the port to the empty FIFO and its valid falls without a transfer. ``a_client_holds`` of ``cgf_txf_chk`` stopped the run a few cycles after the write, although AXI4-Stream allows the held word and the port is ignored in client loopback.
     - minor
     - The client's rule is checked at ``s_axis`` of ``cgf_term_top`` (``cgf_term_chk``). The framer's input keeps the rule in ``cgf_txf_source_chk``, bound on ``cgf_csr_loop``, except in the cycle after ``CLIENT`` is set or cleared.
     - test-top client-loop-switch (``CLIENT`` set after the release with the word held, no slot carries it), client-loop
   * - TB2
     - ``presetn`` alone, then a read whose access phase starts while ``pready`` is still low, with ``pwdata`` changing in its wait cycles. APB4 needs ``PWDATA`` in writes only, but ``a_held_while_waiting`` of ``cgf_csr_chk`` held it in every transfer and stopped the run.
     - minor
     - ``pwdata`` is held only through the wait states of a write (``a_write_data_held``). The address, direction and strobes stay held in every transfer.
     - test-csr (a read of ``ID`` with ``pwdata`` inverted in every wait cycle completes in the first cycle out of reset with the ID value)

The first review also checked, and found to hold: the lane and bit arithmetic, the information-bit mapping with the 154 virtual zeros, the Horner accumulator algebra (checked numerically in GF(2^10)), the bank schedule of the bitmap tiles including the partial last tile row and column, the equivalence of the deferred undo with reverting at the end of the row pass, the 17-column parity update rate, three slots and three bitmaps, the 88-cycle half-pass, the RS decoder throughput, timing at 3.125 ns once pipelined, and the overhead (60,270 parity bits in a 65,536-bit FEC area). Its cost estimate is roughly 1.5 million cells, so the design is synthesized hierarchically. The three bitmaps need 384 fakeram7_64x256 macros, half filled, because each bank must deliver 1024 bits per access and holds only 32 tiles.
