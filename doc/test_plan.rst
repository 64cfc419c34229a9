Test plan
=========

Every test is self-checking and runs on fixed seeds. Expected values come from the C reference model in ``dv/model`` (called over DPI) or from an independent implementation in the testbench, never from the design. A testbench prints one PASS or FAIL line, exits nonzero on failure and has a cycle watchdog. Tests run with assertions on, with the unit's checker (``dv/checkers/cgf_<unit>_chk.sv``) bound in, and from random initial state. Note that ``test-enc``, ``test-txf``, ``test-rxa`` and ``test-asap7-ram`` do not pass ``+verilator+rand+reset+2`` yet, so their registers start at zero. A check that cannot run (missing tool or file, crash, timeout) is a failure.

The Status column gives the state of each test as of the last update. A test is "passing" when a log of its make target shows it passing, "written, not run" when it exists but no passing log was found, "not yet written" when nobody has written it, and "not built" when the unit it needs does not exist yet.

Stimulus shared by the tests
----------------------------

Gearbox placements. The placement set used wherever a test says "every placement" is: gaps spread evenly, gaps bunched at a framing phase that gives the shortest span (4,366 cycles), gaps bunched at a phase that gives the longest span (4,485 cycles), and eight seeded random placements. Requests on the transmit side use the same set. The tests written so far use the first three and one or two seeded random placements each.

Jitter. Starting from a placement, each word is moved by a seeded amount of at most ``CGF_JITTER`` (32) cycles, keeping word order. Each word draws its move from the whole range -J to +J. Word order is then restored by moving the words before an early word earlier and the words after a late word later, each still within J of its own slot, so words land at -J as well as at +J.

Errors. The model's seeded binary symmetric and burst channel, or a directed pattern from ``dv/tests/cases/``. Patterns found by a seeded search in the model are committed there with the seed that found them.

C reference model
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Model self-test
     - Field and generator, component decoder against a Berlekamp-Massey reference with an exhaustive root search (patterns of weight 0 to 3, roots beyond the length, 200,000 random syndromes), product encoder gives valid rows and columns and a stream round trip, product decoder against a reference decoder on 12 seeded blocks with the default reverting rules, the earlier rules and none (bitmaps, flip counts, column snapshots after every pass, the load vector, and the marks, clean snapshot, records with empty ones, undos and vetoed columns of every pass that the DPI calls return), 50 dead 4x4 patterns flagged, the scrambler keystream of one frame against the first ten bytes given in G.709 and against its polynomial, three blocks through transmit, channel and receive, RS(255,239) with 0 to 11 byte errors, 70 blocks with a change to RS and back (announcements, votes with 3 errored bytes and a 4 to 4 split, R5 rows, zero FEC area after RS, bypass in both modes, RS counts and every word and flag), the outcome of the three reverting and dead-pattern case files with reverting on and off. A small Verilator testbench calls the same functions over DPI.
     - ``test-model``
     - passing
   * - BCH cross-check
     - Generator and the parity of 150 messages against galois's BCH class for each of the four component lengths, decode of patterns of weight 0 to 3, weight 4 rejected or miscorrected to the same codeword as galois
     - ``test-model``
     - passing
   * - RS cross-check
     - RS(255,239) encode of 400 codewords against reedsolo, up to 8 byte errors decoded, 9 to 16 rejected or decoded to the same word as reedsolo, 20 frame rows of 16 interleaved codewords. The model streams after a change to RS: parity of every RS frame row sent, and two RS blocks with 0 to 12 byte errors per codeword received as reedsolo corrects them
     - ``test-model``
     - passing
   * - Threshold
     - Highest input BER on a 1e-5 grid at which 2,000 seeded blocks decode with no residual error. Recorded: 3.79e-3 at seven iterations with reverting on (3.72e-3 and 3.78e-3 below it each fail on one or two blocks, 3.76e-3 is clean), 3.76e-3 with it off, 3.83e-3 at ten iterations with reverting off. The target stays 3.76e-3.
     - ``threshold`` (outside CI)
     - passing
   * - Dead-pattern bound
     - Measured block error rate is not below the NumPy summation bound at the two lowest BERs that still show block errors
     - ``bound-check`` (outside CI)
     - passing
   * - Reverting rule sets
     - Blocks with a residual error (and those of them unflagged) and post-decoding BER of the 2,000 seeded blocks at 3.8e-3 to 4.2e-3, for six reverting rule sets at seven iterations and no reverting at seven and ten. A measurement with no pass criterion, tabulated in the specification.
     - ``revert-table`` (outside CI)
     - runs, the default rules gain over no reverting at seven iterations
   * - Dead 4x4 patterns
     - 200 seeded 4x4 patterns: each outcome falls in the class its row and column decodes predict, with its count of wrong bits, and every pattern is flagged with reverting on. The same patterns on their seeded blocks of background errors at 1e-3 and 3.76e-3 end flagged or corrected, never on a wrong codeword without a flag, and none of the 2,000 seeded blocks at 3.76e-3 is flagged. The four case files of the top-level tests end flagged or corrected as expected with reverting on and off, which ``test-model`` also checks.
     - ``dead-4x4`` (outside CI)
     - passing

Unit tests
----------

cgf_bch
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Small field, exhaustive
     - Every syndrome word of GF(2^5) at lengths 0, 15, 30, 31, a random one and the three around its highest error degree, against a map of every pattern of weight 0 to 3 built in the testbench (``bch_ref.c``), with random gaps and two resets under traffic
     - ``test-bch-small``
     - passing
   * - Full field, directed
     - Zero syndrome, every single-error degree 0 to 1022 at each length (868, 1014, 1015, 1022), roots at length and length + 1, D = 0 with S5 != S1^5, S1 = 0 with S3 != 0, the y^3 = b case, repeated roots
     - ``test-bch-full``
     - not yet written
   * - Full field, random
     - 220,000 components on all 16 lanes (patterns of weight 0 to 3 and 4 to 8, random syndrome words) at lengths 868, 1014, 1015 and 1022, random lengths and the lengths around the highest degree, against ``bch_ref.c`` and the C model. Random gaps, two resets under traffic with a group in the first cycle after each, output exactly ``CGF_BCH_LAT`` cycles later, every solution class (v = 0 to 3, three roots with a = 0) seen.
     - ``test-bch-full``
     - passing
   * - X propagation
     - In Icarus, with X on every idle input, no output is X from ``rst_n`` release on, through a short reset in mid-traffic, in GF(2^5) and GF(2^10)
     - ``test-bch-xprop``
     - passing

Cover points: success with v = 0, 1, 2 and 3, and each failure reason (D = 0 mismatch, no quadratic root, cubic without three roots, non-cube, root beyond length).

cgf_enc
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Random blocks
     - All 128 parity words of each block against a bit-serial encoder in the testbench (``cgf_enc_ref.c``), every row and column checked as a codeword, info words and parity reads on the framer's line schedule at burst, spread, bunched and one seeded random placement. Row parity ring writes keep one latency, and the first column parity word is ready within 64 cycles of the last info word.
     - ``test-enc``
     - passing
   * - Directed
     - All zeros, a single one at q = 0 and at q = 978,943, a one at the end and start of straddling rows, FAS and MFAS bytes in info word 0
     - ``test-enc``
     - not yet written
   * - Reset in mid-block
     - ``rst_n`` alone 700 lines into a block, then traffic from the first cycle after release: the next two blocks are correct
     - ``test-enc``
     - passing

cgf_txf
~~~~~~~

The framer is tested together with ``cgf_enc``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Frame format
     - Every line word against a bit-serial reference framer in the testbench (FAS, MFAS count, the idle announcement 0x3F in byte 13, scrambler keystream with FAS unscrambled, parity in the FEC lanes with the 18 frame row lag) and, in the runs without the injector, against the C model's transmitter. The unit test runs in super-FEC mode only, with the RS parity port tied to zero.
     - ``test-txf``
     - passing
   * - Pacing
     - ``s_axis_tready`` only in the request of an info slot, and for a marked word only at slot 0, ``tx_line_valid`` exactly ``CGF_D_TX`` after every request, one payload latency for every word, at burst, spread, bunched and seeded random placements
     - ``test-txf``
     - passing
   * - underrun-realign
     - Empty client slots sent as zeros with ``sts_tx_underrun`` set, frame start offered early (waits for slot 0), unmarked word at slot 0 (discarded and counted in ``sts_tx_discard``). Saturation of ``sts_tx_discard`` is not reached.
     - ``test-txf``
     - passing
   * - Injector
     - Random injection and a directed mask at MFAS 3, word 17, against the reference framer's own injector: every line word equal, ``sts_inj_count`` equal to the flipped bits
     - ``test-txf``
     - passing
   * - Reset and first cycle
     - A request and a client word in reset are not taken, ``rst_n`` alone cuts a run with words in flight, the next run requests from the first cycle after release and its first line word is word 0 of MFAS 0
     - ``test-txf``
     - passing

cgf_rxa
~~~~~~~

Every run compares two aligners (the default LOF count and a small one) in every cycle with a reference aligner in the testbench, and compares the info and parity words flagged in sync with the generated frames.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Offset sweep
     - Alignment at each of the 512 bit offsets after a reset, lock at that offset, descrambled words against the generator (``sweep``)
     - ``test-rxa``
     - passing
   * - States
     - Hunt, presync (a fake FAS fails presync, the lowest shift in a window wins), sync with up to two wrong FAS bits tolerated, OOF on the fifth errored FAS, LOF set and cleared, OOM after an MFAS jump and back, slips to new offsets, cut frames and resets under traffic (``fas``, ``fake``, ``slip``, ``reset``, ``rand``)
     - ``test-rxa``
     - passing
   * - Tags
     - Info index, sof, sync, slot, block number, parity word index, parity slot, ``rxa_par_last``, ``rxa_first`` and both valids in exactly the reference aligner's cycle, in every run. The checker asserts one completion per ``rxa_first``.
     - ``test-rxa``
     - passing
   * - C model stream
     - 24 frames from the C model's transmitter with seeded random gaps and 32 cycles of jitter, info words compared (``model``)
     - ``test-rxa``
     - passing
   * - slot-wrap
     - 276 frames from MFAS 0 across the MFAS wrap: the slot and block number of all 34 block starts against a count from reset, blocks 30, 31, 0 and 1 seen (``wrap``)
     - ``test-rxa``
     - passing
   * - slot-rule
     - Four far-end restarts, each from bit 30,000 of a frame, at frame phases 22,528, 30,100, 12,345 and 40,960 bits later and from MFAS 137, 201, 66 and 9. The reference aligner gives slots by the rule of ``CGF_SLOT_FREE_WORDS`` on its own count of line words, and every info and parity tag is compared with it. The run must see block starts with no slot, a grant right after one that asks for the same slot, and parity words of frame rows 0 to 17 tagged 3 after such a block and tagged with a slot inside one (``slot``). The checker ``cgf_rxa_chk`` counts line words from each ``rxa_first`` and asserts the rotation, the 6,000-word spacing, that a block start is refused only when its slot is busy, and the tag of every parity word, in every run.
     - ``test-rxa``
     - passing. With the counter that advanced at every block start, every run fails its tag compare.

FEC mode units
~~~~~~~~~~~~~~

``cgf_txf_mode`` and ``cgf_rxa_mode`` are tested together in one testbench (``dv/unit/mode``), each against an expectation written in closed form in the testbench rather than as a state machine.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - tx
     - 600 transmit block starts at random spacing with random commits (valid and invalid leads, commits while pending): the announcement byte of every block, the byte held through the block, the active mode, ``sts_fec_pending`` and the previous block's mode after every block start. A datapath reset alone keeps the mode and drops the pending change, and both resets return to super-FEC.
     - ``test-mode``
     - passing
   * - rx
     - 800 received blocks from a far-end announcement sequence with leads of 1 to 12 blocks. Most blocks have 0 to 3 corrupted or out-of-sync announcement bytes and one in ten has 4 to 8, which must not vote. Frame-start bytes are mixed with other words that must be ignored. The mode, previous mode and bypass tags of every word 0 and frame start, and ``sts_fec_mode_rx``, against a vote recounted in the testbench. Two seeds, a datapath reset in between.
     - ``test-mode``
     - passing
   * - reset
     - A datapath reset in the first block of a new mode, four times each way, and both resets, each followed by the last four frame starts of the cut block (too few to vote). Every such word keeps the block's mode, previous mode and bypass through the datapath reset, and reads super-FEC, super-FEC and off after both resets. After each datapath reset, one or two block starts out of sync come first, as the aligner gives them while it hunts. They keep both modes and take the bypass request, and the previous mode moves again only at the next block start in sync.
     - ``test-mode``
     - passing

cgf_syn
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Random blocks
     - Partial column and row syndromes at ``syn_hand_a`` and ``syn_hand_b`` and parity row syndromes at ``syn_hand_c`` against bit-serial sums in the testbench, and the full syndromes of every good block against the C model, with spread gaps
     - ``test-syn``
     - passing
   * - Regions
     - Blocks with ones only in the information area, row 0, the row parity, the column parity or the checks on checks, bunched gaps, starting with a partial block
     - ``test-syn``
     - passing
   * - back-to-back
     - Strobes a, b and c with their slot 3, 4 and 7 cycles after the words that complete info word 1911, parity word 57 and parity word 117, while the next block arrives, at spread, bunched, seeded random and back-to-back placements
     - ``test-syn``
     - passing
   * - Column parity
     - Groups 0 to 60 once per block, in order, between ``syn_hand_b`` and ``syn_hand_c``, every update against the testbench
     - ``test-syn``
     - passing
   * - Broken blocks
     - A dropped or unsynchronized parity word gives ``syn_hand_ok`` low, a dropped or unsynchronized info word gives no strobe at all for its block, and the next complete block is handed with ``syn_hand_ok`` high. The bound checker asserts that handoff A comes 3 cycles after info word 1911 exactly when words 0 to 1911 arrived in sync, in order and with one slot, and that no B or C follows an info word 1911 that was not handed.
     - ``test-syn``
     - passing
   * - Frame count jumps
     - One frame skipped at frame 6 of block 2 (its info word 1911 arrives a frame early) and three skipped from frame 2 of block 5 (block 4 loses its column parity after ``syn_hand_b``). Neither cut block gets a strobe, block 4 issues no group once the break is known, and every other block is handed as without the jumps.
     - ``test-syn``
     - passing. The old handoff rule fails the bound checker in the partial first block of the regions run.
   * - Reset under traffic
     - ``rst_n`` during block 1's information and block 0's column parity, a word in the first cycle after release
     - ``test-syn``
     - passing
   * - Broken column parity
     - Seven blocks lose a parity word between words 60 and 116 (dropped or unsynchronized): no group is issued once the break is known, and the block after each is handed with all 61 groups
     - ``test-syn``
     - passing

cgf_itr
~~~~~~~

The scheduler is tested alone. The handoffs carry syndromes of error patterns worked out in the testbench, and the solver is a behavioral model with the ports and latency of ``cgf_bch`` (``make test-itr ITR_BCH=rtl`` puts ``cgf_bch`` in its place). The reduced build always runs with ``cgf_bch``. The testbench drives ``rvt_undo`` and ``rvt_veto`` itself, and the C model runs with reverting off and is compared only on blocks with no planned undo or veto. The bound checker also holds the column-group announcement to exactly three cycles before the issue.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Random blocks
     - Flip positions, SR and SC at every half-pass boundary against a whole-pass reference decode in the testbench and against the C model's snapshots, SR and SC equal to the syndromes of received XOR flips. Random blocks of 1,000 to 6,000 errors and two of the model's seeded blocks at each of 1e-3, 3e-3, 4e-3 and 5e-3, with flips and the uncorrectable flag equal to the model.
     - ``test-itr``
     - passing
   * - Fixed schedule
     - ``itr_blk_done`` exactly 1,184 cycles after ``syn_hand_c`` and never earlier, also for a block with no errors, result groups of all 14 half-passes
     - ``test-itr``
     - passing
   * - Directed
     - Errors in the column parity rows, in columns below 154, in row 0 next to the virtual zeros and in the array corners, rows with five errors, a 4x4 dead pattern (flagged) and a 4x4 pattern that miscorrects (compared with the reference only)
     - ``test-itr``
     - passing
   * - Last virtual zero
     - Row 1 holds errors at column 153 and three other columns, on which its decode fails, and each of those columns holds no other error. Column pass 1 then corrects (1, 153) at degree 1014, the highest valid degree of column 153, with a length of 1014 given to the solver. The block must end clean and equal to the C model, the model must flip (1, 153), and the flip matrix must show that flip exactly once, in a column pass (C11).
     - ``test-itr``
     - passing
   * - abandon
     - ``syn_hand_ok`` low at ``syn_hand_b`` (no start, no flips) and at ``syn_hand_c`` (after row pass 1): done without decode. ``rst_n`` in row pass 2. A correctable block after each ends clean.
     - ``test-itr``
     - passing
   * - Cut
     - ``buf_rd_start`` in row pass 1 and in column pass 3: ``itr_blk_done`` with decoded and ``itr_blk_uncorr`` set, then a clean and a correctable block. ``buf_rd_start`` for the waiting block in the cycle of its ``syn_hand_c`` (a readout that catches up with a paused block): the cut rejects the handoff, ``itr_blk_done`` comes with decoded and ``itr_blk_uncorr`` set, and one cycle later again with ``itr_blk_decoded`` low for the rejected block, with no ``itr_blk_start``. A correctable block follows. The reduced test runs the same case. A copy of the scheduler that leaves the cut out of the wait condition fails this check.
     - ``test-itr``, ``test-itr-small``
     - passing
   * - undo-veto
     - Three undos in every lane of one column pass 1 group, undos in every other lane of a column pass 2 group, vetoes in column passes 1 and 7, against the reference decode
     - ``test-itr``
     - passing
   * - Reduced build
     - ``cgf_itr`` with ``cgf_bch`` at ``CGF_SMALL`` (16 by 16 array, four lanes) on 137 blocks with random errors, undo and veto plans, against the testbench's whole-pass reference decode and the syndrome invariant at every half-pass boundary. The reduced array has a single info row, so row pass 1 has no hidden part at this size. The full build covers it.
     - ``test-itr-small``
     - passing

cgf_rvt
~~~~~~~

``cgf_rvt`` is tested together with ``cgf_itr`` and the behavioral solvers of the scheduler testbench, because its inputs are the scheduler's result and flip streams. The handoffs carry the syndromes of the model's seeded error patterns, and the C model decodes the same pattern with reverting on. At every half-pass boundary the testbench compares SR and SC with the model's snapshot. Before each column pass it compares the marks and the clean snapshot with the model's (and the rows zero at load before column pass 1), and after each column pass the records read from the store, the undos seen in the issue cycles and the vetoed columns. At the end it compares every bitmap position, the flip count and the flag.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Seeded blocks
     - The state above on blocks 0 and 1 of base seed 1 at 3.0e-3, 3.4e-3, 3.76e-3, 4.0e-3, 4.2e-3 and 4.4e-3 (``RVT_BLOCKS`` blocks per BER), a 4x4 dead pattern, which must be flagged, four errors in row 0 from column 154 on, which the row decode rejects and the columns must correct, and three 4x4 patterns on their seeded blocks of background errors (patterns 97 and 121 at 3.76e-3, 184 at 1e-3), which only the dead-pattern flag may flag. The flag is compared with the model's finds at every half-pass boundary and at the end, and the three blocks must be the only ones it flags. The run must see undos, vetoes, records and a record read and write in one cycle. Block done exactly 1,184 cycles after ``syn_hand_c`` on every block.
     - ``test-rvt``
     - passing
   * - Cut and reset
     - ``buf_rd_start`` in column pass 3 leaves no marks and no snapshot, ``rst_n`` in row pass 3 clears every mark, the snapshot, the undo and veto outputs and ``sts_flip_oob``. The block after each matches the model.
     - ``test-rvt``
     - passing
   * - Distinct full group
     - The case ``revert_distinct_group.txt`` (``make top-cases``) on columns 480 to 495 (group 30). Each column holds errors on a tie row and on three rows Q that form a column codeword of weight 7 with three rows T, so column pass 1 miscorrects all 16 columns to T, which row pass 1 has just cleaned. T then holds 16 tentative flips, fails in row pass 2 and is marked, while row pass 2 corrects the tie rows, whose other errors lone columns took out in column pass 1. In column pass 2 every column undoes T and decodes Q, so the group's flip matrix holds 96 set bits (C12). On every block the testbench counts the column-pass matrices with 96 set bits and compares the count with the groups of the model's decode in which every lane undoes three rows and flips three others, worked out from the model's undos and column snapshots. The case block must have at least one such group and be flagged, with every check above equal to the model. Run on the case of ``revert-full-group`` instead, the test fails, because neither the model nor the RTL shows such a group there.
     - ``test-rvt``
     - passing
   * - Bounds
     - Bits outside the array added to the flip matrix of row pass 4 group 63 (column 1023, rows 1016 to 1023) and of column pass 2 group 0 (rows 1016 to 1023, row 0 of column 3) are dropped, ``sts_flip_oob`` rises and stays, and the checker's bounds assertion fires exactly twice. The bitmap still matches the model.
     - ``test-rvt``
     - passing
   * - Reduced build
     - ``cgf_rvt`` alone at ``CGF_SMALL``, driven with the announcement, result, flip and done streams at their interface cycles. Results are random (30% of rows and 15% of columns fail, the others find 0 to 3 errors at distinct positions). A reference in the testbench applies the rules of the interface page (rows zero at load, marks, clean snapshot, records, undos, vetoes, bounds, the dead-pattern flag) and gives the expected undo, veto and ``sts_flip_oob`` outputs in every cycle and the bounds map of every flip matrix. Before every column pass and after every block it also compares the row vectors, the quiet, hit and mixed vectors, the dead-pattern flag and the record store words. The run must see three-flip lanes onto quiet crossings and groups that find a dead pattern. Eight blocks with a cut in column pass 3 and a reset in row pass 3. The run must see marks, records, undos and vetoes. The elaborated netlist has no latch or loop.
     - ``test-rvt-small``
     - passing

cgf_buf
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - fixed-delay
     - Every info word out exactly ``CGF_D_RX - CGF_RXA_LAT`` cycles after its ``rxa_first``, at spread, bunched and seeded random placements, output count equal to input count. No jitter is applied.
     - ``test-buf``
     - passing
   * - Bitmap
     - Flips of decoded blocks applied (every half-pass, some undoing earlier flips, both sides of the row pass 1 split, first and last info words, words across two rows), undecoded blocks passed unchanged and flagged, out-of-frame and frame start flags, ``buf_rd_start`` 7 cycles before each block's first word. The checker asserts one read and one write per bank in every two cycles.
     - ``test-buf``
     - passing
   * - reset-readout
     - ``rst_n`` alone during a decoded block's readout, then later blocks decode correctly with no stale flips
     - ``test-buf``
     - passing
   * - power-up
     - Random bitmap, delay RAM and pacing ring contents at start in every run, first block correct
     - ``test-buf``
     - passing
   * - resync
     - A frame slip that starts the next block 60 line words early: output still exact and the checker's bank assertions hold
     - ``test-buf``
     - passing
   * - Parity store
     - The testbench sends every parity word with the tags of the aligner and keeps a model of each slot's received parity store by the seal rule. Every row parity compare is checked against the row of the first word that reaches it and every column parity compare against the store model, in every full-size run, and at least two counts must read their own block's parity word for word. The checker asserts that words 0 to 117 are stored exactly when their slot's store is open, and that a new block reaches its slot's store, bitmap and block record only after the earlier block's record and count have ended.
     - ``test-buf``
     - passing
   * - jump
     - A receive MFAS jump from frame 7 of the third block to frame 3 of the next block with no block start, as when the far end drops three frames. Frame rows 12 to 17 of the two frames after it carry other parity under the tag of the block before, whose store is sealed: 14 words must be held off, and that block's count must read its own parity (seed 8).
     - ``test-buf``
     - passing. Without the seal the checker fires on word 104, and with the assertion removed the count differs from tile column 24 on.
   * - noslot
     - The third block start gets no slot (tag 3), and the rotation holds: its 1,912 words must leave unmasked and flagged, fetch no bitmap row (``a_fetch_slot``) and give no row parity compare, and the blocks after it decode (seed 9).
     - ``test-buf``
     - passing
   * - noslot-pair
     - The third and fourth block starts both get no slot, so two blocks in a row carry tag 3, and their mode or bypass differs. The testbench drives the mode, previous mode and bypass of every word and sends the record of every frame row 85 cycles after its FEC word 3, as ``cgf_rs`` does. Its reference corrects each word of an RS block from the records of its own frame rows, in its own block's bypass, and flags the word when one of those rows was not RS decoded (rows 0 to 17 of the first RS block after super-FEC) or holds an uncorrectable codeword. The pair is RS with only the second block in bypass (seed 10), RS then super-FEC (seed 11), and super-FEC then RS (seed 12). In each run the record of the first block's frame row 31 comes after the second block's first words are written. Every word of both blocks must match, and the first block must carry corrections when it is in RS. The reduced build runs the bypass case (seed 13). In every test of the buffer, the top and the regenerator, ``a_word_mode`` of ``cgf_buf_chk`` also compares the RS and bypass flags of each word at the readout with those it was written with, which the checker keeps in its own model of the ring.
     - ``test-buf``, ``test-buf-small``
     - passing. Before the mode and bypass went with every word through the delay ring, the first block took the second one's, and ``a_word_mode`` fired in the reduced run (seed 13). Seed 10 left the 1,091 corrected words of the first block as received. Seed 11 left 1,023 words uncorrected and flagged 1,669 that the records leave clear. Seed 12 applied the late record of frame row 31 to 38 words of the super-FEC block (words 1852 to 1909).
   * - ring-slip
     - The delay ring at the edge of the gearbox envelope. ``dv/unit/buf/ring_slip.py`` writes the ``rxa_first`` and ``rxa_info_valid`` of every cycle: bunched gaps, the words of one period 32 cycles late and those of the period 15 later 32 cycles early, and between them a slip that starts the frame four words early (skipping frame words 251 to 254). The line starts so that the reads before the late period end on the last word of a bank. ``tb_buf_ring`` (run by ``test-buf`` as ``test-buf-ring``) counts its own writes and paced reads and needs the trail to reach the 3,827 words that the generator counts. No delay bank may see a read and a write in one cycle, every word must come out unchanged with its flags, and the checker's ring assertions must hold. With banks of 1,912 words the same run fails at ``a_trail_max`` (3,827 words) with both ports in bank 0.
     - ``test-buf``
     - passing
   * - bitmap-store
     - Two cycles after the first word of a decoded block leaves, every bit of its slot's bitmap banks equals the testbench bitmap at the tile layout of the interface page (tile (I,J) in bank (I+J) mod ``CGF_NTILE`` at word I), at least two blocks a run
     - ``test-buf``, ``test-buf-small``
     - passing
   * - Reduced build
     - The same testbench at ``CGF_SMALL`` (seed 6, random placement, frame slip). Only data bit 511 of info word 0 of a block can take a flip, and every other word must leave unchanged. Every other block ends with that bit flipped, and the run needs at least two flipped words. The elaborated netlist has no latch or loop.
     - ``test-buf-small``
     - passing
   * - RS record store
     - The bound checker ``cgf_buf_rs_chk`` asserts that no RS record is written over a record the readout has not taken, that a word opening a frame row never clears such a record, that every record place is in range, and that a record taken by the readout carries the slot and frame row of the word that opened the row. ``test-buf`` sends RS records only in its noslot-pair runs, so the assertions act there and in the top and regenerator tests, and the record handling itself is checked by ``tb_pm_rs`` (see ``cgf_pm``).
     - ``test-buf``, ``test-top``, ``test-regen``
     - passing. Both planted faults of ``slip-rs`` fire ``a_rs_claim_unread``.

cgf_rs
~~~~~~

The encoder and decoder run side by side in one testbench (``dv/unit/rs``). Every frame row is random information encoded by the model (``cgf_dpi_rs_encode_frow``), and each of its 16 codewords then gets no error (24%), 1 to 8 byte errors (53%), exactly 9 (10%), 10 to 16 (10%) or 9 of the 17 symbols of the weight-17 codeword on lanes 238 to 254 (3%, which forces a miscorrection). A third of the erroneous codewords have one error on lane 0, 238, 239 or 254. The expected record of every frame row comes from the model's decode of the received row (``cgf_dpi_rs_decode_frow``). The bound checker also holds every corrected codeword's entries to its syndromes. The encoder's frame start flags are needed at the first word of the run (the registered window flags start random), at word 0 after every word 1911 and at the first frame after the reset at a block start, and a build that never takes them fails at frame row 0 of frame 0. Seeds 1 to 5 have been run. The unit's mutants (M29 and M30) are killed by ``test-rs``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Encoder
     - Every FEC word read with the framer's timing (FEC word 0 in the cycle of the info word holding lane 238) equals the model's parity
     - ``test-rs``
     - passing
   * - Decoder records
     - Slot, frame row, uncorrectable codewords, every entry's lane and value in lane order, symbol and codeword counts and the FEC-area ones and zeros against the model, 9 or more errors detected or miscorrected as in the model, every record exactly 85 cycles after its FEC word 3
     - ``test-rs``
     - passing
   * - Burst rate and gaps
     - Two blocks back to back at one line word per cycle, one block with 255 words spread evenly in 374 cycles, one block with random gaps
     - ``test-rs``
     - passing
   * - Sync faults
     - One info or parity word with its sync flag low in 60% of the frames of a block, half of them on the info words that straddle two frame rows: the frame rows of all its lanes have ``rs_rec_dec`` low and report nothing
     - ``test-rs``
     - passing
   * - Reset under traffic
     - ``rst_n`` in mid-frame, then a block from a word in the first cycle after release, no record for the frame rows in flight. Again with traffic resuming in the middle of a frame, where the partial frame rows give records with ``rs_rec_dec`` low.
     - ``test-rs``
     - passing
   * - No slot
     - Four blocks in which every other one has slot tag 3, with the parity words of frame rows 0 to 17 tagged as the aligner tags them. Every frame row is decoded as any other and its record carries the tag of its info words, and the run must see decoded rows of such blocks and frame rows 0 to 17 on both sides of them.
     - ``test-rs``
     - passing. The decoder that took the slot of frame rows 0 to 17 as the FEC lanes' tag plus one gave 36 records that differ.
   * - Coverage in the testbench
     - Every way sees corrections and uncorrectable codewords, each of lanes 0, 238, 239 and 254 a correction, and the run sees miscorrections and undecoded frame rows, or the test fails
     - ``test-rs``
     - passing

cgf_pm
~~~~~~

The testbench drives the three compare streams, the block starts and dones of three slots at once, RS records and ticks, and keeps its own count of every block, every interval and the SD and SF states, with the 72-bit products computed in the testbench. Block results are compared through the hierarchical names of the interface page. Ticks are placed in the cycle of a block result, in the cycle after one, in the cycle of an RS record and at random. Flip densities of 25%, 12%, 8%, 0.4% and 0 of the compared bits give intervals above SF, above SD only and below both, and thresholds are changed at random every 17 intervals. The random intervals are followed by intervals without flips of 1,000 cycles each, at least one and then as many as the model needs to clear SD and SF (three with an event after the last one over a threshold), so every run ends with both clear before the saturating interval. Three seeds run in ``test-pm``. Seeds 1 to 20 were run in the plain and the coverage build and passed in both, each seed with the same cycle count in the two. Every random draw is a statement of its own, never part of an ``&&`` or a ``case`` selector, because Verilator can skip or repeat such a draw in one build and not in another. A seed therefore takes the same path in the plain and the coverage build.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Block sums
     - Corrected ones and zeros of every block against the testbench's popcounts, slot, decoded and uncorrectable flags, result exactly 4 cycles after ``buf_pm_done``
     - ``test-pm``
     - passing
   * - Tick rule
     - Every latched counter in every cycle against the model, with events in the tick cycle counted in the closing interval and events in the next cycle in the new one, ``pm_lat_valid`` exactly two cycles after each tick
     - ``test-pm``
     - passing
   * - SD and SF
     - State in every cycle against the model's rule (declare on one interval over, clear on three in a row below, no change on an interval with no event). Each run must declare and clear both at least once.
     - ``test-pm``
     - passing
   * - Saturation
     - An interval of 2,098,187 RS records with 2047 ones and 2047 zeros each: both latched bit counters at 2^32 - 1, the other counters exact. The block and codeword counters share the saturating adder but are not driven to saturation.
     - ``test-pm``
     - passing
   * - RS rows through the buffer
     - ``tb_pm_rs`` runs ``cgf_buf_rs`` and ``cgf_pm_rs`` together. Every block is written word by word at running delay ring positions, the records of each frame follow its words, and the block is read back from its ring positions with gaps, one readout in four cut short. One row in 16 gets no record and must not take an older record from its place. In one block in four the count goes back from frame 5 to frame 1 with no block start, as after an MFAS jump, so frame rows 4 to 23 of the slot arrive twice with different records. Every fifth block has slot tag 3, as a block that the aligner gave no slot, and is corrected and counted as any other. Every word's correction mask, RS and bypass flags and every row event (ones, zeros, symbols, corrected and uncorrectable codewords, 16 uncorrectable for rows 0 to 17 of the first RS block) are checked against the testbench.
     - ``test-pm``
     - passing. Seeds 1 to 3 give 245, 309 and 359 row events with 3, 2 and 4 such blocks.

ASAP7 RAM wrappers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Wrappers and macro models
     - Random traffic on three one-port and four 1R1W wrapper sizes with their macro models, against a reference array. Read data holds until the next read, and a 1R1W read of the address written in the same cycle returns the old data.
     - ``test-asap7-ram``
     - passing

cgf_csr
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Registers
     - APB4 protocol assertions in ``cgf_csr_chk``. Reset value of every register, four writes per RW register with random byte lanes against a register table written from the interface page, a write to every RO register and a read and write of every one of the 984 unmapped words (``pslverr``), commits with leads of 0, 31, 32, 40, 62 and 63 and without their byte lane, every one of the 13 interrupt sources raised, read and cleared with ``irq`` followed, a level held high after its clear, a disabled source, an event in the access cycle of its clear. ``presetn`` alone with random datapath events (exact cycles of ``pready``, the register reset and the control hold, controls held and then at their defaults, bypass and committed mode kept, a read started in the first cycle after release), ``rst_n`` alone (status and events frozen, a commit refused, registers kept, the events of the reset values seen after the hold, a slot in the first sampled cycle whose transfer came one cycle before), both resets together. The register header compiles with ``-Wall -Wextra -Werror``.
     - ``test-csr``
     - passing
   * - Read with pwdata moving
     - ``presetn`` alone, then a read of ``ID`` whose access phase starts while ``pready`` is still low, with ``pwdata`` inverted in every wait cycle. The read must complete in the first cycle out of reset, after two wait states, with the ID value of the register table. ``cgf_csr_chk`` holds the address, direction and strobes through the wait states of every transfer (``a_held_while_waiting``) and ``pwdata`` only through those of a write (``a_write_data_held``), because APB4 needs ``PWDATA`` in writes only. ``pprot`` is not checked.
     - ``test-csr``
     - passing. With ``pwdata`` held in reads as well, ``a_held_while_waiting`` stopped the run in the second wait cycle.
   * - Loopbacks and port gating
     - Line loopback on and off, client loopback at random rates and at full rate on both sides (about 5,700 words, in order with their frame-start flag), the FIFO filled with the framer stalled keeps exactly 514 words, a flush when the loopback is cleared, the ports gated by ``csr_dp_run`` in every cycle
     - ``test-csr``
     - passing
   * - Gate level
     - In Icarus, the ASAP7 netlist of ``make synth-csr`` (or a routed one given as ``GLS_CSR_NETLIST``) with the platform's RVT cell models, every flop starting at X, beside the RTL on the same ports. From the third cycle of the first reset on, every output but ``prdata`` is known in every cycle and equals the RTL wherever the RTL is known, and ``prdata`` is known and equal on every read. Reset values of ``ID``, ``FEC_CTRL``, ``LOOP_CTRL``, ``SD_THR`` and ``SF_THR`` and a ``SCRATCH`` write as in the register table, the LOF interrupt on ``irq`` and its clear, then 1,000 random transfers to mapped and unmapped words with random status inputs and events, ``rst_n`` alone, ``presetn`` alone and both together in mid-traffic.
     - ``gls-csr`` (outside CI)
     - passing
   * - Gate level, regenerator link
     - In Icarus, the routed netlist of ``make pnr-regen_link`` with the macro model of its pace ring, every flop starting at X, beside the RTL on the same ports, with random inputs over two pace delays and a reset. Every output is known from reset on and equals the RTL wherever the RTL is known, and the run fails if no transmit request comes out.
     - ``gls-regen_link`` (outside CI)
     - passing (14,649 cycles, 2,239 transmit requests, 852 frame starts)

Terminal top
------------

Client traffic is looped from ``tx_line`` through the model's channel into ``rx_line``. Every top test but ``scr-g709`` compares every transmit line word with the model's transmitter (byte 13 of info word 0 included), and every output word and its TUSER flags with the model's decoded word (or the raw word, for the blocks allowed to pass undecoded), so info flips equal the model's. It also checks every word's delay against ``CGF_D_RX``, one encoder latency of at most 64 cycles and one block latency per run (a spread of at most 4J with jitter, at most 1,536 cycles), and reports the measured block latency. It compares ``sts_fec_mode_tx`` and ``sts_fec_pending`` with the model's transmitter at info slot 100 of every block, ``sts_fec_mode_rx`` with the model's receiver at line word 1,000 of every received block from block 2 on, and the RS counters with the model at the end of the run. The sub-test names are the ``TOP_TESTS`` of ``dv/top/top.mk``.

The model's receiver counts blocks from the first line word on the link. Up to the first block start that arrives in frame and in multiframe, it is told whether each block start does (``cgf_rx_start_sync``). That sync comes from the aligner of the regenerator model, run on the same line words as ``rx_line`` carries them. So after a datapath reset the previous block mode stays held up to the first block start in sync, as the interface page asks and as the regenerator testbench reads it. At a bit offset the aligner completes a frame word only with the next line word, so there the receiver takes each word one word late. Each run prints the block of that first block start in sync, which was block 1 after power-up and after every reset in the tests run with this rule (``make test-top``, where every test but the known failure passed). A test in which the far end drops frames (``+drop``) checks every word against the whole receive side of the regenerator model instead, because the receive MFAS then jumps and the design's blocks no longer start where the position-based receiver's do.

The far-end tests (``+far_mfas``) take this one step further. Their line comes from a far end of its own (``dv/top/cgf_top_far.c``), which starts at a given MFAS, can lose frames and can be replaced on the line in mid-frame by a restarted far end at another frame phase and MFAS. The far end's first word is the first word the datapath takes after reset, and the regenerator model's receive side takes every word the datapath takes, so acquisition, slips, restarts and slot refusals all happen in the model too. Every ``m_axis`` word must come in the cycle the model gives it (``CGF_D_RX`` after the line word of its first lane), with the model's data, frame start and not-corrected flag, and with its ``m_axis_tuser[2]`` where the two readings agree. Every block result at the monitor that counts as decoded is compared with the next block the model decoded (corrected ones, corrected zeros and the flag), and every block the model decoded and read out must have one. OOF and OOM must be raised where the model's aligner leaves frame and multiframe, and UNCORR where a block it decoded stays uncorrectable. Each run prints what became of every receive block in the model (first MFAS, slot, decoded or not) and fails unless its stimulus did what the test needs, such as a block start with no slot.

The far end can also hold RS from its frame 0 (``+far_fec=1``) and ask for a mode change with a lead at one of its blocks (``+far_request``), and it can lose frames at two places on the line (``+far_drop``, ``+far_drop_b``). ``FEC_CTRL.BYPASS`` can be written a given number of cycles after the block starts of two MFAS counts of the model's aligner (``+bypass_mfas``), and the model's aligner gives every block start the bypass of the last ``FEC_CTRL`` write completed before it. The design takes its bypass a few cycles after the line word, so a write within 16 cycles of a block start fails the run. The RS counters are not compared in these runs, because the model also RS decodes the frame rows that arrive out of multiframe and the filler frames of a block whose count jumped.

The model decodes with its default reverting rules, as the RTL does (``+reverting=0`` selects plain decoding for a comparison run). ``sts_flip_oob`` must stay low in every run. A test with a case file first decodes the case alone in the model and fails if the case no longer shows the reverting events it was built for, so a change of the rules cannot leave a test that checks nothing. ``make top-cases`` rebuilds the generated reverting case files (``top_revert_full_group.txt``, ``top_revert_turnover.txt``, ``top_revert_veto.txt``, and ``revert_distinct_group.txt``, which ``test-rvt`` runs) with ``dv/top/cgf_top_build_cases.c`` and prints their events.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - placements
     - No errors at the spread, shortest-span, longest-span and two seeded random placements (``clean-spread``, ``clean-short``, ``clean-long``, ``clean-random``, ``clean-random-b``): every block clean, one block latency per run (1,331 to 1,450 cycles measured)
     - ``test-top``
     - passing
   * - random-ber
     - Three seeded blocks at the model's threshold, 3.76e-3 (``ber-threshold``): no residual error. Three at 4.0e-3 (``ber-above``): one block flagged (two without reverting), output equal to the model.
     - ``test-top``
     - passing
   * - dead-pattern
     - The 4x4 dead pattern of ``top_dead_4x4.txt`` in block 1: block flagged, latency unchanged, no info flip, as in the model
     - ``test-top``
     - passing
   * - four-error-row
     - Block 1 of seed 1 at 4.0e-3 (``top_revert_4err.txt``), in which row pass 1 miscorrects a four-error row and a later column pass undoes a tentative flip on it: no block flagged, zero residual, output equal to the model. Without reverting the block is flagged.
     - ``test-top``
     - passing
   * - dead-pattern-revert
     - A 4x4 dead pattern whose columns accept their four errors (``top_dead_4x4_revert.txt``). Its four columns are vetoed in every column pass, so the block is flagged with no flip, where the model without reverting makes 12 wrong flips. Latency unchanged.
     - ``test-top``
     - passing
   * - revert-full-group
     - Four rows with errors on all 16 columns of group 20 (``top_revert_full_group.txt``). Each column miscorrects to the same three rows, which row pass 1 has just cleaned, so from column pass 2 on every lane undoes three flips and makes three new ones (96 events in the group). The new flips are the rows just undone, so the events cancel in pairs and the group's flip matrix is empty. Block flagged, output equal to the model.
     - ``test-top``
     - passing
   * - revert-turnover
     - Five columns of group 40 miscorrect as above, and column 655 of the same group first miscorrects in column pass 2, once row pass 2 has corrected row 523 (``top_revert_turnover.txt``). Its new record is written while the group's old records are read and undone, and column pass 3 undoes it. Block flagged, output equal to the model.
     - ``test-top``
     - passing
   * - revert-veto
     - Two stuck 4x4 patterns and column 312, which decodes to three rows that arrived without errors (``top_revert_veto.txt``). The column is vetoed in every column pass, column pass 7 included, so the block is flagged and those rows keep no wrong flip. Without reverting they end flipped.
     - ``test-top``
     - passing
   * - checks-on-checks
     - Five errors only at r >= 986 and c >= 993 (``top_checks_on_checks.txt``): no block flagged, no info bit flipped, output equal to the model
     - ``test-top``
     - passing
   * - lof-mid-block
     - Six errored FAS from frame 1 of block 2 of four: block 2 passes raw and flagged at D_RX, block 3 raw or decoded, block 4 bit-exact, no word lost
     - ``test-top``
     - passing
   * - burst-underrun
     - A 64-bit burst in block 1 and about one client slot in 50 left empty: burst corrected, ``sts_tx_underrun`` set
     - ``test-top``
     - passing
   * - offset
     - Receive line shifted by 137 bits at BER 2.0e-3, each word's delay taken from the line word that completes it
     - ``test-top``
     - passing
   * - restart
     - A far-end restart as 100 idle words on the receive line after frame 3 of block 2, at the bunched placement with the shortest span (``restart``). The receiver leaves the frame and re-frames 100 words later in the gearbox period, so blocks 2 and 3 are lost and ignored. From block 4 on every word must leave ``CGF_D_RX`` after its line word and match the model, and the block latency must be that of the new phase: 1,450 cycles before the restart and 1,331 after, as the nominal spans give. OOF and OOM must be raised.
     - ``test-top``
     - passing
   * - jitter
     - Jitter of up to 32 cycles on receive and transmit at BER 2.0e-3: no decode cut, no word lost, latency spread within 4J, every ``tx_line_req`` answered ``CGF_D_TX`` cycles later, one encoder latency, every line word equal to the model's, and words at both -J and +J on both gearboxes. In ``jitter`` each word draws its own move from -J to +J at a seeded random placement. ``jitter-short``, ``jitter-long`` and ``jitter-wander`` (shortest span, longest span and a random placement) sweep an offset from -J to +J and back on both gearboxes. ``jitter-stretch`` holds word 0 of every block at -J and its last input word at +J on the receive side at the placement with the longest span, so every span is stretched by 2J and the decode has the least margin. Every block latency must then be exactly 2J below that of the placement (1,267 cycles).
     - ``test-top``
     - passing for ``jitter`` and ``jitter-stretch`` with the per-word draw from -J to +J (``jitter-stretch``: block latency 1,267 on every block, words at -J and +J on both gearboxes). ``jitter-short``, ``jitter-long`` and ``jitter-wander`` pass with their sweep unchanged.
   * - reset-first-cycle
     - ``rst_n`` alone at line word 5,580, with block 2 arriving, block 1 in decode and block 0 in readout: ports quiet from cycle 1 after the fall, release at a gearbox period start so that requests and line words come from the first cycle, first accepted request in the cycle of the first ``s_axis_tready``, blocks after release bit-exact. A read of ``SCRATCH`` started in the first cycle after release returns the value written before the reset.
     - ``test-top``
     - passing. It failed once on the interrupt check with the new expectations (``INT_STATUS`` 0x0045, TX_UNDERRUN not expected), because the testbench restarts its client slots at the ``rst_n`` request while the ports still work for two cycles, so it now allows that event there.
   * - Registers in every top test
     - The tests' controls are written over APB, starting while the datapath is still in reset. At the end of each run ``STATUS``, ``INJ_COUNT``, ``TX_DISCARD``, ``RS_CORR``, ``RS_UNCORR`` and the eight ``PM_*`` registers are read and compared with the signals behind them, and ``INT_STATUS`` with the events of the interrupt table, with ``irq`` following it. Every expected event comes from the model's streams or from the testbench's own stimulus, as a window of cycles: UNCORR 1,153 cycles after the last word of each super-FEC block that the model leaves uncorrectable, RS_UNCORR for each block with an uncorrectable RS codeword in the model, MODE_TX and MODE_RX when the model's block mode changes, SD and SF when the reference fed with the model's corrected bits declares them, OOF and OOM after our own FAS errors, restart or datapath reset in frame, LOF in the ``lof`` test, TX_UNDERRUN for every client slot we leave empty and PM_TICK for every ``pm_tick`` we drive. A bit must be set when one of its windows closed before the read, after the last write of 1 and away from the reset holds, and may be set only when a window reaches past that write. Blocks that may be cut or undecoded, the client loopback and a ``pm_tick`` without the monitoring checks give only may-windows. FLIP_OOB and TX_DISCARD have no source outside the client loopback and must stay clear.
     - ``test-top``
     - passing with the expectations from the model and the stimulus in ``dead-pattern`` (UNCORR), ``lof-mid-block`` (OOF and OOM), ``burst-underrun`` (TX_UNDERRUN), ``ber-above``, ``jitter`` and ``jitter-stretch``. The other tests were not run again with them (see ``reset-first-cycle``).
   * - uncorr-rs
     - Super-FEC blocks set ``INT_STATUS.UNCORR`` and RS blocks leave it clear (``uncorr-rs``). A dead pattern makes block 1 uncorrectable, so ``INT_STATUS`` read in transmit block 8 must hold UNCORR, and every bit is then cleared. The change to RS at block 33 and errors at 2.0e-3 in blocks 33 and 34 give uncorrectable RS codewords, so at the end RS_UNCORR must be set and UNCORR clear.
     - ``test-top``
     - passing. ``INT_STATUS`` read 0x0008 in block 8 (UNCORR from block 1) and 0x0E00 at the end (MODE_TX, MODE_RX and RS_UNCORR, with 304 uncorrectable RS codewords and UNCORR clear). A first run that read in block 4, before block 1's event was due, failed on the test's own expectation.
   * - rs-miscorrect
     - An RS codeword that the decoder miscorrects, in block 34 after the change to RS (``top_rs_miscorrect.txt``, built by ``make top-cases``). A single information symbol gives a codeword of weight 17, and nine of its parity symbols are put on the line, so the decoder corrects to that codeword with eight wrong symbols. The model must show the miscorrection, and the words, the flags, the RS frame row records at ``cgf_pm`` (corrected ones, zeros and symbols, corrected and uncorrectable codewords), the PM intervals and ``RS_CORR`` and ``RS_UNCORR`` must equal the model's.
     - ``test-top``
     - passing. The codeword is corrected with 8 wrong symbols (16 ones and 19 zeros), 4 info bits of block 34 are left wrong and unflagged as in the model, and ``RS_CORR`` and ``RS_UNCORR`` end at 1 and 288 like the model's.
   * - reset-rs-prev
     - ``rst_n`` alone 300 receive words into block 33, the first RS block at the receiver (``reset-rs-prev``). Both active modes hold at RS and the previous block's mode at super-FEC, so every word of frame rows 0 to 17 of the first block after the reset that leaves in frame must be flagged, as the model gives. The RS counters are bounded by the model's with and without that block, which is where the aligner acquires.
     - ``test-top``
     - passing (seed 57). All 598 words of frame rows 0 to 17 that leave in frame after the reset are flagged, and ``RS_UNCORR`` ends at 160, the 16 codewords of each of the 10 rows of them that arrived in frame. It failed with 239 of the 598 flagged while the block start that the aligner takes at the first line word after the reset moved the previous mode to RS. The previous mode now moves only from the first block start in sync after a reset.
   * - preset-alone
     - ``presetn`` alone at line word 5,580: every word of blocks 1 to 3 bit-exact and in time, reads of ``SCRATCH`` (back at 0) and ``ID`` started in the first cycle after release
     - ``test-top``
     - passing
   * - both-resets
     - ``rst_n`` and ``presetn`` together at line word 5,580: registers at their defaults, blocks after release bit-exact, an access in the first cycle after release
     - ``test-top``
     - passing
   * - line-loop, client-loop
     - Line loopback from the start on the bunched schedule with noise on ``rx_line``, every word timed from its ``tx_line_valid``. Client loopback with the far end a second model transmitter: after the framer's realignment every slot carries the next receive word (about 8,000 in step), transmit line words against the model.
     - ``test-top``
     - passing
   * - client-loop-switch
     - The client offers its frame-start word on ``s_axis`` from power-up and holds it. ``LOOP_CTRL`` is written to 2 eight cycles after the release, and ``tx_line_req`` stays low up to the first gearbox period that opens eight cycles after ``CLIENT`` reaches the datapath. No slot may carry the held word, and the loop must then run as in ``client-loop``: every slot after the realignment carries the next receive word, and the transmit line words and the ``m_axis`` words are compared with the model.
     - ``test-top``
     - passing (8,283 receive words in step, 15 CPU seconds in ``make top-run-client-loop-switch``). Before the framer's input rule moved to ``cgf_txf_source_chk``, ``a_client_holds`` of ``cgf_txf_chk`` stopped it a few cycles after the write.
   * - Client port and framer input
     - ``cgf_term_chk`` asserts the client side of AXI4-Stream at ``s_axis`` of ``cgf_term_top`` (``a_client_holds``). A word offered and not taken stays offered, with the same data and ``s_axis_tuser[0]``, until it is taken, also while the client loopback holds ``s_axis_tready`` low, so the testbench's client keeps its first word there. ``cgf_txf_source_chk``, bound on ``cgf_csr_loop``, holds the framer's client input in the same way (``a_source_holds``), whether it comes from the port, the loopback FIFO or the readout of the regenerator. The cycle after ``LOOP_CTRL.CLIENT`` is set or cleared is not checked, because the input then switches its source. ``test-txf`` binds neither checker, so its own client driver is not checked against the rule.
     - ``test-top``, ``test-regen``
     - passing in ``client-loop``, ``client-loop-switch``, ``line-loop``, ``reset-first-cycle``, ``burst-underrun``, ``jitter``, ``preset-alone``, ``both-resets``, ``mode-reset`` and ``power-up-43``, and in the regenerator tests ``conv-sf-sf``, ``rst-alone``, ``preset-alone``, ``slip``, ``slip-short`` and ``jitter``. The other tests of both targets were not run with these checkers. Each checker was seen to fire on a fault planted in a copy of the tree: ``a_client_holds`` in ``client-loop`` with the earlier client driver, which changed its word while the loopback was on, and ``a_source_holds`` in ``tb_cgf_csr_loop`` (with the checker bound in and ``s_axis_tvalid`` held low) when the FIFO's output queue took a new word without a pop.
   * - mode-reset, mode-preset
     - In RS mode with a change back announced, ``rst_n`` alone keeps both active modes at RS and drops the pending change, and both resets then return them to super-FEC (``STATUS`` and the signals behind it). ``presetn`` alone at block 16, during the announcement of the change to RS, leaves the change to switch on block 33, and ``presetn`` alone again at block 34 keeps both active modes at RS (``mode-preset``). The words of every block are bit-exact, and the reads of ``SCRATCH`` and ``ID`` after each register reset are checked.
     - ``test-top``
     - passing
   * - multiframe-wrap
     - A run across the MFAS wrap with errors in blocks 30, 31 and 0: all three decoded correctly
     - ``test-top``
     - not yet written
   * - rs-ber
     - A far end that runs RS from its first word (``+far_rs``, a second model transmitter held in RS) feeds ``rx_line`` in place of our own transmitter, which stays in super-FEC. The receiver joins RS on the d = 63 vote of block 0 and decodes RS from block 1, whose 1,076 words of frame rows 0 to 17 must all be flagged. RS blocks 2 to 5 carry the seeded patterns at BER 2.0e-3 that the earlier form of the test put on blocks 33 to 36, with block 4 in bypass: every word and flag equal to the model, ``sts_rs_corrected`` and ``sts_rs_uncorrectable`` equal to the model at the end and never behind it when a block starts to leave, at least one RS-decoded codeword with exactly 8 byte errors and one with exactly 9
     - ``test-top``
     - passing. Receiver switched at block 1, 2,037 corrected and 327 uncorrectable codewords, 46 codewords with 8 byte errors and 18 with 9.
   * - mode-sf-rs
     - Super-FEC to RS (L = 32) with errors at 2.0e-3 in blocks 30 to 35, on both sides of the switch, 3 of 8 announcement bytes errored in every announcing block, and 4 of 8 agreeing on RS with d = 5 in block 32, block 31 (super-FEC) in bypass: the receiver switches on block 33 like the transmitter, all 1,076 words of frame rows 0 to 17 of block 33 flagged, D_RX on every word and one block latency
     - ``test-top``
     - passing
   * - mode-rs-sf
     - Super-FEC to RS at block 33, then RS to super-FEC (L = 32, committed in block 33, taken at block 34, switch at block 66) with errors in blocks 63 to 68, 3 of 8 announcement bytes errored and d = 0 in all 8 frames of the blocks with d = 1: both switches on the transmitter's block, super-FEC decoding of block 66 from its own parity, D_RX on every word and one block latency
     - ``test-top``
     - passing
   * - lead-62
     - The longest lead, L = 62, with 3 of 8 announcement bytes errored and reserved mode 2 in all 8 frames of the block with d = 1: switch on block 63 at both ends, errors on both sides of it
     - ``test-top``
     - passing
   * - commit-ignored
     - Commits with leads of 20 and 63 and a commit while a change is pending are ignored by the transmitter, and a lead of 32 is taken at the next block start: ``sts_fec_pending`` and every announcement byte on the line equal to the model's
     - ``test-top``
     - passing
   * - corrected-bits
     - The corrected-bit counters equal the injected error count on every block that decodes, ones and zeros separately, at the threshold BER 3.76e-3 with the injector on top of the channel errors: random mode on about one line word in 64 (``pm-random``) and a 16-bit mask on line word 59 of MFAS 17, across info lanes of block 2 and column parity of block 1 (``pm-mask``). The testbench sorts every line error (channel and its own model of the injector) into the code bits of its block by the received value after descrambling. Each block result must also equal the model's ones, zeros and flag, every block from 1 on must have one, and the latched counters of the PM ticks plus the open interval must add up to the block results. ``sts_inj_count`` must equal the injector model. At every PM tick the eight latched counters must equal the sums of the events that reached ``cgf_pm`` in the interval (an event in the tick's own cycle closes it), and ``pm_sd`` and ``pm_sf`` must equal a reference fed with the model's corrected bits and 1,039,214 or 32,640 code bits per event.
     - ``test-top``
     - passing
   * - corrected-bits-rs
     - The same counters in RS mode, switched at block 33, at the RS test BER 2.0e-3 on blocks 33 to 36, with the injector in random mode (``pm-rs-random``) and with a 32-bit mask on line word 59 of MFAS 17 (``pm-rs-mask``), which in the second multiframe lands in frame row 4 of block 34 across three info lanes and FEC lane 0. Each RS event at ``cgf_pm`` is taken for the next frame row of an RS block and compared with the model's decode of that row: corrected ones and zeros, corrected symbols, corrected and uncorrectable codewords. The corrected bits of a codeword with at most 8 byte errors must be exactly its injected errors, split by received value, and above 8 the model's corrections stand in. Frame rows 0 to 17 of block 33 must give 16 uncorrectable codewords and nothing else, and every frame row of the RS blocks up to the last one must have its event. With the injector running past the last block, ``sts_rs_corrected`` and ``sts_rs_uncorrectable`` are only bounded by the model's counts at the end.
     - ``test-top``
     - passing. Every RS-decoded frame row equal to its injected errors, 206 rows in blocks 33 to 39 (``pm-rs-random``) and 142 in blocks 33 to 37 (``pm-rs-mask``). Each run had 42 codewords above 8 byte errors, all found uncorrectable, and 18 rows not RS decoded.
   * - sd-sf-rs
     - In ``pm-rs-random`` (PM tick every 1,500 cycles, ``SF_THR`` lowered to 1.5e-3) SD and SF must both be declared in the errored RS blocks and both cleared after them, at the intervals the reference gives
     - ``test-top``
     - passing (84 intervals compared, SD and SF each declared once and cleared once)
   * - lof
     - FAS errored from frame 1 of block 2 until LOF is declared. Once out of frame, every ``INT_STATUS`` bit is cleared and only LOF enabled. ``irq`` must stay low until LOF, rise within 12 cycles of it with ``STATUS`` showing OOF and LOF and ``INT_STATUS.LOF`` set, and stay low once that bit is written with 1, through the return to frame and the end of LOF. LOF must be declared at the ``CGF_LOF_FRAMES``-th frame word 0 out of frame and cleared at the ``CGF_LOF_FRAMES``-th in frame, counted from the line words. The blocks up to the one after the first good FAS pass raw and flagged, the later ones decode bit-exact, and ``INT_STATUS`` at the end is compared with the event model, which applies the writes of 1.
     - ``test-top-lof`` (``CGF_LOF_FRAMES`` = 24, own build), ``top-lof-full`` (2568, default build, outside CI)
     - passing, also with the interrupt expectations from the stimulus (``test-top-lof``). LOF declared after exactly ``CGF_LOF_FRAMES`` frames out of frame and cleared after as many in frame, with 24 (``test-top-lof``) and with the default 2568 (``top-lof-full``, 648 blocks, 323 of them flagged, 20 CPU minutes). ``irq`` rose 2 cycles after LOF in both.
   * - power-up-43
     - Power-up from random flop state with seed 43, which once made ``cgf_enc_chk`` (``a_start_is_zero``) fire at the first clock edge. The checkers are enabled by the datapath reset, which ``cgf_csr`` asserts at edge 2 after ``rst_n`` falls, so they see random state until then. No checker may fire, and two blocks must be clean.
     - ``test-top``
     - passing. Seeds 1 to 90 were also run to cycle 20 with no checker firing.
   * - decode-cut
     - The receive line stays idle for whole gearbox periods from frame 6 of a block (``+pause_a``), which stretches that block's span past the decode budget, so the readout cuts its decode. The paused block is clean, so its words must equal the received words, every word flagged, with the block latency shorter than the others by exactly the pause. In ``decode-cut`` four periods in block 2 cut the decode in row pass 1, and block 3 carries errors at 2.0e-3 and must decode as in the model. In ``decode-cut-late`` one period in block 1 cuts the decode in a later half-pass, where bitmap updates of the running decode meet the readout's first row fetch.
     - ``test-top``
     - passing. ``decode-cut-late`` first failed on ``a_drop_cut`` of ``cgf_buf_chk``, because the checker counted the cut from the cycle after ``buf_rd_start``. The cut takes effect in that cycle, which is also the cycle of the block's first row fetch, and the checker now counts it (the RTL was right). Block 1 of ``decode-cut-late`` has all 1,912 words flagged and a latency of 958 cycles, one gearbox period of 374 cycles below the others.
   * - slip-rs
     - A far end that runs RS from its first word drops three frames at its line word 4,590, the start of frame 2 of block 2 (``+far_rs +drop=4590,3``), with errors at 2.0e-3 on blocks 1 to 4. The receive MFAS jumps by three while the frame stays in place. Every word from the end of the acquisition on is compared with the receive side of the regenerator model on the same line: data and ``m_axis_tuser[1]`` on every word, the frame start, and ``m_axis_tuser[2]`` where the two readings of the interface page agree (see below). The frame rows that arrived whole in frame and in multiframe before and after the jump must therefore be RS decoded, and some word of received frames 16 to 27 must carry a correction in the model. ``INT_STATUS.OOM`` must be set by the jump and OOF must stay clear. The RS counters and the UNCORR and RS_UNCORR interrupts are not compared, because the position-based receiver's blocks are not the design's after the jump.
     - ``test-top``
     - passing (seed 58). All 9,107 words and flags equal to the model, 14,535 transmit line words checked. Before the RS records were keyed by ring position, 1,868 words differed, all in received frames 17 to 21 and 23 to 26.
   * - slip-sfec
     - The jump of ``slip-rs`` on a far end in super-FEC, with errors at 3.76e-3 on blocks 1 to 4 and the same checks except the corrections next to the jump. Frame 2 of block 2 carries part of block 1's parity, so block 1 stays uncorrectable and flagged. Blocks 2 and 3 are incomplete and pass raw and flagged, and block 4 is decoded. The errors reach the blocks next to the jump, so the model's reading of the super-FEC decode rule, which the regenerator tests leave unchecked next to a slip, is checked here on the terminal build.
     - ``test-top``
     - passing (seed 59). All 9,082 words equal to the model, OOM set and OOF clear, 17 CPU s.
   * - scr-g709
     - Both resets low for four cycles, then a request in every cycle and an all-zero client with the frame start on its first word. The testbench builds the keystream from 1 + x + x^3 + x^12 + x^16 read as delays (each bit the XOR of the bits 1, 3, 12 and 16 places before it, after 16 ones), checks that the same reading of 1 + x^6 + x^7 gives the SDH sequence FE 04 18 51 and that the first ten bytes are FF FF 4E 91 05 D2 13 1F 77 E7 as typed in from G.709. Bytes 7 to 13 of line word 0 of MFAS 0 must be FF 4E 91 05 D2 13 20, and every line word of the first four frames (FEC lanes zero in frame rows 0 to 17 after reset) must be FAS, MFAS, 0x3F in byte 13 and zeros, scrambled with that keystream. Neither the RTL nor the C model is used for the expected words. The loop of the other top tests does not run.
     - ``test-top``
     - passing (seed 60). 1,020 line words equal, 1 CPU s. On the reciprocal taps bytes 7 to 13 came out FF 0F 09 F6 36 C7 AB.
   * - far-sfec
     - ``rx_line`` from a far end of the model's transmitter in super-FEC on a clean line, at a seeded random placement, three blocks. Every word of blocks 1 to 3 must equal the model's decoded word, be unflagged and equal the far end's client word (every such word must have one). The model's keystream is checked against G.709 in ``test-model``.
     - ``test-top``
     - passing (seed 61). 5,762 words compared with the far end's, 15 CPU s. On the reciprocal taps all 1,912 words of every block were flagged, with 490,914 wrong bits in each block.
   * - far-restart
     - A far end from MFAS 5 (spread gaps, bit offset 0, errors from its frame 3 at 1e-3 for odd seeds and 3e-3 for even ones) is replaced from bit 30,000 of its frame 11 (MFAS 16) by a far end that starts at MFAS 137 with its frame 22,528 bits (44 line words) later. The receiver sees five errored FAS, hunts, finds the new frame and takes the received MFAS. When it finds it at once, the block of MFAS 144 starts 4,634 line words after the acquisition block that last took its slot, so it gets no slot and its 1,912 words must leave as received and flagged, while the blocks of MFAS 152 and 160 take the next slots and decode. A FAS error on the new frame can instead move the refusal to a block start at MFAS 24 in presync, or leave no block start refused. Every word, flag and decoded block count against the model, with at least three blocks compared at the monitor, and seeds 1 and 4 must see a refusal.
     - ``test-top`` (``far-restart-1``, ``-4`` and ``-14``), ``top-far-restart`` (seeds 1 to 16, outside CI)
     - passing, 17 to 18 CPU s each. All 16 seeds pass. In 14 of them the block of MFAS 144 is refused, in seed 10 the block start at MFAS 24, and seed 14 refuses none. On the RTL before the slot rule ``far-restart-1`` and ``-4`` fail on every word of that block, which left corrected and unflagged, and ``-14`` fails on the monitor count of the block of MFAS 8 (920 ones and 901 zeros against 919 and 902), whose received parity store took frame rows 12 to 17 of the new far end before its count read them. No checker fired in those runs, and with the model set to give every slot, that RTL matched it on every word of all 16 seeds and of all 8 seeds of ``four-restarts``. The bitmap clash of the filed case therefore does not occur in this testbench, where the slot that the block of MFAS 144 asks for was last held by the acquisition block, which is never decoded.
   * - four-restarts
     - Four such restarts at 2e-3, each from bit 30,000 of frames 11, 27, 43 and 59 of the far end before it, to MFAS 137, 201, 66 and 9 at frame phases 22,528, 30,100, 12,345 and 40,960 bits later, so the later frames lie at bit offsets 404 and 461. At least two block starts must get no slot and at least two blocks must be compared at the monitor.
     - ``test-top`` (``four-restarts-1``), ``top-four-restarts`` (seeds 1 to 8, outside CI)
     - passing, 29 CPU s. All 8 seeds pass with 3 or 4 refusals each. On the RTL before the slot rule ``four-restarts-1`` fails on the words of two refused blocks, of MFAS 144 (its flips applied) and of MFAS 24 after the last restart (decoded and unflagged), and on the two monitor results of those blocks.
   * - jump-pm
     - A far end from MFAS 5 at a bit offset drawn once per seed (333, 470 and 95), errors at 1.5e-3 from frame 3 and clean FAS, loses its frames 15 to 17. The block of MFAS 8 (far-end frames 3 to 10) arrives whole and is decoded, the count sees five mismatches and takes the received MFAS 27 where far-end frame 22 arrives, and the next frames carry frame rows 12 to 17 under that block's slot. A ``pm_tick`` comes 1,161 cycles after word 1911 of that block leaves ``m_axis``, and ``PM_ONES``, ``PM_ZEROS``, ``PM_BLOCKS`` and ``PM_UNCORR`` read after it must hold the model's corrected ones and zeros of that block (its flips split by received value after descrambling), one block and no uncorrectable block. The block must be the first one decoded, and the model must leave multiframe.
     - ``test-top`` (``jump-pm-2``, ``-3`` and ``-4``)
     - passing, 14 CPU s each. On the RTL before the parity store was sealed ``jump-pm-2`` read 744 and 812 against 746 and 810, and ``jump-pm-3`` 741 and 785 against 740 and 786, with every word right. ``jump-pm-4`` passed there too.
   * - noslot-bypass
     - A far end in RS from its frame of MFAS 7 (spread gaps, bit offset 229, errors at 2e-3 from frame 3 and clean FAS) loses its frames of MFAS 25 to 27. The receiver joins RS at the block of MFAS 16 on the d = 63 vote of the block of MFAS 8. The block of MFAS 24 starts at line word 4,336, before slot 0 of the first block start (line word 0) is free again, and the count takes the received 32 at the fifth mismatch, at line word 5,611, so both block starts get no slot. ``FEC_CTRL`` is written to 0x00012000 200 cycles after the block start of MFAS 24 and back to 0x00002000 200 cycles after the one of MFAS 32, so only the block of MFAS 32 is in bypass. Besides the checks of every word, the block of MFAS 24 (five frames, counted 24 to 28) must be an RS block after an RS block out of bypass in the model, with every word out and equal to the model and at least one word that the model corrects, and the block of MFAS 32 must be in bypass in the model with RS codewords corrected and none of those corrections in its words. So the test cannot pass with both blocks in bypass or neither.
     - ``test-top``
     - failing on the RTL before the mode and bypass went with every word (seed 71): the block of MFAS 24 left with the bypass of the block after it. 753 of its 1,195 words differed from the model, which are all the words that the model corrects, and 502 of them had ``m_axis_tuser[1]`` low. Every word of the block of MFAS 32 equalled the model. 17 CPU s.
   * - noslot-mode
     - The line of ``noslot-bypass`` at bit offset 401 and without the bypass writes. The far end asks at its block 4 for super-FEC with a lead of 32, and its 256 frames from MFAS 17 on never reach the line. The MFAS goes on unbroken there, so the receiver votes d = 2 in the block of MFAS 16 and d = 1 in the block of MFAS 24, and the block of MFAS 32 is its first super-FEC block. The receive mode therefore changes between the two blocks without a slot. The same checks apply, with the block of MFAS 32 in super-FEC and out of bypass.
     - ``test-top``
     - failing on the RTL before the mode and bypass went with every word (seed 72): the block of MFAS 24 left as a super-FEC block without a slot, raw and flagged. 1,066 of its 1,195 words differed from the model, all flagged, and none of the 755 words that the model corrects left corrected. 15 CPU s.
   * - Threshold run
     - 2,000 seeded blocks at 3.76e-3 at a seeded random placement, with ``cgf_rvt`` and the model's default reverting rules: no residual error, output and info-bit flip count equal to the model's, block latency identical on every block. Measured on b2dea83 in six parts side by side (71 CPU minutes): 0 residual, 0 flagged, 7,360,694 info-bit flips in both, block latency 1,334 on every block.
     - ``top-2000`` (outside CI)
     - passing

   * - Above the threshold
     - The same seeded blocks at 3.9e-3, where the model leaves some blocks with residual errors (49 of 2,000 with reverting on): every word, flag, info-bit flip count and residual bit count of every block equal to the model's, failures included. ``TOP_LONG_BASE`` and ``TOP_LONG_BLOCKS`` run a part of the 2,000.
     - ``top-2000-above`` (outside CI)
     - passing on all 2,000 blocks, run on b2dea83 in eight parts of 250 side by side (``TOP_LONG_BASE`` 0 to 1750, 8.8 minutes wall, 69 CPU minutes). 49 blocks flagged with 8,998 residual bits and 7,632,185 info-bit flips, each equal to the model's, block latency 1,337 on every block. Earlier, two parts of 10 passed (patterns 25 to 34, with pattern 30 flagged with 11 residual bits as in the model, and 1,990 to 1,999).

The interface page defines ``m_axis_tuser[2]`` by the word's sync (every lane in frame and in multiframe). The tests with a dropped frame still compare the flag with the model only where out of frame and out of sync agree, and count the rest. In both, the 239 words of the frame that brings the fifth MFAS mismatch (in frame, out of multiframe) came with the flag set, as the interface page asks.

An earlier ``top-2000`` run failed on blocks 173 and 174, which came out flagged and uncorrected after a loss of frame caused by line errors on FAS. The aligner now tolerates up to two wrong FAS bits in sync, and the run passes. It was last run on the RTL of this tree, before the two later changes that leave its behaviour unchanged (the encoder reset of ``cgf_txf`` and an unused function of ``cgf_gf.vh``), in six parts side by side (``TOP_LONG_BASE`` 0, 334, 668, 1002, 1336 and 1670 with ``TOP_LONG_BLOCKS`` 334, the last 330), 13.5 minutes wall and 80 CPU minutes. Every part passed with 0 residual and 0 flagged blocks and block latency 1,334, and the info-bit flips add up to 7,360,694 in the RTL and the model, the figure of the earlier single run.

Regenerator top
---------------

A model far end (the model's transmitter with seeded client words) goes through the model's channel into ``rx_line`` of ``cgf_regen_top``, and every transmitted line word is compared with the model's regenerator path (``cgf_regen.c``). The model takes the raw line words and frames them with its own aligner, written from the rules of the interface page (FAS at the lowest of 512 shifts in hunt, presync, sync with two wrong bits allowed, five errored FAS, multiframe from two MFAS in a row, five MFAS mismatches, ``CGF_LOF_FRAMES``). It then decodes the received stream as the receive model does, sends every word with a lane out of frame or out of multiframe as ODU-AIS, and frames and encodes the words again on the receive frame and MFAS. A received frame that is cut short, or one whose MFAS does not follow the last, is a transmit slip: the block in progress ends there, and the encoder stays in reset up to the next block start after the slip. The model takes a hunt hit as a frame word 0, so the MFAS count advances by one there, as at any other frame word 0. The receive model is fed filler frames after a slip so that its blocks stay on the received MFAS, and the announcement byte of a frame that arrived out of frame or out of multiframe is made to read 0xFF there, so it never votes. After ``rst_n`` alone the testbench starts a new model and gives it the modes that the datapath keeps: the receive mode and previous block mode of the block in progress, from the old model at the fall, and the transmit mode of the last block on ``tx_line``. A receive switch that had not reached ``tx_line`` then still counts as a ``MODE_RX`` event. Every ``tx_line_valid`` must come exactly D_REGEN = 5,826 cycles after a received word, and the model also decodes the stream that ``tx_line`` carried. It finds the frames of that stream by their FAS, so a slip shows there as a frame cut short or an MFAS that does not follow. Every whole super-FEC block must be a product codeword with zero reserved bits, every RS codeword of a whole RS frame row must be clean, and the FEC lanes of frame rows 0 to 17 after a reset, a slip or an RS block, and of every super-FEC frame row from a slip to the next block start, must be zero. A test fails when the stream shows a slip that its stimulus does not call for. At the end ``STATUS`` must show the model's transmit and receive modes with nothing pending, and ``INT_STATUS`` must show LOF exactly when the aligner rules give it, a mode event for each side that switched since the last register reset and no transmit underrun, discard or flip out of bounds. The testbench sets ``CGF_LOF_FRAMES`` to 3. Its gearbox draws every word over the full jitter range, each end a quarter of the time, and sends the drawn cycles in order. A word can only take -J where the words before it leave room, so the jitter test uses bunched gaps and fails unless some word is moved by exactly -32 and some by exactly +32 cycles. The sub-test names are the ``REGEN_TESTS`` of ``dv/regen/regen.mk``, and ``test-regen`` also runs the self-test of the model's regenerator path.

Every test below sends every transmitted word exactly 5,826 cycles after its received word. The runs take 5 to 86 CPU seconds each (``mode-change`` the most, see "Run time of the top tests"), and the Verilator build of the testbench took 19 minutes of wall time and 21 CPU minutes with ``-j 2`` at a load of about 16, before the build kept long loops rolled (see "Top testbench builds").

Errors come from the seeded blocks of the threshold run (base seed 1) at 3.76e-3 in super-FEC blocks and at 2.0e-3 in RS blocks. A far end that asks for RS in block 0 is received in RS from block 33 (from block 32 when it asks before its first word), and a transmit commit made in block 0 switches the transmitter at block 33, so the tests with a switch run 35 blocks and put errors on the blocks around the switch. Each of them simulates about 40 blocks, so ``conv-rs-rs`` and ``rs-join`` each carry more than one case. A far end that runs RS from its first word is joined on the d = 63 vote of the first agreed block, so ``conv-rs-sf`` receives RS from block 1 and runs 4 blocks.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Model self-test
     - Super-FEC relay at 3.76e-3 gives back exactly the far end's line words, and so does a relay with ``fec_follow`` across a change to RS. Super-FEC to RS, RS to super-FEC and RS to RS: every info word equals the far end's, and the stream decodes clean. A flipped info bit and a flipped bit in a zero FEC area are both seen by the stream check. Through the model's own aligner: three frames dropped by the far end and 100 bits put into the line (at least two slips), a bit offset of 137 from the start, and an all-ones line for frames 8 to 39 with ``fec_follow`` (LOF, byte 13 of every AIS frame 0xFF and no vote for RS). In each, the stream decodes clean with a FAS at every frame start, and every info word of the whole frames of the last blocks equals the far end's word of the same MFAS. Last, ``rst_n`` alone 30 words into the first RS block after a join to a far end that runs RS at 5e-4, modelled as a new regenerator given the held modes, with the FAS bytes kept clean so that the aligner is in multiframe again from frame 3 of the block. The held modes must be RS with a super-FEC block before, exactly frame rows 12 to 17 must be left without RS decoding (96 symbols that a decode would fix, 78 info words that differ from the far end's), and every other info word from that frame on must equal the far end's. The words that the terminal build would give on ``m_axis`` are checked through an MFAS jump of three frames at the start of frame 2 of block 2 on a far end that runs RS at 5e-4. Every word that arrived in sync from block 2 on must be unflagged and equal to the far end's word, and the words of the one frame out of sync must be flagged.
     - ``test-regen`` (``model``)
     - passing
   * - conv-sf-sf
     - Super-FEC in and out, blocks 1 to 3 at 3.76e-3: every line word equal to the model, D_REGEN on every word
     - ``test-regen``
     - passing
   * - conv-sf-rs
     - A transmit commit to RS (L = 32) in block 0 switches the transmitter at block 33, and the far end asks for RS in block 1, so block 33 goes super-FEC to RS and blocks 34 and 35 go RS to RS. Errors at 3.76e-3 in blocks 31 to 33 and 2.0e-3 in blocks 34 and 35.
     - ``test-regen``
     - passing
   * - conv-rs-sf
     - A far end that runs RS from its first word (``+far_rs``), so the receiver joins RS on the d = 63 vote of block 0 and receives RS from block 1, while the transmitter stays super-FEC. Errors at 2.0e-3 on RS blocks 2 to 4, every word equal to the model and D_REGEN on every word.
     - ``test-regen``
     - passing. First RS block received 1, no slip, no agreed vote for RS on ``tx_line``.
   * - mode-change
     - ``fec_follow`` high, the far end announces RS from block 1 and switches at block 33: the announcement passes through in byte 13, the transmitter switches on block 33 with the receiver, errors on both sides of the switch. A commit made in block 0 is ignored.
     - ``test-regen``
     - passing
   * - lof-mid-block
     - Ten inverted FAS from frame 1 of block 2: out of frame at the fifth, LOF three frames later, back in frame at the first good FAS and in multiframe one frame after sync. The words in between go out as ODU-AIS, blocks 2 and 3 are sent undecoded, block 4 at 3.76e-3 is corrected, D_REGEN on every word and ``INT_STATUS.LOF`` set.
     - ``test-regen``
     - passing
   * - rst-alone
     - ``rst_n`` alone at receive word 5,580. The words due in the two cycles after the fall still leave, the port is quiet from then until D_REGEN after the first word taken after release, and the run after release (far end restarted at MFAS 0) is bit-exact. ``SCRATCH`` read from the first cycle after release keeps its value.
     - ``test-regen``
     - passing
   * - preset-alone
     - ``presetn`` alone at receive word 5,580: traffic untouched and bit-exact, ``SCRATCH`` back at 0 and ``ID`` read from the first cycle after release
     - ``test-regen``
     - passing
   * - slip
     - The far end drops three frames in block 1, so the MFAS jumps while the frame stays in place (out of multiframe at the fifth mismatch, a slip at the new MFAS), and 100 bits go into the line in block 4, so the frame moves to another bit position (out of frame, a frame cut short at the hunt hit, a second slip where the MFAS count takes the received value). The words before and after each slip are equal to the model, the blocks up to the next block start go out with zero super-FEC lanes, the block there starts with zeros in frame rows 0 to 17 and is a codeword, block 6 at 3.76e-3 is corrected, D_REGEN on every word and at least two slips on ``tx_line``.
     - ``test-regen``
     - passing. The frame of the fifth MFAS mismatch takes the received MFAS as its count, in the aligner and in the model, so the slip at the MFAS jump comes at that frame. 3 slips on ``tx_line``.
   * - offset-jitter
     - A bit offset of 137 from the first word, so the frame is found one word after reset and the stream starts with a slip, and every gearbox word drawn over -32 to +32 cycles with the gaps bunched after word 0 of the period. Blocks 1 to 3 at 3.76e-3, every word equal to the model, D_REGEN on every word, and words moved by exactly -32 and +32.
     - ``test-regen``
     - passing. Measured: 2 slips on ``tx_line``, 50 zero FEC rows, 25 words moved by exactly -32 cycles and 13 by +32.
   * - jitter
     - The jitter of ``offset-jitter`` at bit offset 0, so no slip. Blocks 1 to 3 at 3.76e-3, every word equal to the model and D_REGEN on every word. Measured: 19 words moved by exactly -32 cycles and 18 by +32.
     - ``test-regen``
     - passing
   * - ais-follow
     - ``fec_follow`` high and an all-ones line for frames 8 to 39 (a dead receiver input). Loss of frame, ODU-AIS from the fifth errored FAS until the aligner is in multiframe again in block 5, every AIS frame on ``tx_line`` with byte 13 0xFF, no whole block on ``tx_line`` whose announcement vote names RS, block 6 at 3.76e-3 corrected and ``INT_STATUS.LOF`` set. Measured: 32 AIS frames, each with byte 13 0xFF, and 3 agreed votes on ``tx_line``, none for RS.
     - ``test-regen``
     - passing
   * - conv-rs-rs
     - The far end asks for RS before its first word and is received in RS from block 32, with three of the eight announcement bytes wrong in every block up to and including block 32 (at frames that move from block to block). A transmit commit in block 0 switches the transmitter at block 33, so blocks 33 and 34 go RS to RS, with errors at 3.76e-3 and 2.0e-3 on blocks 32 to 34. Measured: 99 announcement bytes made wrong, 34 agreed votes for RS on ``tx_line``, 66 clean RS frame rows.
     - ``test-regen``
     - passing
   * - rs-join
     - ``fec_follow`` high and a far end that switches to RS at MFAS 0 of its second multiframe and runs on through our resets. ``rst_n`` alone in MFAS 249, in the block with d = 1: the schedule is dropped, the aligner finds the frame at another position (a slip), blocks 31 and 32 are received in super-FEC and the d = 63 vote of block 32 gives RS from block 33, with the transmitter following. Both resets together in block 36: the active modes return to super-FEC, and the receiver and the transmitter join RS again on the first block after an agreed d = 63 vote. Every word equal to the model, every RS frame row on ``tx_line`` clean, the last ``STATUS`` in RS.
     - ``test-regen``
     - passing. Measured: 4 slips and 2 cut frames on ``tx_line``, 162 clean RS frame rows, 35 agreed votes for RS, ``STATUS`` 0x300.
   * - rs-join-mf
     - As ``rs-join`` without the ``rst_n`` alone, with both resets together just before the far end's MFAS 0 of its second multiframe, its first RS block. Both resets put the datapath in reset at once, so the transmit words due from the cycle of the fall on are lost. Our framer restarts on the far end's frame and MFAS, so no slip follows. The receiver joins RS on the d = 63 vote of the first block, the transmitter follows, and the last ``STATUS`` shows RS.
     - ``test-regen``
     - passing. Measured: no slip, 130 clean RS frame rows, 35 agreed votes for RS, ``STATUS`` 0x300.
   * - reset-rs-first
     - A far end that runs RS from its first word and runs on through our resets, with errors at 2.0e-3 on its blocks 1 to 3. The receiver joins RS on the vote of block 0, so block 1 is the first RS block, and ``rst_n`` alone falls 30 words into it. The datapath keeps RS and the super-FEC block before, the aligner is in multiframe again at frame 3 of block 1, and the frame rows of block 1 found from there to frame row 17 must leave with their line errors, while its later rows and block 2 are RS decoded (block 2 starts in sync and so follows an RS block). Every word equal to the model and D_REGEN on every word. The test fails unless the model left some frame row of an RS block in sync without RS decoding, with line errors in it.
     - ``test-regen``
     - passing. Measured: 6 frame rows (12 to 17) not RS decoded, 342 symbols in them that a decode would fix, 2 slips, 16 CPU s.
   * - reset-rs-late
     - As ``reset-rs-first`` with ``rst_n`` alone in frame 6 of block 1 and ``fec_follow`` high. The aligner is in frame at the start of block 2 but in multiframe only from its frame 1, so the previous mode stays held through that block start and the frame rows of block 2 found before its frame row 18 are not RS decoded, although the far end sent them with RS parity. The transmitter follows the held receive mode, so it sends RS from the first block after the reset.
     - ``test-regen``
     - passing. Measured: 14 frame rows (4 to 17 of block 2) not RS decoded, 870 symbols in them that a decode would fix, 115 clean RS frame rows on ``tx_line``, 19 CPU s. The receive model's earlier rule, which took the previous mode of every block after the first from the block before, RS decodes these rows (checked on the model alone, with the same reset in its self-test scenario).
   * - lof-rs
     - The loss of frame of ``lof-mid-block`` on a far end that runs RS from its first word, errors at 2.0e-3 on blocks 2 to 4. The frame rows of block 2 that arrived whole before the fifth errored FAS are RS decoded one by one, the words out of frame go out as ODU-AIS, and block 4 is corrected. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: 14 AIS frames and 2 transmit slips while the aligner regains the frame, the same in the model, 21 CPU s.
   * - both-rs-first
     - Both resets 30 words into block 1, the first RS block, on the far end of ``reset-rs-first``. The modes return to super-FEC, so the rest of block 1 is received as super-FEC and not decoded, the receiver joins RS again on its first agreed vote, and the frame rows 0 to 17 of its first RS block must leave with their line errors. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: the five frames of block 1 found in sync agree on RS, so block 2 is the first RS block, with 18 frame rows not RS decoded and 1,109 symbols in them that a decode would fix, 19 CPU s.
   * - slip-rs
     - A far end that runs RS from its first word drops three frames at the start of frame 2 of block 2, errors at 2.0e-3 on blocks 1 to 5 and ``fec_follow`` low. The receive MFAS jumps while the frame stays in place, the aligner leaves multiframe at the fifth mismatch and takes the received MFAS there, which gives a transmit slip. The frame rows that arrived whole in frame and in multiframe before and after the jump are RS decoded. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: every one of the 13,519 transmitted line words equal to the model, with 10,395 line errors on blocks 1 to 5, 1 slip on ``tx_line``, 765 received words out of frame or out of multiframe, and the 18 frame rows 0 to 17 of block 1 (the first RS block) not RS decoded, with 1,078 symbols in them that a decode would fix. 23 CPU s. Before the fix 1,593 words differed. The aligner's MFAS count ran 16 to 21 and then took the received 25, so slot 2 stayed in use up to MFAS 31 and the records of MFAS 25 to 29 overwrote the unread records of frames 17 to 21, which were stored by slot and frame row. The records are now kept by the delay ring position of the word that opens each frame row (interface page, "Buffer readout"), and the bound checker ``cgf_buf_rs_chk`` asserts that no record is overwritten or cleared before the readout takes it. Two faults planted in a copy of ``cgf_buf_rs`` (the bank left out of the record place, and a taken record left fresh) each made ``a_rs_claim_unread`` fire in this test.
   * - slip-rs-short
     - As ``slip-rs`` with one frame dropped. The MFAS count takes the received value at the frame before the block start, so block 2 ends after seven frames and its info word 1911 arrives a frame early, while block 1 is still decoding. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: every one of the 13,519 transmitted line words equal to the model, with 10,395 line errors on blocks 1 to 5, 1 slip on ``tx_line``, 765 received words out of frame or out of multiframe, 18 frame rows of block 1 not RS decoded (1,078 symbols), 18 CPU s. Before the fix the run stopped on ``a_hand_idle`` of ``cgf_itr_chk`` at simulation time 17,245, because ``cgf_syn`` handed the short block with ``syn_hand_ok`` low and the strobe cut the decode of the block before it. A block is now handed only when its info words 0 to 1911 all arrived in sync and in order (interface page, "Syndrome generator to scheduler").
   * - slip-short
     - The jump of ``slip-rs-short`` with a far end in super-FEC, errors at 3.76e-3 on blocks 1 to 5. Block 1 decodes while the short block 2 arrives and must be corrected in full, blocks 2 and 3 go out undecoded. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: every one of the 13,519 transmitted line words equal to the model, with 19,564 line errors, 1 slip, blocks 0, 2 and 3 sent undecoded in the design and the model, 19 CPU s. On the handoff rule before the fix it stops on ``a_hand_idle`` at simulation time 17,245, as ``slip-rs-short`` does.
   * - slip-short-three
     - Three frames dropped from frame 6 of block 2 in super-FEC, errors at 3.76e-3 on blocks 1 to 5. The count jumps in frame 2 of block 3, so block 2 loses its column parity after its handoff B and block 3 has five frames. Neither is decoded, and block 1 is. Every word equal to the model.
     - ``test-regen``
     - passing. Measured: every one of the 13,519 transmitted line words equal to the model, with 19,564 line errors, 1 slip, blocks 0, 2, 3 and 4 sent undecoded in the design and the model, 18 CPU s. Block 2 has its handoffs A and B but no C, so it is never started and the buffer leaves its words uncorrected. On the handoff rule before the fix it stops on ``a_hand_idle`` at simulation time 21,733, when the short block 3 is handed while the scheduler still waits for block 2's handoff C.
   * - preset-rs
     - ``presetn`` alone in block 3 with a far end that runs RS from its first word (RS received from block 1, errors at 2.0e-3 on blocks 1 to 3), well after the switch of block 1 has reached ``tx_line``. Both active modes hold, the RS traffic is untouched and every word equal to the model, ``SCRATCH`` is back at 0 and ``INT_STATUS`` holds no mode event from before the register reset.
     - ``test-regen``
     - passing. Measured: ``STATUS`` 0x200 (receive RS) at the end, 21 CPU s.
   * - far-restart
     - The restart of ``far-restart`` of ``test-top`` (``cgf_top_far.c``, from MFAS 5, restarted at bit 30,000 of frame 11 to MFAS 137) with errors at 1e-3 from block 1. The new frame is 30,100 bits later instead of 22,528, because the old frames carry the new far end's FAS on to ``tx_line`` at that phase, and the stream check, which frames ``tx_line`` by FAS alone, would take a FAS at a word boundary for a frame start. The block of MFAS 144 gets no slot and is sent on as received, and every word must equal the model.
     - ``test-regen``
     - passing, 19 CPU s, 15,559 words and 3 slips on ``tx_line``. On the RTL before the slot rule it fails on 909 words of the block of MFAS 144, which was decoded.
   * - noslot-bypass
     - A far end in RS from its first word, seen first at MFAS 7 (spread gaps, bit offset 301, errors from block 1 to 3), whose frames 25 to 27 never reach the line. The acquisition block takes slot 0 at line word 0, so the block start of MFAS 24 (line word 4,336) finds slot 0 busy, and the count takes the received 32 at the fifth mismatch (line word 5,611), whose block start finds it busy again. ``FEC_CTRL.BYPASS`` is set 134 receive words after the first of these block starts and cleared 134 words after the second, and the model takes each write in the same receive word. Every transmitted word must equal the model, and the model must show the two blocks in a row without a slot, both RS, with only the second in bypass, the first with words that leave corrected and the second with RS corrections that it leaves out.
     - ``test-regen``
     - passing, 14 CPU s. The model self-test runs the same pair on the model alone against the far end's own words. On the RTL before the mode and bypass went with every word through the delay ring it fails on 770 transmitted words, the block of MFAS 24 having left in the bypass of the block after it.
   * - noslot-mode
     - The pair of ``noslot-bypass`` with a receive switch from RS to super-FEC between the two blocks and no bypass. The far end runs RS from its first word, asks for super-FEC in its block 3 and runs on through ``rst_n`` alone at receive word 2,295, which the datapath survives in RS. Its words 2,294 to 67,063 never reach the line, so after the reset it is seen from MFAS 7 of its second multiframe, counting down to the change, and the votes of the blocks at MFAS 8 and 16 switch the receiver at MFAS 32 with the far end. Every transmitted word must equal the model, and the model must show the two blocks without a slot with different modes and words of the first leaving corrected.
     - ``test-regen``
     - passing, 17 CPU s. On the RTL before the mode and bypass went with every word through the delay ring it fails on 758 transmitted words, the block of MFAS 24 having left as a super-FEC block without a slot.

The model picks the corrected or the received words of a super-FEC block by its own reading of the decode rule (every frame row up to the block's last input word in sync), and the super-FEC tests other than ``slip-short`` and ``slip-short-three`` keep errors out of the blocks next to a loss of frame or a slip, so that reading is checked only at an MFAS jump. In an RS block it picks per frame row, and ``lof-rs``, ``reset-rs-first``, ``reset-rs-late`` and ``slip-rs`` put line errors on the rows next to the loss of frame, the reset or the slip. Variants of ``slip-rs`` were run once outside the list and passed with every word equal to the model: the long placement, a seeded random placement, seven frames dropped, and the jitter of ``offset-jitter`` at the long placement. A slip during a pending transmit change is not tested.

Cases of the specification that no regenerator test covers:

* ``fec_follow`` across a change from RS back to super-FEC, and a far end that drops a change during its countdown while we follow;
* ``presetn`` alone during a pending transmit change, and a register reset that lands in a transmit block start;
* bypass (``FEC_CTRL``) in super-FEC mode (``noslot-bypass`` sets it in RS mode only);
* the PM counters, SD, SF and ``RS_CORR`` and ``RS_UNCORR`` (the terminal tests check them on the same core);
* the loopback controls, which must have no effect in the regenerator;
* a transmit slip during the first RS block after super-FEC, and jitter in RS mode.

The six RS tests at the end of the list (``reset-rs-first`` to ``preset-rs``) add about 115 CPU seconds to ``test-regen``, measured one run each, two at a time, at a load of about 15.

Run time of the top tests
-------------------------

The full-size design simulates at about 2 to 3 CPU seconds per block of 2,040 line words. A profile of ``clean-spread`` (``perf record``) puts more than 95% of the run in the Verilator model of the design and its bound checkers, and less than 5% in the testbench, the C model and the DPI calls together, so there was no testbench waste worth removing. The CPU time of a test therefore follows the number of blocks it simulates, which is its last block plus about three blocks of acquisition and decode latency.

A change made by a commit switches at block 33 at the earliest, because the commit is taken at the next block start and the lead is at least 32. The tests that check such a change keep their length and now end one block after the last event they check. A test that only needs the receiver in RS takes ``rx_line`` from a far end that runs RS from its first word (``+far_rs`` in both testbenches, the model's transmitter held in RS). As the specification allows ("Changing mode"), the receiver then joins RS on the d = 63 vote of block 0 and decodes RS from block 1. ``rs-miscorrect`` was tried this way, but its check that at least one super-FEC block result was compared at the monitor cannot pass without super-FEC blocks, so it keeps its change at block 33. ``pm-rs-random``, ``pm-rs-mask`` and ``uncorr-rs`` also keep it, because they need our own injector or a super-FEC block on the receive line, and ``reset-rs-prev`` keeps its scenario as a known failure.

The table gives every test whose run changed, with its last block and its CPU time before and after. The times were measured with ``/usr/bin/time`` on the command lines of ``make top-run-<test>`` and ``make regen-run-<test>``, one run each, two runs at a time on the shared 8-core machine at a load of about 16. At that load two runs of one test differ by up to about 25%, so a change of one block (about 2.5 CPU seconds) is lost in the noise. The figures before are runs of the earlier arguments, on the earlier terminal build and on the new regenerator build. ``lead-62`` and ``pm-rs-mask`` first measured 147 and 84 seconds before and 183 and 103 after, so both were run again with the two forms side by side, and the table gives that pair.

.. list-table::
   :header-rows: 1
   :widths: 14 8 8 9 9 52

   * - Test
     - Last block before
     - Last block after
     - CPU s before
     - CPU s after
     - Checks before and after
   * - rs-ber
     - 38
     - 7
     - 104
     - 19
     - Before, a commit in block 0 switched both ends at block 33, and our transmitter's RS blocks 33 to 38 were compared with the model. Now the far end runs RS and our transmitter stays in super-FEC, so its RS encoding is left to the other RS tests. The receive checks are the same: every word and flag, the RS counters at every block start and at the end, codewords with 8 and with 9 byte errors, the 1,076 flagged words of the first RS block and one receive switch, which is now a join.
   * - mode-preset
     - 70
     - 36
     - 172
     - 91
     - Before, ``presetn`` alone fell at block 40, during the announcement of the change back to super-FEC, and both switches (blocks 33 and 67) were checked. Now it falls at block 16, during the announcement of the change to RS, which must still switch at block 33, and again at block 34 with both ends in RS, whose modes must hold. The reads after each register reset, the mode checks of every block and the bit-exact words are as before. A register reset during a change away from RS is no longer run.
   * - mode-rs-sf
     - 71
     - 70
     - 159
     - 163
     - The change back is committed in block 33 instead of 34 and switches at block 66, with the errored blocks moved with it. Same checks.
   * - mode-reset
     - 38
     - 37
     - 83
     - 86
     - The change back is committed in block 33 and ``rst_n`` falls at block 35 instead of 36, still during its announcement. Same checks.
   * - lead-62
     - 66
     - 65
     - 149
     - 148
     - Ends one block after its last errored block. Same checks.
   * - mode-sf-rs
     - 37
     - 36
     - 99
     - 99
     - Ends one block after its last errored block. Same checks.
   * - uncorr-rs
     - 36
     - 35
     - 88
     - 91
     - Ends one block after its last errored block. Same checks and the same 304 uncorrectable codewords.
   * - pm-rs-mask
     - 38
     - 37
     - 77
     - 80
     - Ends one block after its last errored block. Same checks, on 142 RS frame rows instead of 174.
   * - commit-ignored
     - 8
     - 5
     - 20
     - 18
     - Ends at block 5, after its last commit (block 4), which is still made and ignored. Same checks, on three fewer blocks of announcements.
   * - conv-rs-sf (regenerator)
     - 35
     - 4
     - 93
     - 19
     - Before, the far end asked for RS in block 0 and was received in RS from block 33, with errors at 3.76e-3 on blocks 31 and 32 and at 2.0e-3 on blocks 33 to 35. Now it runs RS from its first word and is received in RS from block 1, with errors at 2.0e-3 on blocks 2 to 4. Every word equal to the model and D_REGEN on every word as before. The received countdown and super-FEC errors before the switch are no longer part of this test (``conv-sf-rs``, ``mode-change`` and ``conv-rs-rs`` carry a countdown, ``conv-sf-sf`` super-FEC errors).

The 44 runs of ``test-top`` and the one of ``test-top-lof`` took 1,504 CPU seconds together after the change, against 1,659 before, and the 14 runs of ``test-regen`` took 523 against 597. The runs that did not change were measured once, on the new builds, and count the same on both sides. Every test that passed before passes, and ``reset-rs-prev``, ``slip``, ``offset-jitter``, ``rs-join`` and ``rs-join-mf``, which failed then, were fixed after these figures were taken. The builds of the terminal and regenerator testbenches took 18 and 19 minutes of wall time with ``-j 2`` on the same machine, and are not counted here. The longest top runs are now the mode changes (``lead-62``, ``mode-rs-sf``, ``mode-sf-rs``) and the RS tests that must reach block 33 through a commit, which take 70 to 185 CPU seconds each.

Cover points
------------

Each cover point is a named ``cover property`` in a bound checker of its own (``dv/checkers/cgf_cov_<unit>.sv``), named ``C<n>_<what>``, and ``make coverage`` lists the hits of every one from the merged coverage data (see "Coverage" for the counts). The checkers are bound in both top builds, and those of ``cgf_bch``, ``cgf_itr``, ``cgf_rvt``, ``cgf_rxa`` and ``cgf_txf`` also in the full unit builds. The checker of ``cgf_itr`` is bound in the full build of ``test-rvt`` as well, which holds the scheduler. The flip positions of ``cgf_itr`` are those of the full array. A cover point with no hits fails the target unless the exclusion list names it with its reason.

The gearbox checker of C7 is bound in the terminal testbench only. It reads the counters of words placed exactly J early or late that the testbench's gearbox objects keep, and the longest and shortest block latency the testbench measures, because a latency of D_RX less 4,366 cycles shows the shortest span and one of D_RX less 4,485 the longest. C11 reads the flip matrix of ``cgf_itr`` with the bit layout of the interface page. Position (0, 153) is a virtual zero and can never be flipped, so the flip under the last virtual zero is covered at row 1 of column 153.

C12 asks for 96 set bits in the flip matrix of one column-pass group, the most that the matrix builder, the bitmap masks and the accumulator inputs are sized for. A lane carries at most six events, the undos of its record (up to three) and the column's new flips (up to three), and the matrix XORs them, so an undo and a new flip of the same row cancel. A column whose errors have not changed since the previous column pass is decoded from the syndrome it had then and flips back exactly the rows it has just undone, which is what ``revert-full-group`` does: 96 events and an empty matrix. Six set bits in a lane need a row-pass flip in that column between the two column passes, so that the undone rows, the new rows and the rows changed by the row pass form a column codeword of weight 7 or more. A row flips at most three positions per pass, so at least six rows must change the group in that row pass. The case of ``test-rvt`` does this with six tie rows (see "cgf_rvt"), so 96 set bits are reachable and C12 keeps the worst case of the specification.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - ID
     - Cover point
     - Hit by
   * - C1
     - Aligner in hunt, presync, sync, OOF, LOF and OOM
     - test-rxa, test-top lof-mid-block, test-top-lof
   * - C2
     - Solver success with v = 0 to 3, each failure reason
     - test-bch, test-top ber-above
   * - C3
     - Tentative flip made firm, tentative flip reverted, column correction vetoed on a row zero at load, veto in column pass 7
     - test-rvt, test-top four-error-row, test-top revert-veto
   * - C4
     - Block uncorrectable, decode cut
     - test-top dead-pattern, test-itr
   * - C5
     - Block abandoned in row pass 1 and in a later half-pass
     - test-itr abandon, test-top lof-mid-block
   * - C6
     - Slot counter across the MFAS wrap
     - test-rxa slot-wrap, test-top multiframe-wrap
   * - C7
     - Shortest and longest span reached, jitter of -32 and +32 applied
     - test-top placements, test-top jitter-short, jitter-long and jitter-wander
   * - C8
     - Each reset alone during information span, decode and readout
     - test-top reset-first-cycle, test-csr
   * - C9
     - A transfer in the first cycle after each reset
     - test-top reset-first-cycle, test-csr
   * - C10
     - Underrun, early frame start, discarded word
     - test-txf underrun-realign, test-top burst-underrun
   * - C11
     - Flips next to the virtual zeros (row 0 at column 154, column 153 at row 1) and in padding-adjacent positions (row 1015, column 1022)
     - test-itr (last virtual zero), test-rvt, test-top random-ber
   * - C12
     - 96 set bits in the flip matrix of one column pass group (three undos and three new flips on other rows in every lane)
     - test-rvt (distinct full group)
   * - C13
     - Mode change in each direction, vote with errored announcements
     - test-top mode-change

Formal proofs
-------------

The proofs run SymbiYosys on the reduced build (``CGF_SMALL``, GF(2^5) with x^5+x^2+1), reading the RTL and a harness in ``dv/formal/<unit>`` through ``read_slang``. A harness drives the unit from free inputs, computes what the interface page or the specification says should happen with its own logic, and states each property as an immediate assertion of one expression. The bound checker of the unit carries the same property as concurrent SVA, so it also runs in Verilator in the unit and top tests. A task passes only when its sby status is PASS, and a failed, undecided or timed-out task fails its make target.

The solver lane of ``cgf_bch`` has no feedback, so its result depends only on the one syndrome word that entered it eight cycles earlier. The two algebraic tasks are therefore bounded runs that check the result of a free input word after the reset, at depth 10. In ``locate`` the harness places up to three distinct errors at or below a free length (in increasing order, because the syndrome does not depend on the order), computes S1, S3 and S5 with a shift-and-add multiplier of its own, and expects exactly that pattern back. In ``explain`` the syndrome and the length are free, and every success must name positions within the length whose syndrome is the input, with as many errors as the degree of the Peterson locator that the harness computes. The proofs cover one lane, since the 4 lanes of the reduced ``cgf_bch`` are copies of it.

``cgf_rxa`` is too wide for a solver at the line word, so its FAS compare is cut. The sby script puts a cut point on the hunt hit and on the count of wrong FAS bits at the locked position, which leaves free frame-level inputs in every cycle. The reference that follows hunt, presync, sync, OOF and LOF by counting words and frames is ``dv/checkers/cgf_rxa_frame_chk.sv``, the same module that the unit, top and regenerator testbenches bind into every ``cgf_rxa``. Its file carries the bind, so the harness only instantiates the aligner and holds reset in the first cycle, and the proof and the simulations check the same immediate assertions. The script fails the task unless it finds the cut wires and exactly nine assertions, so a bind that reads nothing cannot pass. LOF runs at the default of 2,568 frames, because the proof is by induction and does not have to reach the count. The receive mode and bypass are proved on ``cgf_rxa_mode`` alone, with free info word tags.

The syndrome invariant of ``cgf_itr`` (spec, "Crossing updates") is proved by induction rather than by a bounded run, because one block takes 404 cycles after ``syn_hand_c``. The harness keeps a shadow syndrome for one row and one column, both chosen freely at the start and then held, so the proof covers every row and column. A shadow starts from the loads of handoff A, B or C and the parity updates (with a GF(2^5) multiplier of the harness's own), and every bitmap write adds the syndrome of its flips. Between half-passes each stored syndrome must equal its shadow. Inside a half-pass the helper invariants add the work in flight. While a column-pass group is between stages 3 and 14, SC holds undos that the bitmap lacks. At stage 15 the owning syndrome is cleared while its bitmap write is one cycle away. For the crossing dimension, the accumulator entry holds flips that are not folded yet, scaled by alpha^(4j) for each group still to come. Further helpers tie the solver word and the results in flight to the stored syndrome, and the pipeline tags to the sequencer count. The bitmap is taken as ``cgf_itr`` sends it (``itr_flip_map``). The bounds check of ``cgf_rvt`` passes every position at the reduced size.

The ``cgf_csr`` harness assumes an APB4 master (setup before access, the request held while ``pready`` is low, ``pstrb`` zero on a read) and the power-up rule that both resets are low together for three clocks. Its main task also assumes that each reset input, once low, stays low for at least three clocks. Reset cycles are counted as on the interface page, with the edge that first samples a change as edge 1.

The delay ring's bank exclusion (a one-port bank of ``cgf_buf_delay`` never gets a read and a write in one cycle) depends on how far the read trails the write, which depends on the rate of the input words over the 5,800-cycle pace delay. We split it into two proofs in ``dv/formal/bufring`` that meet at one trail bound. The ``ring`` task holds the real ``cgf_buf_pace`` and ``cgf_buf_delay`` at full size, wired as in ``cgf_buf`` with free ``rxa_first`` and ``rxa_info_valid``, and RAM models whose read data are free. It proves that the write and read pointers equal the counts of writes and reads since reset modulo the 6,144-word ring (bank = count / 2,048 mod 3), that the pacing gives no read in the first 5,800 cycles after reset, and that no bank is selected for a read and a write in the same cycle. The last one assumes that in a cycle with both, the writes less the reads since reset lie between 2,048 and 4,096, so the write position is one or two banks ahead of the read position and never three. Together with ``a_pace_delay`` of ``formal-buf`` (every other read comes exactly 5,800 cycles after its ``rxa_first``), the reads before cycle t are the starts before t - 5,800, and the assumed trail is the starts of that window less the words still open.

The ``envelope`` and ``fixed`` tasks discharge that assumption. They run a model of the specification's arithmetic that holds no RTL. The info word starts of a fixed framing follow a pattern of 239 starts per 374-cycle period that repeats in every period, no real start is more than J = 32 cycles from its slot, and at most four words are started and not finished (the bound that ``a_open_range`` checks on ``cgf_rxa``). The model keeps no copy of the pattern. It counts pattern starts from the phase seen at the window's opening, and because the pattern repeats, the count at that phase in later periods must be the one seen at the opening, never above it earlier in a period and never below it later. With these counters the induction closes at depth 2. By hand, a span of 5,800 + 2J = 5,864 cycles is shorter than 16 periods, so it holds at most 16 x 239 = 3,824 starts, and a span of 5,800 - 2J = 5,736 cycles covers 15 full periods, so it holds at least 3,585. The ``fixed`` task proves exactly that range for the trail at every read, less the four open words at the bottom (3,581 to 3,824).

Frame slips enter the ``envelope`` task as a bounded error of the start count. A slip moves the frame position of the words after it by some number of words d. Against the fixed framing, the starts of a later span then gain the starts of d frame words at the span's end and lose those of d frame words at the slip. Over the 255 frame words, any two runs of d words differ by at most four starts for every d (``ring_slip.py`` in ``dv/unit/buf`` counts this on the frame layout in every run and stops if it finds more), because the 16 words without a start come in four runs of four (words 60 to 63, 124 to 127, 188 to 191 and 251 to 254). The model lets the lead of the real starts over the pattern stray by 4 x 16 = 64 starts beyond its jitter bound in either direction, which covers a slip in every one of the 16 frames of the span. It proves that the trail at every read lies between 3,453 and 3,952 words and inside the ring's 2,048 to 4,096, so 144 words are left at the top. The margin is not tight, because the model counts the error at both ends of the window. The ``cover`` task runs the model without slips on a small envelope (a 10-cycle period with 6 starts, J = 1, a 36-cycle delay and 12-word banks) and reaches a read that trails by its hand-counted maximum of 24 words at step 39, which also shows that the assumptions leave reads to check.

The bank exclusion is therefore proved for a line within its gearbox envelope, with up to one frame slip per frame, and with the open-word bound of ``cgf_rxa`` taken as given. A line that stops and restarts within the delay is not covered. Each whole period of pause takes 239 words off the trail, and in ``decode-cut`` (four periods) the checker saw it go down to 2,750 words in a cycle with both. With the earlier banks of 1,912 words a single slip broke the exclusion at the edge of the envelope, and ``test-buf-ring`` keeps that case (see "cgf_buf" above). With bunched gaps, the words of one period 32 cycles late and those of the period 15 later 32 cycles early, 4,079 line words fall into the 5,800 cycles before a read, and a slip among them that starts the frame four words early (skipping words 251 to 254) makes them carry 3,827 starts. In the unit runs of ``tb_buf`` the trail in cycles with both stayed between 3,648 and 3,766 words, the slip runs included, because ``tb_buf`` has no jitter and slips by 60 words.

The ownership proof of ``cgf_buf`` runs the whole buffer with its real delay ring pointers, run tracking, readout pipeline and block records. The pacing pulse ``buf_go`` is a cut point, so a read can come in any cycle that the ring allows, and ``dv/formal/bufmap/fv_ram_1p.sv`` replaces the one-port RAMs with a model whose read data are free except at two tracked ring positions, each holding what was last written there. Position A is any word. Position B is its run's word 0 when A belongs to a run that starts with word 0 in sync, because the cut of a decode comes from the readout of that word. The harness counts the ring positions itself and follows each tracked word from its write through the bank controls, the RAM and the readout stages to stage 10. The decode is not instantiated. It is replaced by its contract from the interface page and ``formal-itr``: row pass 1 of a slot begins (the start of its ownership), ``itr_blk_start`` comes only inside an uncut decode, ``itr_blk_decoded`` only for a decode, and ``buf_rd_start`` naming an owned slot cuts it, with ``itr_blk_done``, ``itr_blk_decoded`` and ``itr_blk_uncorr`` high in the next cycle. No flips are sent, so the bitmaps and the parity count drop out of the proof.

The timing that the proof cannot see is stated as assumptions, each taken from the specification.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Where it comes from
   * - The ring is never read empty (at least two words stored at a read), never holds more than 3,952 words, and a read and a write never meet in one bank
     - The ``envelope`` and ``ring`` tasks of ``formal-bufring``, inside the gearbox envelope with up to one slip per frame (SVA ``a_trail_max`` and ``a_bank_apart``). With a bound of 4,096 words (two banks) the induction of ``h_first`` does not close
   * - Row pass 1 begins only for the newest run of its slot, once that run holds words 0 to 1911 in sync
     - The ``syn_hand_ok`` rule of the interface page, since groups are issued only after an ok ``syn_hand_b``
   * - Row pass 1 begins while the run's word 0 is still unread
     - ``syn_hand_b`` follows line word 2,101 of the block by a few cycles. That line word comes at most 3,236 cycles after word 0 (eight gearbox periods, then 61 words with all 119 gaps, and 2J), and word 0 is read out ``CGF_D_RX`` = 5,816 cycles after it arrives
   * - Row pass 1 of a slot never begins while an older word of that slot is still ahead of its row fetch
     - "Monitoring" in the specification: row pass 1 of block b+3 starts at least 3,166 cycles after word 1911 of block b is read out
   * - No new run of a slot is written while a decode owns it
     - ``formal-itr`` (a decode ends ``CGF_DECODE_CYCLES`` after ``syn_hand_c`` or one cycle after a cut, and the next ``syn_hand_a`` cuts it), and the next block of a slot arrives two blocks later

The first, third and fourth rows hold inside the gearbox envelope only. Outside it the proof says nothing, and ``a_fetch_own`` of ``cgf_buf_chk`` still watches every row fetch in simulation.

.. list-table::
   :header-rows: 1
   :widths: 16 44 14 10 8 8

   * - Proof
     - Properties
     - Depth
     - Engine
     - CPU time
     - Make target
   * - ``cgf_bch`` control
     - Output valid exactly eight cycles after the input, outputs zero while not valid, a failure reports nothing, entries beyond the error count are zero, no reported degree above the length or above 30, degrees strictly increasing
     - unbounded
     - abc pdr
     - 28 s
     - ``formal-bch``
   * - ``cgf_bch`` locate
     - Every pattern of weight 0 to 3 within the length is located exactly (no failure, its weight, its sorted degrees)
     - bounded, 10 cycles
     - smtbmc yices
     - 25 s
     - ``formal-bch``
   * - ``cgf_bch`` explain
     - For any syndrome and length, a success names positions whose syndrome is the input, with as many errors as the locator degree
     - bounded, 10 cycles
     - smtbmc yices
     - 31 s
     - ``formal-bch``
   * - ``cgf_csr`` main
     - ``pready`` high exactly from cycle 2 after ``presetn`` rises to cycle 0 after it falls, the register side in reset from cycle 2 after ``presetn`` falls until cycle 2 after it rises, ``pslverr`` only in an accepted access, read data zero outside an accepted read, no register written outside an accepted access, a write of ``SCRATCH`` takes its byte lanes. Each ``INT_STATUS`` bit is the old bit, cleared by a write of 1, or the event, with the events and the samples of the datapath modelled from the interface page (an event wins over a clear in the same cycle, no event while either reset is held), and ``irq`` follows one cycle later. ``csr_fec_mode`` and ``csr_fec_lead`` move only with ``csr_fec_commit``, which follows an accepted commit, ``csr_fec_bypass`` follows ``FEC_CTRL.BYPASS`` from the cycle after the access, and no commit reaches a datapath in reset.
     - unbounded (induction, 12)
     - smtbmc yices
     - 7 s
     - ``formal-csr``
   * - ``cgf_csr`` pulse
     - With ``rst_n`` pulses of any width, the datapath is never in reset while the register side samples it, and no commit reaches it in reset
     - unbounded (induction, 12)
     - smtbmc yices
     - 2 s
     - ``formal-csr``
   * - ``cgf_rxa`` frame
     - Frame position, state and errored-FAS count equal the reference. Sync one frame after a hunt hit when that FAS is exact, hunt otherwise, hunt at the fifth FAS in a row with more than two wrong bits, ``sts_oof`` one cycle after the state, ``sts_lof`` set after 2,568 frame starts out of frame in a row and cleared after 2,568 in frame.
     - unbounded (induction, 4)
     - smtbmc yices
     - 7 s
     - ``formal-rxa``
   * - ``cgf_rxa`` mode
     - ``sts_fec_mode_rx`` changes only in the cycle after a block start, the mode tag of other words is the active mode, and the bypass tag is ``cfg_fec_bypass`` of the cycle before at a block start and the bypass taken there on every other word
     - unbounded (induction, 4)
     - smtbmc yices
     - 1 s
     - ``formal-rxa``
   * - ``cgf_itr`` with ``cgf_rvt``
     - Solver results, column parity updates, syndromes and ``buf_rd_start`` free, handoffs in the order that ``cgf_syn_chk`` checks. No group of a half-pass is in flight when the next half-pass issues, and every syndrome write-back, flip event, fold, solver result, veto and record write carries the running half-pass. The undos taken at a column-pass issue were announced three cycles earlier for that pass and group. A decoded block ends exactly ``CGF_DECODE_CYCLES`` after its ``syn_hand_c`` or one cycle after a cut, never later, and a cut leaves nothing in flight. The syndrome store and flip matrix are replaced by free outputs, since the schedule never reads them.
     - unbounded (k-induction, depth 3, with helper invariants)
     - smtbmc yices
     - 6 s
     - ``formal-itr``
   * - ``cgf_itr`` syndrome invariant
     - The syndrome store, accumulators and flip matrix of ``cgf_itr`` are real. Solver results are free, except that a success must name positions within the length whose syndromes add up to the word the lane was given eight cycles earlier. Undos, vetoes and ``buf_rd_start`` are free, and the handoffs and column parity updates come in the order of ``cgf_syn``. At every half-pass boundary and between blocks, the followed row and column syndromes equal their loaded values (handoffs and parity updates) plus the syndromes of every flip sent to the bitmap since handoff A. Within a half-pass the same holds once the work in flight is added, and each bitmap write holds exactly the group's flip events.
     - unbounded (k-induction, depth 2, with helper invariants)
     - smtbmc bitwuzla
     - 145 s
     - ``formal-itrsyn``
   * - ``cgf_buf`` pacing and bitmap
     - The pacing ring returns the ``rxa_first`` pulse of any chosen cycle exactly ``CGF_D_RX`` - ``CGF_RXA_LAT`` - 12 cycles later (the 12 cycles of the read pipeline follow it), with the ring RAM replaced by a model whose read data are free except at the one tracked word. A flip bitmap gives its one-port banks at most one of a fetch, an update read and an update write in a cycle, and every update write follows its own read in the cycle before, with any request pattern.
     - unbounded (k-induction, depth 3)
     - smtbmc yices
     - 3 s
     - ``formal-buf``
   * - ``cgf_buf`` delay ring
     - The write and read pointers equal the counts of writes and reads modulo the ring, no paced read comes in the first 5,800 cycles after reset, and no bank of the ring is selected for a read and a write in one cycle, given a trail of 2,048 to 4,096 words in a cycle with both. ``cgf_buf_delay`` and ``cgf_buf_pace`` at full size, RAM read data free.
     - unbounded (k-induction, depth 2)
     - smtbmc yices
     - 1 s
     - ``formal-bufring``
   * - Gearbox envelope with slips
     - For every window of 5,800 cycles under the gearbox envelope (a pattern of 239 starts repeated every 374 cycles, J = 32, at most four open words) and up to 16 frame slips of four starts each, the starts of the window less the open words at its end lie between 3,453 and 3,952, and so between 2,048 and 4,096. A model of the specification, with no RTL.
     - unbounded (k-induction, depth 2)
     - smtbmc bitwuzla
     - 23 s
     - ``formal-bufring``
   * - Gearbox envelope, fixed framing
     - The same model without slips: the trail lies between 3,581 and 3,824.
     - unbounded (k-induction, depth 2)
     - smtbmc bitwuzla
     - 22 s
     - ``formal-bufring``
   * - Envelope cover
     - The same model without slips on a small envelope reaches a read that trails by its hand-counted maximum of 24 words (step 39).
     - bounded, 50 cycles
     - smtbmc yices
     - 12 s
     - ``formal-bufring``
   * - ``cgf_buf`` bitmap ownership
     - At the row fetch of every word, the fetch goes only to the word's own slot, ``buf_rd_start`` comes in that cycle exactly when the word is a word 0 in sync, with its slot, and a slot that an uncut decode owns is never fetched. At stage 10 a mask is applied only to a word of the run that the last ``itr_blk_start`` of its slot recorded, after an ``itr_blk_done`` with ``itr_blk_decoded`` high. Reads, info words, tags and the decode contract are free within the assumptions above.
     - unbounded (k-induction, depth 2, with helper invariants)
     - smtbmc bitwuzla
     - 78 s
     - ``formal-bufmap``

The CPU times were measured task by task on a loaded 8-core machine, and the targets took 86 s (``make formal-bch``), 11 s (``make formal-csr``) and 9 s (``make formal-rxa``) of CPU time, 106 s together. The wall-clock time was about three times as long. ``make formal-itrsyn`` took 145 s of CPU time (user and system) and 142 s of wall time on its own. ``make formal-bufring`` took 61 s of CPU time (user and system) for its four tasks at a load of about 12. ``make formal-bufmap formal-buf`` took 81 s of CPU time and 185 s of wall time at a load of about 11 on 8 cores, 78 s of it the ownership task. Each task has a wall-clock timeout of 900 seconds for ``cgf_bch`` and 600 for the others. These are loose because other builds share the machine: at a load of 40 on 8 cores the main ``cgf_csr`` task once took 319 s of wall time and 35 s of CPU time.

The SVA counterparts are in ``cgf_bch_chk`` (``a_degree`` at both sizes, and ``a_located`` at the reduced size, which looks the syndrome up in a table of every pattern of weight 3 or less), ``cgf_csr_chk`` (``a_ready_cycles``, ``a_nothing_taken``, ``a_commit_source``, ``a_mode_with_commit``, ``a_bypass_write``, ``a_status_rule``, which takes the events from the design), ``cgf_rxa_chk`` (``a_mode_at_start``, ``a_bypass_start``, ``a_bypass_held``) and ``cgf_buf_chk`` (``a_wr_pointer``, ``a_rd_pointer``, ``a_go_quiet`` and ``a_bank_apart`` for the ring task, ``a_trail_max`` in every cycle with a read and ``a_trail_min`` in every cycle with a read and a write for the envelope task). The per-bank ``a_bank_port`` of the ring task is ``a_bank_apart`` taken through the bank decode, so it has no separate counterpart. ``cgf_buf_chk`` also carries the ownership properties as ``a_fetch_slot``, ``a_rd_start_word``, ``a_fetch_own`` and ``a_apply_decoded``. It keeps the tags of every word in the ring, so it checks every row fetch rather than a tracked one, and its ownership starts with the first row pass 1 group that reaches the buffer. The frame task needs no counterpart, because its assertions are those of ``cgf_rxa_frame_chk`` (``a_frame_sync``, ``a_oof``, ``a_lof``, ``a_valid``, ``a_word``, ``a_state``, ``a_reference``, ``a_lof_count``, ``a_run_bound``), which every simulation of ``cgf_rxa`` runs as well. ``cgf_itr_chk`` carries the syndrome invariant as ``a_syn_inv`` at both sizes. It mirrors the handoff loads and parity updates, adds the syndrome of every flip that leaves for the bitmap, and compares all of SR and SC with the sums in the cycle after each fold. The ``locate`` property has no counterpart at full size, where the table would not fit, and ``tb_bch`` checks it there against the C model.

Every proof was seen to fail once on a planted fault in a copy of the RTL below ``build/``: the second quadratic root without S1 (``locate`` and ``explain``), a length check one too generous (``control``), a clear that beats the event and ``pready`` taken from the reset output (``main``), OOF after four errored FAS and LOF one frame early (``frame``), and the mode register loading at every frame start (``mode``). Since the frame reference became the bound ``cgf_rxa_frame_chk``, the ``frame`` task has failed on three more such faults: a FAS in sync taken as good only with fewer than two wrong bits (``a_state``), presync accepting a FAS with wrong bits (``a_frame_sync``, ``a_state``) and the LOF counter ending one frame early (``a_lof``, ``a_lof_count``). The first of them also stopped ``test-rxa`` at ``a_state``.

The ``pulse`` task found a fault in the reset sequencer. After power-up with both resets low to cycle 2, ``rst_n`` low in cycles 4 and 5, high in cycle 6 and low again from cycle 7 left the datapath in reset in cycle 8 while ``csr_dp_hold`` was low, so the register side sampled a datapath in reset. The hold was taken from synchronizer stage 1 and chain stage 4 only, so a reset input that changed again within three clocks opened the hold early. The hold now ends only when every stage of the chain has seen the release, and the task passes.
The scheduler and buffer proofs were seen to fail on faults planted in copies of the RTL: a cut that leaves the pipeline valid bits set (``formal-itr``), a row syndrome clear that skips lane 3 (``formal-itrsyn``, induction fails on ``h_own``), a bitmap read that ignores a pending write and a pacing shift by two (``formal-buf``). The same lane-3 fault fires ``a_syn_inv`` of ``cgf_itr_chk`` in ``tb_itr`` at cycle 1,151 of the reduced build and at cycle 3,165 of the full one. A bounded run of the ``formal-itrsyn`` harness on that fault fails ``h_own`` at step 20.
The ``ring`` task of ``formal-bufring`` failed its induction step on three faults planted in copies below ``build/``: each bank's read selected by the write bank (``a_bank_port``), the read offset wrapping one word early (``a_rd_pointer``) and the pacing ring going live one word early (``h_pace_idle``). The last one also fires ``a_go_quiet`` in the reduced ``tb_buf``, 5,736 cycles after reset. With the earlier banks of 1,912 words, the ``envelope`` task (then without slips) failed its induction step at ``a_trail_max`` with J = 93 and with the pinned count allowed one start more earlier in a period. With slips it fails its induction step at ``a_trail_max`` when given 1,912-word banks (``-G BankWords=1912``) or 35 slips instead of 16, and passes with 34. A bounded run of the small envelope with J = 3, whose span then exceeds four periods, found a read that trails by more than two banks at step 43. The ``cover`` task failed on an envelope whose period count could never reach its total, so that no period could end, a fault under which the ``envelope`` task still passes.

``formal-bufmap`` was seen to fail on three faults planted in copies of ``cgf_buf_readout`` below ``build/``. With ``buf_rd_start`` registered from stage 4 instead of stage 3, so that the cut comes one cycle after the block's first row fetch, the bounded task of ``dv/formal/bufmap/bufmap.sby`` (depth 14, enough for one word's write, read and readout stages, and not part of ``make formal``) fails ``a_rd_start`` at step 9. With the fetch select taken from the slot of stage 3, it fails ``a_fetch_slot`` at step 9. With the record match ignoring the run base, the induction fails ``a_apply`` on a word of an older run of the slot that meets a newer record, done and decoded. The last fault needs a whole block before a decode can start, so it was only seen in the induction step. In ``tb_buf`` at the reduced size (seed 6, random gaps with a resync) the first fault stops at ``a_rd_start_word``, while the second passes, because the FEC lanes at the end of each frame keep the reads of two blocks several cycles apart, so stages 3 and 4 hold the same slot at every row fetch of real traffic. A cover run of a copy of the harness in which a decode may start on a run shorter than a block reached a cut at the row fetch of word 0 (step 9), a later word of the cut block at its row fetch (step 11) and a mask applied after a decoded result (step 17), so the assumptions leave these cases open.

The bitmap ownership proof takes the bank exclusion and a trail of at most 3,952 words as assumptions, which ``formal-bufring`` proves inside the gearbox envelope, and it covers the row fetches of the readout only. The parity count fetches after a block's readout are kept away from the next decode of the slot by the timing of the specification alone, which ``a_par_count_done`` checks in simulation. An earlier induction proof of the bank exclusion, with the real ``cgf_buf_delay`` and the starts and reads held to the envelope in one harness, stayed undecided after 600 s, because it had to relate window counts at phases that depend on a free phase. The split into ``ring`` and ``envelope`` above replaces it. The syndrome invariant is proved at the reduced size only. At full size it is checked by ``a_syn_inv`` and against the C model and the testbench reference in ``test-itr``. A record write for a column result can still land one cycle after a cut, which is harmless because column pass 1 of the next block rewrites every record before it is read, so ``formal-itr`` exempts that cycle.

Coverage
--------

Coverage is taken from the test builds themselves, so ``make test`` builds every unit and top testbench once, with ``--coverage-line --coverage-user``, and every test run writes its own coverage file (``+verilator+coverage+file+``) to ``build/coverage``. ``make coverage`` runs ``make test`` and then ``scripts/coverage_report.py``, which merges the files of all runs with ``verilator_coverage --write`` into ``build/coverage/merged.dat`` and prints the figures. ``make ci`` runs ``make coverage`` in place of ``make test``. ``COVERAGE=0`` gives plain builds, and the report then fails because it finds no coverage files.

Each build instruments only the RTL it is responsible for. The Verilator control files in ``dv/coverage`` turn coverage off by file. ``testbench.vlt`` is read by every build and turns off everything below ``dv/``, which drops the line points of the testbenches and checkers but keeps the cover properties. ``top.vlt`` turns off the seven large units in the two top builds, because their own testbenches reach them far more often and the top builds would pay for every point in their build and in all 59 top and regenerator runs. ``txf.vlt`` and ``rvt.vlt`` turn off the encoder in ``test-txf`` and the scheduler in ``test-rvt``, which ``test-enc`` and ``test-itr`` collect. The files merge by source file, line and column, so a unit collected in several builds counts once, with the hits of all of them.

.. list-table::
   :header-rows: 1

   * - Build
     - Instruments
   * - ``test-top``, ``test-regen``
     - ``rtl/top`` (``cgf_core``, both tops, ``cgf_regen_link``), ``cgf_rxa``, ``cgf_txf``, ``rtl/scr``, ``cgf_pm``, ``cgf_csr``, ``rtl/lib`` and the functions of ``rtl/include``
   * - ``test-syn``, ``test-itr``, ``test-bch``, ``test-rs``, ``test-buf``, ``test-enc``
     - their own unit, with ``rtl/include`` and ``rtl/lib`` where they use them, in the full build (the reduced builds of ``test-bch``, ``test-itr``, ``test-rvt`` and ``test-buf`` are plain)
   * - ``test-rvt``
     - ``cgf_rvt`` and ``rtl/lib`` (the full build also holds ``cgf_itr``, not instrumented)
   * - ``test-txf``
     - ``cgf_txf``, ``rtl/scr`` and ``rtl/lib`` (it also holds ``cgf_enc``, not instrumented)
   * - ``test-rxa``, ``test-mode``, ``test-csr``, ``test-pm``
     - their own unit (``test-mode`` the two mode units, ``test-pm`` also ``cgf_buf_rs``)

Verilator does not apply a file's ``coverage_off`` to every inclusion of a shared include file, so the top builds still carry the points of ``rtl/include``. The GF tables among them are excluded below, and the functions are reached in the unit builds.

Verilator puts a line point on every block of statements, with the lines of its statements, and a branch point on each arm of an ``if``, a ``case`` and a ``?:``. A source line counts as covered when a block holding one of its statements ran, and a branch when its arm was taken. Instances of one module are merged. A continuous assignment without ``?:`` has no point, so the purely structural files (``cgf_core.v``, both tops, ``cgf_bch.v``, ``cgf_rs.v``, ``cgf_rxa.v`` and ``cgf_rxa_scr.v``) have none, and the ``top`` group holds only ``cgf_regen_link``. Points are grouped by the folder under ``rtl/``, so ``cgf_core`` and both tops form the group ``top`` and the shared functions and tables of ``rtl/include`` a group of their own.

The report fails when a coverage file is missing, empty or holds no RTL point, when it cannot parse a line of a file, when a shipped unit has no points, when a line or branch figure of a shipped unit or of the whole design is below 90%, when a cover point has no hits and the exclusion list does not name it, or when an exclusion matches no point. It writes the uncovered lines and branches of every group to ``build/cov_gaps.txt``. ``COV_FIGURES=advisory`` prints a figure below 90% as FAIL without failing the target, and the other checks still fail it.

The rows of ``buf``, ``syn`` and the whole design below come from the coverage report of the CI run of b2dea83 (6 cores, see "CI time"), after the RS record store, the delay ring banks and the handoff rule changed. The other rows are the same in that report. The cover point hits further down are from the earlier run described next, and the CI run hit every cover point again. The figures below are those of one ``make -j2 coverage`` of this tree with the committed exclusions. Every test passed, and the run took 4,048 CPU seconds and 56 minutes of wall time on the shared machine, with some of the unit builds served by the compiler cache. Every shipped unit and the whole design are above 90% for lines and for branches, so the report passes. A figure below 90% fails ``make ci`` (``COV_FIGURES=required``, the default). Toggle and expression coverage are not collected. The ``rs`` row and the whole design were brought up to date afterwards from ``make test-rs`` alone, when the encoder's window flags were registered and the Forney entry became a one-hot, because no other build instruments ``rtl/rs``.

.. list-table::
   :header-rows: 1

   * - Group
     - Lines
     - Branches
   * - ``bch``
     - 112 of 112 (100.0%)
     - 18 of 18 (100.0%)
   * - ``buf``
     - 303 of 305 (99.3%)
     - 194 of 194 (100.0%)
   * - ``csr``
     - 123 of 123 (100.0%)
     - 52 of 52 (100.0%)
   * - ``enc``
     - 128 of 128 (100.0%)
     - 70 of 70 (100.0%)
   * - ``include``
     - 10 of 10 (100.0%)
     - 2 of 2 (100.0%)
   * - ``itr``
     - 231 of 231 (100.0%)
     - 74 of 74 (100.0%)
   * - ``lib``
     - 5 of 5 (100.0%)
     - 12 of 12 (100.0%)
   * - ``pm``
     - 156 of 156 (100.0%)
     - 53 of 54 (98.1%)
   * - ``rs``
     - 140 of 140 (100.0%)
     - 144 of 144 (100.0%)
   * - ``rvt``
     - 84 of 84 (100.0%)
     - 66 of 66 (100.0%)
   * - ``rxa``
     - 136 of 136 (100.0%)
     - 130 of 130 (100.0%)
   * - ``scr``
     - no points
     - 4 of 4 (100.0%)
   * - ``syn``
     - 134 of 134 (100.0%)
     - 124 of 124 (100.0%)
   * - ``top``
     - 18 of 18 (100.0%)
     - 18 of 18 (100.0%)
   * - ``txf``
     - 87 of 87 (100.0%)
     - 88 of 88 (100.0%)
   * - whole design
     - 1,667 of 1,669 (99.9%)
     - 1,049 of 1,050 (99.9%)

The uncovered points left are two lines of ``cgf_buf`` (the parity count stalled while it fetches) and one branch of ``cgf_pm`` (the saturation of the corrected-bit count). ``make coverage`` lists them, unit by unit, in ``build/cov_gaps.txt``. The two branches of ``cgf_itr`` that were open before, a rejected handoff C whose report waits one cycle behind a cut, are reached by the cut at handoff C of ``test-itr`` (see "cgf_itr"). The product reaches that cycle when the readout of a paused block starts in the cycle of its handoff C. The same report behind a block that finishes cannot occur, because the next block's handoff A cuts any decode still running. ``cgf_rvt`` and ``cgf_bch`` have no uncovered point.

Every cover point of the table above has a cover property. The hits are summed over instances and runs, so a property on a lane counts every lane.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``C1_hunt``
     - 99,027
   * - ``C1_lof``
     - 8
   * - ``C1_oof``
     - 48
   * - ``C1_oom``
     - 43
   * - ``C1_presync``
     - 417,731
   * - ``C1_sync``
     - 4,074,274
   * - ``C2_fail_beyond_length``
     - 27,554
   * - ``C2_fail_cubic_roots``
     - 1,431,577
   * - ``C2_fail_d0_mismatch``
     - 1,753
   * - ``C2_fail_no_quad_root``
     - 930
   * - ``C2_fail_non_cube``
     - 1,030
   * - ``C2_success_v0``
     - 9,519,748
   * - ``C2_success_v1``
     - 174,469
   * - ``C2_success_v2``
     - 87,054
   * - ``C2_success_v3``
     - 137,530
   * - ``C3_firm``
     - 49,030
   * - ``C3_reverted``
     - 9,908
   * - ``C3_veto``
     - 480
   * - ``C3_veto_pass_7``
     - 16
   * - ``C4_cut``
     - 6
   * - ``C4_uncorrectable``
     - 131
   * - ``C5_abandon_later``
     - 3
   * - ``C5_abandon_row_pass_1``
     - 3
   * - ``C6_mfas_wrap``
     - 32
   * - ``C7_longest_span``
     - 9
   * - ``C7_rx_minus_32``
     - 11,507
   * - ``C7_rx_plus_32``
     - 16,062
   * - ``C7_shortest_span``
     - 11
   * - ``C7_tx_minus_32``
     - 10,690
   * - ``C7_tx_plus_32``
     - 16,033
   * - ``C8_preset_alone_traffic``
     - 2
   * - ``C8_rst_alone_decode``
     - 5
   * - ``C8_rst_alone_info``
     - 4
   * - ``C8_rst_alone_readout``
     - 5
   * - ``C9_apb_after_preset``
     - 68
   * - ``C9_client_after_rst``
     - 52
   * - ``C9_line_after_rst``
     - 51
   * - ``C10_discard``
     - 67
   * - ``C10_early_frame_start``
     - 3,637
   * - ``C10_underrun``
     - 7,624
   * - ``C11_col1022``
     - 605
   * - ``C11_col153_row1``
     - 1
   * - ``C11_row0_col154``
     - 3
   * - ``C11_row1015``
     - 461
   * - ``C12_full_group``
     - 1
   * - ``C13_rx_to_rs``
     - 18
   * - ``C13_rx_to_sf``
     - 1
   * - ``C13_tx_to_rs``
     - 16
   * - ``C13_tx_to_sf``
     - 1
   * - ``C13_vote_errored``
     - 205

Exclusions are kept in ``dv/coverage/exclusions.txt``, one line range each with its reason. They cover the generated GF tables, whose functions show no hit in any build although the solver, the syndrome unit and the scheduler look them up at run time, the constant functions that are only called at elaboration to build a localparam or to decide a generate branch, and one shared function that no module calls. Apart from the constant tables, no code that the product runs is excluded, and no whole unit or file. An exclusion that matches no point fails the report, so the list cannot go stale.

The cost was measured on this tree. Every testbench was built twice from an empty compiler cache (``CCACHE_DISABLE=1``), once as above and once with ``COVERAGE=0``, on the shared machine at a load average of 14 to 25 on 8 cores. Build CPU is user plus system time of the verilation and the compile. Under that load single figures spread by 15 to 20%, and the terminal build even came out faster with coverage.

.. list-table::
   :header-rows: 1

   * - Build
     - Plain CPU s
     - Coverage CPU s
   * - ``test-top`` (terminal)
     - 455
     - 424
   * - ``test-regen``
     - 433
     - 455
   * - ``test-bch`` full
     - 41
     - 146
   * - ``test-bch`` reduced (now plain)
     - 34
     - 45
   * - ``test-buf`` full
     - 126
     - 166
   * - ``test-buf`` reduced (now plain)
     - 51
     - 78
   * - ``test-itr`` full
     - 137
     - 190
   * - ``test-itr`` reduced (now plain)
     - 54
     - 64
   * - ``test-rvt`` full
     - 103
     - 112
   * - ``test-rvt`` reduced (now plain)
     - 40
     - 49
   * - ``test-syn``
     - 64
     - 98
   * - ``test-rs``
     - 71
     - 88
   * - ``test-enc``
     - 40
     - 66
   * - ``test-txf``
     - 40
     - 40
   * - ``test-rxa``
     - 58
     - 71
   * - ``test-pm`` (both builds)
     - 119
     - 141
   * - ``test-csr`` (both builds)
     - 44
     - 64
   * - ``test-mode``
     - 16
     - 24
   * - all builds
     - 1,926
     - 2,321

Runs were compared side by side. Three top tests (``clean-spread``, ``ber-threshold``, ``pm-random``) and two regenerator tests (``conv-sf-sf``, ``jitter``) took 93.7 CPU s instrumented against 87.0 plain (+7.5%), and the runs of ``test-syn``, ``test-itr``, ``test-rvt``, ``test-buf``, ``test-csr``, ``test-mode``, ``test-pm``, ``test-rxa`` and ``test-enc`` took 193 against 155 (+38 s). The report takes 6 CPU s. Taken over the 2,300 CPU s of top and regenerator runs of the last CI run, and with the reduced builds instrumented as in the table, coverage added about 395 s of builds, 170 s of top runs, 40 s of unit runs and 6 s of report, about 10 CPU minutes in all. That is above the 8 minutes we aimed at, and the figures were taken under a load that inflates CPU time (``test-csr`` built in 29 CPU s here against 21 for its whole target in the last CI run).

The split follows from these figures. A unit pays 15 to 65% more in its own build, the reduced builds included, while the top builds, which leave the large units out, cost the same within the spread. The top builds instrument only small units, so their runs lose 7.5%. An instrumented top build of the large units was not measured on this tree. On an older tree, one that instrumented everything was stopped after more than 1,900 CPU s (see "CI time").

The ``cgf_bch`` full build pays most (+105 s). The solver looks up the GF(2^10) tables of ``rtl/include`` in every lane, and Verilator 5.052 does not apply a ``coverage_off`` to an include file that is read more than once, so the table entries are instrumented at every call. The reduced builds are built plain. Instrumented, they reached no point of the full design that the full builds missed (the figures were the same without their files) and cost 57 s more. The figures of the table above were taken with them instrumented, so the builds now add about 340 s and coverage about 9 CPU minutes in all.

The mutant copies (``make mutants``) keep ``COVERAGE=1``, so that they build with the same flags as the CI builds and ccache serves them the objects that a one-line change leaves alone. A copy then pays for coverage only in the few files it recompiles and in its short run.

Elaboration check
-----------------

``make elab`` shows that both tops elaborate with every module present and every parameter resolved, and that the netlist has no latch, combinational loop, undriven net or net with two drivers. It works in three levels, so that no Yosys run holds the whole flat design. Every unit that ``cgf_core`` instantiates is read by ``read_slang`` as its own top and goes through ``syn/elab_check.ys``, which runs ``hierarchy -check``, ``proc -noopt``, ``opt_clean`` and ``check -assert`` and asserts that no latch cell is left. Yosys ``check`` finds a loop only inside one module, so each unit is then cut down by ``syn/elab_comb.ys`` to its paths from inputs to outputs. Every flip-flop is deleted, everything outside the input cone of the outputs is deleted, and the register outputs that are left without a driver get a free value. ``cgf_core`` is then read with its units as black boxes, which are replaced by these path modules, and it is checked before and after ``flatten`` (``syn/elab_loops.ys``). The core is cut down the same way, and each top is checked around it. A loop through a unit boundary is found at the core, and a loop through the core boundary at the top.

The units and the core are elaborated at their own defaults. ``cgf_core`` passes ``CGF_LOF_FRAMES`` to ``cgf_rxa`` and both tops pass it to the core, so each level asserts that every black box with that parameter has the default of 2,568. ``read_slang`` puts every parameter of a black box's module on its cell, and the path modules take none, so the recipe strips them with ``awk`` before the check.

The check was seen to fail on faults planted in copies of the tree below ``build/``, each rerunning only the levels above the changed file:

- a latch in ``cgf_csr_loop`` (``tx_line_valid`` from an ``always @*`` without ``else``),
- an undriven ``tx_line_data`` in ``cgf_csr_loop``,
- a second driver of ``loop_line_en`` in ``cgf_core``, reported on ``csr_loop_client``,
- a loop through ``cgf_csr_loop``, made in ``cgf_core`` by feeding ``tx_line_valid`` back into ``txf_line_valid``,
- a loop through the core, made in ``cgf_term_top`` by feeding ``s_axis_tready`` back into ``s_axis_tvalid``,
- ``cgf_term_top`` giving the core ``CGF_LOF_FRAMES`` = 24.

A second driver that is a constant is resolved by ``read_slang`` with a warning before any check runs, so neither this check nor the flat run of each top that it replaced reports it. A loop that drives nothing is removed by ``opt_clean`` and is not reported.

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - When
     - Status
   * - ``lint``
     - Verilator ``-Wall`` and slang on the terminal and regenerator builds, slang on each unit, and Verilator on each unit or reduced size that the two builds do not already check (see "Mutant tests and unit lint"), waivers with reasons, and the Verible format of every RTL module and include file at the formatter's defaults (``lint-format``). The generated include files go through the formatter in their scripts (``scripts/gen_gf_tables.py``, ``scripts/gen_itr_xor.py``).
     - CI
     - passing
   * - ``test``
     - Every ``test-*`` target above
     - CI
     - passing
   * - ``elab``
     - Yosys, unit by unit and then the core and both tops (see "Elaboration check"): every module and parameter resolved, no latch, combinational loop, undriven or multiply driven net
     - CI
     - passing
   * - ``coverage``
     - ``test``, then line and branch coverage merged from its runs (the test builds are the instrumented ones), 90% of each shipped unit and of the whole design for each, and the cover points above
     - CI, in place of ``test``
     - passing (see "Coverage")
   * - ``formal``
     - The SymbiYosys proofs of "Formal proofs" above (``formal-bch``, ``formal-csr``, ``formal-rxa``, ``formal-itr``, ``formal-itrsyn``, ``formal-buf``, ``formal-bufring``, ``formal-bufmap``). Each property also runs as SVA in Verilator.
     - CI
     - passing
   * - ``mutants``
     - The one-line RTL faults of ``dv/mutants/mutants.tsv``, each against its test. 31 were drawn, and M14 left the table when the running row sum of ``cgf_syn_rows`` removed its line, so 30 remain.
     - CI, a unit's share from the landing where its tests first pass
     - passing
   * - ``threshold``, ``bound-check``, ``top-2000``, ``top-lof-full``
     - The threshold and bound runs above
     - outside CI
     - see the rows above
   * - ``top-far-restart``, ``top-four-restarts``
     - All 16 seeds of ``far-restart`` and all 8 of ``four-restarts`` (see "Terminal top")
     - outside CI
     - passing

CI time
~~~~~~~

``make ci`` runs ``lint``, ``test`` with its coverage report, ``elab`` and ``formal``, then ``mutants``. The first four rows below were taken before coverage joined CI, the last two with it. ``.ci/run`` installs what the checks use and calls ``make ci`` with one job per core, at most eight. Its budget is about 100 CPU minutes (user plus system time of the whole run, package installs included) and 30 minutes wall on 8 cores from a cold compiler cache, and it must finish within 70 minutes on 2 cores.

.. list-table::
   :header-rows: 1

   * - Tree
     - Cores
     - Wall (min)
     - CPU (min)
   * - before the cuts below (make ``-j4``, no ccache on the machine for its first part, a machine load of 16 to 20)
     - 8
     - 127
     - 185
   * - 6896519, with the cuts of this section except the last
     - 6 (``taskset -c 2-7``)
     - 19.6
     - 111
   * - 3eae3f0, as 6896519 but for the known failure of ``slip``
     - 2 (``taskset -c 0,1``)
     - 55.3
     - 109
   * - ef8d16d, with the rolled loops in the ``cgf_rs``, ``cgf_itr`` and ``cgf_rvt`` testbenches
     - 6 (``taskset -c 2-7``)
     - 17.8
     - 96.5
   * - 89425d3, with coverage in ``make ci``, the -O1 unit builds and the ``decode-cut`` tests
     - 6 (``taskset -c 2-7``)
     - 24.3
     - 117.8
   * - 89425d3
     - 2 (``taskset -c 0,1``)
     - 57.1
     - 107.7
   * - 4ce29e2, with the syndrome invariant proof, the C11 and C12 cases, the six regenerator RS tests and the registered RS encoder flags
     - 6 (``taskset -c 2-7``)
     - 29.8
     - 110.3
   * - 4ce29e2
     - 2 (``taskset -c 0,1``)
     - 52.2
     - 102.2
   * - 9610de7, with the mutant rows on the reduced tests, without the unit lint runs that ``lint-term`` and ``lint-regen`` repeat, and with the shorter package install
     - 2 (``taskset -c 6,7``)
     - 46.8
     - 77.4
   * - 6663a43, the tree before those cuts, run on the same cores right after it
     - 2 (``taskset -c 6,7``)
     - 38.0
     - 74.2
   * - ca6a30d (9610de7 with documents only), right after that
     - 2 (``taskset -c 6,7``)
     - 35.1
     - 69.7
   * - b2dea83, with the two buffer proofs, the RS record store keyed by ring position, the 2,048-word delay banks, the whole-block handoff rule and their tests
     - 6 (``taskset -c 0-5``)
     - 12.6
     - 72.0
   * - b2dea83, side by side with the row above
     - 2 (``taskset -c 6,7``)
     - 35.8
     - 71.0
   * - e28eb3f, with the encoder's synchronous clear, compiler cache taken from an unfinished run of 45c571f, on a machine at a load of 10 to 28 from layout runs beside it
     - 8
     - 22.8
     - 151.8
   * - 9139823, with the delay ring carrying each word's mode and bypass and the four top and regenerator tests of two blocks in a row without a slot, beside one layout run with four threads and ``make synth-buf`` on the other cores
     - 6 (``taskset -c 2-7``)
     - 16.7
     - 78.3

Each row is one ``.ci/run`` on a clean clone with an empty HOME, and every run passed. The run of e28eb3f shared the machine with layout runs that kept its load far above its own jobs, so its CPU time is not comparable with the other rows. The rows of ef8d16d, 6896519 and 3eae3f0 name trees of an earlier line of work that was merged into this one as a whole, so those commits are not in the history. The runs on 6 and 2 cores were made side by side on disjoint cores of one 8-core machine, so the 8-core figure was taken with 6. From run to run the CPU time spreads by about 10%. The run of e28eb3f was timed recipe by recipe, and the table below gives each target's CPU time. Targets run side by side, so the wall column is the sum of the wall times of a target's own recipes, which overlap with the other targets. The mutants run alone at the end.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU s
     - Recipe wall s
   * - ``test-top`` and ``test-top-lof`` (build 302 s, 45 runs 1,911 s)
     - 2,213
     - 2,090
   * - the unit and model test targets (``test-*`` other than the tops)
     - about 1,440
     -
   * - ``mutants`` (30 copies, all killed)
     - 986
     - 202
   * - ``test-regen`` (build 295 s, 15 runs and the model self-test)
     - 696
     - 704
   * - ``elab``
     - 247
     - 247
   * - ``lint``
     - 136
     - 137
   * - ``formal``
     - 53
     - 55

The unit and model figure is what is left of the run's total once the other targets and the package installs (about 20 CPU s) are taken off, because the recipes of the mutant copies run the same commands. The figures further down, target by target, were taken before the last cuts, on a loaded machine. The unit build levels of "Optimization levels of the unit builds" came after this run. In working-tree runs they took 190 CPU seconds off ``test-enc``, ``test-txf``, ``test-rs``, ``test-buf`` and ``test-pm`` together and 62 off the mutants of those units, and ``.ci/run`` has not been timed again since.

The run of 89425d3 on 6 cores was timed recipe by recipe as well. Its 7,067 CPU seconds split as follows: the 47 terminal top runs 2,104 s (``mode-rs-sf`` 214 s and ``lead-62`` 198 s the most, and the ten tests of a commit-driven mode change 1,230 s together), the 16 regenerator runs 813 s (``rs-join``, ``rs-join-mf``, ``mode-change``, ``conv-sf-rs`` and ``conv-rs-rs`` about 125 s each), ``mutants`` 1,341 s, ``elab`` 327 s, ``lint`` 192 s, ``formal`` 67 s, the package installs 51 s, and the Verilator builds of every testbench with the unit and model runs the remaining 2,172 s. Against the run of ef8d16d the mutants cost 355 s more, because the copies now rebuild instrumented testbenches, and the top runs 193 s more (coverage counters and the two ``decode-cut`` tests). A plain and an instrumented build of the regenerator testbench took 19.1 and 21.1 CPU seconds for ``conv-sf-sf``.

The run of 4ce29e2 on 6 cores took 6,618 CPU seconds and was timed recipe by recipe the same way: the 47 terminal top runs 1,975 s, the 22 regenerator runs with the model self-test 966 s, ``mutants`` 978 s, ``formal`` 230 s (``formal-itrsyn`` about 145 s of it), ``elab`` 261 s, ``lint`` 177 s, the package installs 43 s, and the Verilator builds with the unit and model runs the rest. The mutant recipe starts make in each copy, and the shell wrapper logs those inner recipes as well, so the mutant figures of this table and of the run of 89425d3 can count part of the copies' builds twice. Timed as one process, ``make mutants`` took 383 to 428 CPU seconds in working trees.

The targets outside the two top testbenches were then cut without dropping a check. The table gives the CPU time (user plus system) of each make target before and after, each run from an empty build folder and an empty compiler cache, one target after the other in the order of the table, so that a target finds the Verilator run-time objects of the targets above it in the cache as it would in CI. The machine was shared (load about 18 on 8 cores), and under that load the figures spread by about 20%. Where no "before" run of that kind exists, the note says where the figure comes from.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU s before
     - CPU s after
     - Wall s after
     - Note
   * - ``test-mode``
     - 18
     - 16
     - 27
     -
   * - ``test-csr``
     - 24
     - 21
     - 34
     -
   * - ``test-enc``
     - 43
     - 41
     - 57
     -
   * - ``test-txf``
     - 54
     - 57
     - 110
     - compiles the model library that the later targets link
   * - ``test-rxa``
     - 86
     - 69
     - 121
     -
   * - ``test-bch``
     - 69
     - 85
     - 158
     - the same runs (7 s), so the difference is in the build and within the spread
   * - ``test-rs``
     - 163
     - 162
     - 295
     - most of it the compile of 64 MB of generated C++ at -O0
   * - ``test-syn``
     - 84
     - 56
     - 92
     -
   * - ``test-pm``
     - 144
     - 129
     - 182
     - about 50 s of it the runs of 2.2 million cycles per seed
   * - ``test-rvt``
     - 298
     - 232
     - 314
     - before from an earlier pass with the model library but the default -Os
   * - ``test-itr``
     - 359
     - 299
     - 275
     - as ``test-rvt``
   * - ``test-buf``
     - 185 and the runs
     - 149
     - 135
     - before from the per-recipe timing of a cold ``make -j4 ci`` without a compiler cache, builds only
   * - ``test-asap7-ram``
     - 29
     - 22
     - 21
     - before as ``test-buf``
   * - ``test-model``
     - 81
     - 78
     - 81
     - not changed, before as ``test-buf``
   * - ``elab``
     - 637
     - 246
     - 521
     - before as ``test-buf`` (both tops, 4.5 GB peak each), after with ``make elab`` alone (1.6 GB peak)
   * - ``mutants``
     - about 1,620
     - 531
     - 493
     - ``MUTANT_JOBS=2``, after the unit targets above, all 30 killed. Before is the figure of the paragraph above.
   * - ``lint``
     - 160
     - 199
     - 208
     - not changed apart from the dropped waiver, before from the per-recipe timing (``lint-term`` 51, ``lint-regen`` 53, ``lint-rs`` 23, ``lint-format`` 1). The difference is the machine load.
   * - ``formal``
     - 80
     -
     -
     - not changed, from the per-recipe timing, and no proof takes more than 40 s. Only ``formal-csr`` was run again (6 s).

The cuts are these:

- ``elab`` checks each unit on its own and then the core and both tops around the units' input-to-output paths (see "Elaboration check"). The core is no longer flattened twice, and no run holds the whole flat design.
- The unit builds link the C model as one library, compiled once at -O2 (``libcgf_model_dpi.a`` in ``dv/model/model.mk``), instead of compiling its sources in every build.
- The ``test-rxa``, ``test-syn`` and ``test-buf`` builds optimize only Verilator's fast-path code (``OPT_FAST``). Before, their ``-CFLAGS`` also applied -O1 or -O2 to the start-up code and to the Verilator run-time objects, which then could not be shared with the other builds through ccache.
- The ``test-rs`` build and the full ``test-itr`` and ``test-rvt`` builds keep loops of more than eight passes rolled (``VERILATOR_UNROLL``), as the top builds do (see "Top testbench builds"). Built side by side without a compiler cache, ``test-itr`` took 221 CPU s against 314 and ``test-rvt`` 170 against 250, and the ``test-rs`` build took 83 against 156 (its link was not part of that measurement). Every run passed with the same report.
- The full ``test-itr`` and ``test-rvt`` builds use -O1 instead of the default -Os. Built again at -O1, the ``test-rvt`` objects took 180 CPU s instead of about 255 s, and the run took 21.7 s against 20.6 s. At -O0 they compiled in 94 s, but the run was stopped after 160 s.
- ``test-enc`` and ``test-txf`` build their testbenches as file targets, so make rebuilds them only when a source changes.
- ``scripts/mutants_run.sh`` copies the sources and the built unit testbenches with their file times, so make in a mutant copy rebuilds only the testbenches that include the mutated file, and ccache serves the objects that the one-line change leaves alone. The copy runs its test with ``UNIT_PLUSARGS=+first_fail``, and every unit testbench then stops with ``FAIL`` at its first failed check. The kill rule is unchanged, and a normal ``make test`` passes no plusarg and keeps its full report. In the ``make mutants`` run of the table, ccache served 476 of the 515 compiles of the copies (92%). The 39 misses, about one a mutant, are the generated files whose text the mutated line changes. Verilator writes the other files of the build the same as for the tree. The reduced ``test-itr``, ``test-rvt`` and ``test-buf`` runs were meant to stop a copy before its full build, but in CI the make of a copy joins the job server of the CI make and builds both side by side (see "Mutant tests and unit lint").

An -O1 build of the encoder test was measured and not made at first. Its run dropped from 12.4 to 1.7 CPU s, but its fast-path objects took 21.5 instead of 15.7 CPU s of user time to compile, so it would save about 5 s. It was made later with the transmit framer and RS tests (see "Optimization levels of the unit builds").

``.ci/run`` spent about 20 CPU s on package installs on this machine (``apt-get update`` 1 s, installing ccache 3 s, with the other packages present, the virtual environment 6 s and the three Python packages 11 s), so they are kept.

Before the control files of "Coverage", an instrumented build covered everything it compiled, testbenches included. The figures below, which show what that cost, were taken with a private, empty compiler cache on a machine shared with other builds (load average about 30 on 8 cores, memory exhausted at times). CPU time is user plus system of the make target, and under that load it varies by about 20% between runs.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU seconds
     - Note
   * - ``test-enc``
     - 113
     - coverage on (55 with coverage off). The run itself took 23 CPU seconds with coverage and 19 without, so most of the difference is the build.
   * - ``test-txf``
     - 114
     - coverage on
   * - ``test-csr``
     - 43
     - coverage on (52 with coverage off, inside the spread)
   * - ``test-mode``
     - 6.5
     - coverage on
   * - ``test-rxa``
     - 195
     - coverage on
   * - ``test-syn``
     - more than 1,240
     - coverage on, stopped before it finished. One compile unit of the start-up code (``-O1`` from the build's ``-CFLAGS``) had taken 20.7 CPU minutes on its own.
   * - ``elab``, terminal build alone
     - more than 708
     - stopped by the out-of-memory killer before it finished
   * - build of the ``test-top`` testbench (``-O2``)
     - more than 1,900
     - verilation and the two compile units, stopped before it finished

Two cuts were tried and not kept, because neither could be measured to the end. The first is one Verilator build for both top testbenches, with a wrapper holding ``tb_cgf_term`` and ``tb_cgf_regen``, each idle unless ``+tb=`` names it, so that the units the two cores share are compiled once. Its verilation passed lint and was stopped by the out-of-memory killer at 3.5 GB. The second is one Yosys run that elaborates both tops. Because ``read_slang`` flattens each top, such a run still flattens the core twice, so it was replaced by the unit-by-unit check of "Elaboration check".

Every row of the table is run by ``make mutants`` in CI, and a row passes only when it is killed.

After the unit build levels of "Optimization levels of the unit builds", the targets outside the top and regenerator runs were timed again in a working tree, with ``make -j2``, the same shell wrapper and a load of 10 to 20 on 8 cores. ``elab`` took 195 CPU s and ``lint`` 145 s. The unit levels of ``elab`` take 183 s of it (``cgf_itr`` 69 s, ``cgf_rs`` 30 s, ``cgf_buf`` 28 s, ``cgf_enc`` 19 s, ``cgf_rvt`` 15 s and ``cgf_syn`` 13 s), and reading the whole of ``rtl/cgf_core.f`` is a small part of each, because ``read_slang`` elaborates only the named top (the ``cgf_csr`` level takes 0.4 s in all). In ``cgf_itr`` the time goes to the elaboration itself (27 s), ``check`` (14 s) and ``opt_clean`` (12 s), so one read shared by several units would save nothing. The Verilator runs of the two tops take 48 and 49 s of ``lint``. One Verilator run over both tops took 98 s and reported ``VARHIDDEN`` on the shared include files, which the two runs do not. A run without the DFG passes (``-fno-dfg``) took 34 s but reported ``UNOPTFLAT`` on three vectors (``tree_shift`` in ``cgf_rxa_fas``, ``enc_rot_bit`` and ``enc_rot_en`` in ``cgf_enc_col``), whose loops through single bits the DFG passes resolve. Both were left out.

Timed as one process tree, ``make mutants`` took 428 CPU s (357 user, 71 system) in that working tree with ``MUTANT_JOBS=2`` after the unit builds, and all 30 were killed. ccache served 531 of the 568 compiles of the copies. Of the 37 misses, two were the joined file of the ``test-rs`` build that both of its mutants change (see "Output groups of the RS build"). A clean clone of the tree, whose unit targets took 991 CPU s from an empty compiler cache with ``make -j2``, gave 383 CPU s for ``make mutants`` (306 user, 77 system) with ``MUTANT_JOBS=2``, all 30 killed, with 41 misses in 568 compiles. The shell wrapper reaches Verilator's own make and the make of every copy through ``MAKEFLAGS``, so a copy's compiles are logged inside its build line and again as lines of their own. A sum of recipe lines therefore counts the builds of the copies more than once, which the split of 89425d3 above may do for ``mutants``.

The ten terminal tests with a commit-driven change were looked at again. Our transmitter reaches RS only through a commit, with a lead of 32 to 62 blocks, because the active modes are cleared only by both resets and no reset or register sets them to RS. ``+far_rs`` changes only what the receiver sees. Each of the ten checks a switch, needs our own transmitter in RS or needs super-FEC and RS blocks on one receive line (see "Run time of the top tests"), so none was shortened.

Top testbench builds
~~~~~~~~~~~~~~~~~~~~

Each top testbench verilates the whole core into one flat model, and almost all of its build time is the C++ compile of that model. With Verilator's defaults, ``tb_cgf_term`` came to 125 MB of C++ and ``tb_cgf_regen`` to 119 MB. About 80 MB of it is the fast path, which Verilator groups into two compile units (one per build job), and the rest is start-up and settle code compiled without optimization. The two fast-path units took 510 to 547 CPU seconds each at ``-O2``, against about 70 CPU seconds for verilation and 50 for the start-up code. By unit, most of the fast path is ``cgf_rs`` (34 MB), ``cgf_itr`` (25 MB), ``cgf_buf`` (13 MB) and ``cgf_bch`` (6 MB). The cause is loop unrolling. Verilator writes out every loop of up to 64 passes statement by statement, so the 16-lane and 30-bit loops of these units become long flat functions of 1 to 3 MB of C++ each. GCC spends about a third of its time on such a function in the alias walks of value numbering and a seventh in parsing (one 3.4 MB file took 28 CPU seconds at ``-O2``, 14.5 at ``-O1`` and 6.3 at ``-O0``).

The candidates were measured on the regenerator build, with its C++ sizes taken from a verilation alone, and the chosen set on both builds. Build CPU is user plus system time of the verilation and the compile together. The machine was shared throughout (load average 16 to 20 on 8 cores), so the run figures vary by about 15% between runs. Runs that are to be compared were therefore also started side by side, with the plusargs of ``top-run-<test>`` or ``regen-run-<test>``, and the other run figures are the per-test times of ``make test-top test-top-lof`` and ``make test-regen``.

.. list-table::
   :header-rows: 1

   * - Regenerator build
     - Fast-path C++ (MB)
     - Start-up C++ (MB)
     - Build CPU (s)
     - ``conv-sf-rs`` CPU (s)
   * - Verilator defaults
     - 80.3
     - 43.1
     - 1,329
     - 102 to 108
   * - Verilator ``-O3``
     - 81.7
     - 43.4
     - not built
     -
   * - ``-fno-expand``
     - 63.4
     - 31.7
     - not built
     -
   * - ``--unroll-count 16 -fno-expand``
     - 59.9
     - 29.2
     - not built
     -
   * - ``--unroll-count 8 -fno-expand``
     - 21.0
     - 12.5
     - 308
     - 134
   * - ``--unroll-count 8``
     - 35.5
     - 20.3
     - 396
     - 102
   * - ``--unroll-count 4``
     - 27.4
     - 15.9
     - not built
     -
   * - ``--unroll-count 2``
     - 26.8
     - 17.5
     - not built
     -

Wide operations left unexpanded (``-fno-expand``) cut the C++ further, but made the runs about 30% slower, so they were dropped. The build keeps ``--unroll-count 8`` (``TB_BUILD_VFLAGS`` in ``dv/top/top.mk``, used by both top testbenches and by ``top-lof-full``) and caps GCC's alias queries per access at 50. The cap took the two largest fast-path files from 34 and 36 to 16 and 18.5 CPU seconds when compiled alone, but it saved only about 6% on the whole compile units (281 against 299 CPU seconds). It did not change the run time of ``conv-sf-sf`` (22.3 and 22.0 CPU seconds side by side).

.. list-table::
   :header-rows: 1

   * - Measurement
     - Before
     - After
   * - ``tb_cgf_term`` build, CPU (s)
     - 1,233
     - 451
   * - ``tb_cgf_term`` build, wall (s)
     - 644
     - 683
   * - ``tb_cgf_term`` build, peak memory (GB)
     - 1.55
     - 0.90
   * - ``tb_cgf_regen`` build, CPU (s)
     - 1,329
     - 380
   * - ``tb_cgf_regen`` build, wall (s)
     - 1,595
     - 349
   * - ``tb_cgf_regen`` build, peak memory (GB)
     - 1.42
     - 0.83
   * - ``test-top`` ``clean-spread``, CPU (s)
     - 13.6 to 13.8 (11.3 side by side)
     - 15.1 (13.7 side by side)
   * - ``test-top`` ``mode-rs-sf``, CPU (s)
     - 203 to 209
     - 220
   * - ``test-regen`` ``conv-sf-rs``, CPU (s)
     - 102 to 108
     - 128
   * - ``test-regen`` ``conv-sf-sf``, CPU (s), side by side
     - 20.1
     - 22.0

The "before" builds are those of a cold ``make -j4 ci`` on the tree before the change, and the "after" builds are ``build/top/obj/Vtb_cgf_term`` and ``build/regen/obj/Vtb_cgf_regen`` made on their own, each with ``-j 2`` and no compiler cache. The wall times follow the machine's load more than the build. Each build is still above the aim of about 5 CPU minutes, and ``--unroll-count 4`` (a quarter less fast-path C++ than 8) has not been built or run. The rolled loops cost run time. The CPU time of the 45 terminal runs (``make test-top test-top-lof``) went from 1,909 to 2,192 seconds, 15% more, and that of the 14 regenerator runs (``make test-regen``) from 771 to 832 seconds, 8% more. The short terminal runs lost the most (20 to 40%), so the builds and runs of the two testbenches together still take about 1,390 CPU seconds less than before. Every log of these runs is the same as before the change, apart from Verilator's own speed lines, and the same tests pass and fail. A profile of ``clean-spread`` (``perf record``) shows why. A third of its time now goes to one function holding the accumulator step of ``cgf_itr_flip``, whose inner loops over the 16 lanes of a group stay rolled at a count of 8. A ``verilator unroll_full`` pragma on those two loops in the RTL would write them out again, which in a verilation alone took the fast-path C++ of the regenerator build from 35.5 to 45.5 MB. Pragmas on other loops of the accumulator step were later built and run (see "Loop pragmas in the full-size builds"), and the RTL is unchanged.

One build for both testbenches would not save much with Verilator 5. Its scheduled code is emitted once per instance, even for a module that keeps its own class (the 16 ``cgf_bch_solver`` lanes each have their own functions), so a wrapper holding both testbenches would still compile the core twice. It would share only the run-time library and the header parse, about 25 CPU seconds. The two cores also differ in ``CGF_LOF_FRAMES``. Hierarchical verilation of ``cgf_core`` would compile it once, but ``tb_cgf_term`` reads 79 signals inside ``dut.u_core`` by hierarchical reference, which a hierarchical block does not allow.

Loop pragmas in the full-size builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``perf`` profile of ``clean-spread`` on the terminal build puts 37% of the run in the accumulator step of ``cgf_itr_flip``, 15% in the syndrome steps of the RS decoder (``cgf_rs_step``) and about 13% in the flip and bitmap logic of ``cgf_buf``. The accumulator step has four loops per group of 16 entries: the gather of the 30 accumulator bits of each entry into the XOR signals, the 16 lanes, the 135 XOR steps and the scatter back. Only the 16-lane and 135-step loops are cheap to write out.

We first tried the pragmas on small testbenches of one module each, driven with random inputs and compiled as the top builds are (``--unroll-count 8``, -O2). The figures are CPU seconds of the run and megabytes of fast-path C++.

.. list-table::
   :header-rows: 1

   * - Testbench and pragmas
     - Run (s)
     - Fast-path C++ (MB)
   * - ``cgf_itr_flip`` (20,000 cycles), as in the tree
     - 8.5
     - 2.0
   * - ``unroll_full`` on the lane and XOR-step loops
     - 5.1
     - 3.7
   * - the same, and on the inner loops of the gather and scatter
     - 4.3
     - 12.7
   * - ``unroll_full`` instead of ``unroll_disable`` on the gather and scatter, and on the lane and XOR-step loops
     - 4.8
     - 12.9
   * - one syndrome and one encoder ``cgf_rs_step`` (100,000 cycles), as in the tree
     - 12.3
     - 2.3
   * - ``unroll_full`` on the syndrome loop
     - 7.9
     - 5.3
   * - the same, and on the encoder's inner loop
     - 2.8
     - 7.9

The terminal testbench was then built with ``unroll_full`` on the lane and XOR-step loops of ``cgf_itr_flip`` and on the syndrome loop of ``cgf_rs_step``. Its fast-path C++ grew from 38.8 to 49.6 MB and its build from 431 to 590 CPU seconds (empty compiler cache, ``-j 2``). Run side by side with the build of the tree, ``clean-spread`` took 16.6 against 17.2 CPU seconds and ``rs-ber`` 29.5 against 31.4, and both passed. In the profile of that build the accumulator step still takes 37% of ``clean-spread``, nearly all of it in the gather and scatter, whose bit-by-bit loops stay rolled. The gain of about 5% on the runs is less than the build adds, so the pragmas were not kept. Writing out the gather and scatter as well would add about 9 MB per ``cgf_itr_flip`` instance for at most 15% of that module's run time, and it was not built at full size.

The builds and runs of this section were made in a working tree of this repository on the shared 8-core machine at a load of 16 to 24, where ``make test-top test-top-lof`` on the build of the tree took 2,052 CPU seconds for its 45 runs.

Optimization levels of the unit builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most unit testbenches compile their fast path at -O0 (``VERILATOR_UNIT_OPT``) because their runs take seconds. Timed recipe by recipe, three of them spent more CPU time in the run than -O1 adds to the compile, and the two builds at -O2 cost more compile time than they saved in their runs. ``test-enc``, ``test-txf`` and ``test-rs`` now compile at -O1 through ``VERILATOR_UNIT_RUN_OPT`` in the Makefile, and the ``test-buf`` and ``test-pm`` builds at -O1 instead of -O2. The table gives each target's CPU time (user plus system) from ``make`` in a working tree of this repository, before and after, with the Verilator run-time objects already in the compiler cache as in CI. The runs column includes the reduced-build elaboration of ``test-buf``. Every test passed with the same result lines.

.. list-table::
   :header-rows: 1

   * - Target
     - Level before and after
     - Build CPU s before
     - Build CPU s after
     - Runs CPU s before
     - Runs CPU s after
   * - ``test-enc``
     - -O0, -O1
     - 29.5
     - 22.0
     - 13.8
     - 1.9
   * - ``test-txf``
     - -O0, -O1
     - 31.4
     - 22.1
     - 25.0
     - 2.1
   * - ``test-rs``
     - -O0, -O1
     - 56.3
     - 87.5
     - 74.2
     - 4.8
   * - ``test-buf``
     - -O2, -O1
     - 167.3
     - 93.4
     - 10.3
     - 10.4
   * - ``test-pm``
     - -O2, -O1
     - 95.4
     - 59.4
     - 34.8
     - 44.0

The five targets took 348 CPU seconds against 538. The machine load (16 to 24 on 8 cores) moves a build by up to about 20%, so each level was also compared side by side in a second tree with an empty compiler cache: ``test-rs`` 118 against 148 CPU seconds, ``test-enc`` 53 against 60, ``test-txf`` 31 against 48, ``test-pm`` 124 against 159. The -O0 build of ``test-buf`` was also tried there, and its slower runs made it 156 CPU seconds against 118 at -O1. The 14 mutants of these units and of ``cgf_scr_key`` (``scripts/mutants_run.sh enc txf rs buf pm scr`` with ``MUTANT_JOBS=3``, seeded from each tree's own unit builds) took 197 CPU seconds against 259, and all 14 were killed in both. -O1 was also tried on ``test-bch`` (82 against 79 CPU seconds for its two builds and runs) and on the reduced ``test-itr`` build (86 against 55) and not kept. The other unit targets were left at their levels, because their runs are short next to their builds (``test-itr`` and ``test-rvt`` compile at -O1, whose runs at -O0 were found too slow earlier).

Output groups of the RS build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator joins the generated files of a large build into as many compile units as it has build jobs (``-j 2``, so two for the fast code and two for the start-up code). A mutant changes one of these joined files, and a copy then recompiles half of the fast code of its testbench, which ccache cannot serve. The ``test-rs`` build is the only one where this is expensive, because its two mutants (M29, M30) land in a joined file of about 9 MB of C++ at -O1. It is now built with ``--output-groups 0``, so each of its 22 fast files is a compile unit of its own and a copy recompiles one of them.

The figures below are CPU seconds (user plus system) in a working tree at a load of 10 to 16 on 8 cores. The builds started from an empty private compiler cache each, one after the other. The mutants ran with ``MUTANT_JOBS=2`` and the unit builds of the tree in the shared cache, and the figure is the ``make test-rs`` of each copy.

.. list-table::
   :header-rows: 1

   * - Run
     - Two joined files
     - One file each
   * - ``test-rs`` build, empty cache
     - 94.3
     - 112.0
   * - M29 copy
     - 61.5
     - 26.7
   * - M30 copy
     - 57.9
     - 23.5

Both mutants were killed in both forms, and ``test-rs`` passed with the same report. In a clean clone, after its own ``make mutants``, the RS build in single files took 94 CPU s with the Verilator run-time objects in the cache, and ``scripts/mutants_run.sh rs`` took 35 s for both copies. The build costs about 18 s more, within the spread of that load, and the two copies about 69 s less. The other builds were left joined. Their mutants changed files that are not joined (``cgf_bch``, ``cgf_rxa``, ``cgf_syn``, ``cgf_pm``, ``cgf_txf``, ``cgf_csr``) or a joined file of a small -O0 build (the reduced ``test-itr``), and the top and regenerator builds have no mutants.

Mutant tests and unit lint
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the CI run of 4ce29e2 on 2 cores, ``make mutants`` took 960 CPU seconds, against 383 to 428 in working trees. The difference comes from make's job server. Make 4.4 hands its job server to every make below it through ``MAKEFLAGS``, also through ``scripts/mutants_run.sh``, so the make of a copy ran the prerequisites of ``test-itr``, ``test-rvt``, ``test-buf`` and ``test-bch`` side by side. The full-size build then ran to its end even when the reduced run had already failed. The log of a copy of M19 shows it: the reduced run fails on ``a_syn_inv``, make prints "Waiting for unfinished jobs" and the full build of ``tb_itr`` goes on. A copy started by hand, without a job server, builds one target after the other and stops at the failure, which is why the working-tree figures were lower. In the per-recipe timing of that CI run, the mutant copies spent 260 CPU s on full ``tb_itr`` builds, 152 s on full ``tb_bch`` builds, 78 s on full ``tb_rvt`` builds and 22 s on the Icarus runs of ``test-bch``.

Each of the twelve rows of these units was run against the reduced test of its unit, and every one was killed there, so the rows now name the reduced test. The line, the old and the new text of each row are unchanged.

.. list-table::
   :header-rows: 1

   * - Rows
     - Test
     - First failure
   * - M07, M08, M09
     - ``test-bch-small``
     - ``a_idle_zero`` of ``cgf_bch_chk`` (M07), the testbench's own compare (M08, M09)
   * - M16, M17, M18
     - ``test-buf-small``
     - ``a_wr_pointer`` (M16) and ``a_rd_pointer`` (M17, M18) of ``cgf_buf_chk``
   * - M19, M20, M21, M22
     - ``test-itr-small``
     - ``a_syn_inv`` (M19, M22), ``a_fold_before_issue`` (M20) and ``a_order`` (M21) of ``cgf_itr_chk``
   * - M25, M26
     - ``test-rvt-small``
     - ``a_flip_kept`` of ``cgf_rvt_chk`` (M25), the testbench's own compare (M26)

Both forms were run in this working tree with ``make -j2 mutants MUTANT_UNITS="bch buf itr rvt" MUTANT_JOBS=2``, after the reduced builds and with the compiler cache of earlier builds. The rows as before took 628 CPU seconds (562 user, 65 system) and the rows with the reduced tests 142 (101 user, 41 system). All twelve were killed in both.

The Verilator runs of ``lint-rs``, ``lint-syn`` and ``lint-rxa``, the full-size runs of ``lint-itr`` and ``lint-rvt`` and both runs of ``lint-mode`` were dropped, because ``lint-term`` and ``lint-regen`` make the same check. Each of them read a part of ``rtl/cgf_core.f`` at the module's defaults with ``-Wall -Wno-UNUSEDPARAM`` and no waiver file. The two top runs read the same files with the same options and at the same parameters: ``cgf_core`` instantiates ``cgf_syn``, ``cgf_itr``, ``cgf_rvt`` and ``cgf_rs`` without overrides and passes ``CGF_LOF_FRAMES`` to ``cgf_rxa``, which both tops give at its default of 2,568. The waivers of ``rtl/lint_waivers.vlt`` name none of these files. To check that the top runs report a fault in every one of them, an undriven and unused wire was added to each of the 28 files (the RTL of ``cgf_rs``, ``cgf_syn``, ``cgf_itr``, ``cgf_rvt`` with its RAM wrapper, ``cgf_rxa`` with ``cgf_scr_key``, and ``cgf_txf_mode``) in a copy of ``rtl/``. Both top runs reported the wire in all 28 files and reported nothing else. The slang runs of the units stay. So do the Verilator runs that check more than the top runs do: the reduced sizes of ``cgf_bch``, ``cgf_buf``, ``cgf_itr`` and ``cgf_rvt``, and the unit runs of ``cgf_bch``, ``cgf_buf``, ``cgf_enc``, ``cgf_pm``, ``cgf_txf``, ``cgf_csr`` and ``cgf_csr_loop``, which keep ``UNUSEDPARAM``. In the CI run of 4ce29e2 the dropped runs took 39 CPU seconds, 23 of them in ``lint-rs``.

``.ci/run`` no longer upgrades pip before the install, and pip skips the bytecode of the installed packages (``--no-compile``), so Python compiles only the modules that a check imports. With an empty HOME, the virtual environment and the install took 9.4 CPU seconds against 14.0, and ``check_galois.py`` took 23.6 against 24.4.

These were measured and not kept:

- GCC's partial redundancy elimination and SLP vectorizer take 28 of the 116 CPU seconds of one fast-path compile unit of the terminal testbench (``-ftime-report``). Without them (``-fno-tree-pre -fno-gcse -fno-tree-slp-vectorize``) the build took 288 CPU seconds against 333 with the tree's flags (the build of the next item), but ``clean-short``, ``rs-ber`` and ``pm-random`` took 66.0 CPU seconds against 62.1, run side by side with the build of the tree.
- Holding the pipeline of ``cgf_rs`` in super-FEC mode by gating its input valids. A build with that gate under a plusarg ran ``clean-short`` in 13.4 CPU seconds with the gate closed against 12.2 with it open, and ``pm-random`` in 16.4 against 16.0, side by side on the same binary. The RS time of the profile is in its combinational logic, which Verilator evaluates every cycle whether or not its registers change.
- ``formal-itrsyn`` on other engines and options. Boolector had not finished the induction step after five minutes, ``smtbmc --syn bitwuzla`` was stopped after 400 seconds, and ABC's ``pdr`` does not accept the design, whose ROM tables leave undefined bits after ``memory_map``. ``smtbmc --unroll bitwuzla`` proved it in 142 CPU seconds, within the spread of the 155 of the CI run.
- A plain terminal build (``COVERAGE=0``, 280 CPU seconds to build) ran ``clean-short``, ``rs-ber`` and ``pm-random`` in 47.4 CPU seconds against 51.0 for the instrumented build, side by side, so coverage costs the top runs about 7.6%. The counters themselves are not the cost (67 million increments in ``clean-short``, more than half of them in ``cgf_pm_popcnt``). The instrumented builds give the coverage figures, so they stay.
- ``NUMBA_DISABLE_JIT`` makes ``galois`` fail in ``check_galois.py``, and a lower ``NUMBA_OPT`` saved nothing.

The rows of 9610de7, 6663a43 and ca6a30d in "CI time" are runs of the tree with these cuts, of the tree before them and of the first tree again, one after the other on the same two cores. All three passed with the same test results, and their coverage reports, cover point counts included, equal that of the 2-core run of 4ce29e2. Timed recipe by recipe, they split as follows (CPU seconds).

.. list-table::
   :header-rows: 1

   * - Target
     - This tree
     - Before the cuts
     - This tree again
     - 4ce29e2
   * - ``mutants``
     - 270
     - 730
     - 290
     - 960
   * - ``lint``
     - 121
     - 111
     - 95
     - 164
   * - 47 terminal top runs
     - 1,631
     - 1,414
     - 1,419
     - 1,778
   * - 20 regenerator runs
     - 689
     - 605
     - 626
     - 824
   * - Verilator builds with their compiles
     - 1,334
     - 1,116
     - 1,229
     - 1,696
   * - ``elab``
     - 183
     - 145
     - 156
     - 219
   * - ``formal``
     - 186
     - 131
     - 151
     - 214
   * - unit and model runs and the rest
     - 216
     - 186
     - 201
     - 257
   * - whole run (user plus system)
     - 4,645
     - 4,454
     - 4,179
     - 6,135

The machine's load fell after the first run, and the targets that the cuts leave alone took 10 to 30% less CPU time in the second run than in the first, so the first pair of totals does not show the cuts. The second pair, at a similar load, took 4,179 against 4,454 CPU seconds, 4.6 minutes less, although the untouched targets took up to 15% more in the later run (the builds 113 s more). The mutants took 270 and 290 CPU seconds (139 and 148 s wall, 581 of 622 compiles from the cache) against 730 and 960 before the cuts. The dropped lint runs took 39 CPU seconds in the run of 4ce29e2.
