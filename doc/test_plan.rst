Test plan
=========

Every test is self-checking and runs on fixed seeds. Expected values come from the C reference model in ``dv/model`` (called over DPI) or from an independent implementation in the testbench, never from the design. A testbench prints one PASS or FAIL line, exits nonzero on failure and has a cycle watchdog. Tests run with assertions on, with the unit's checker (``dv/checkers/cgf_<unit>_chk.sv``) bound in, and from random initial state. Note that ``test-enc``, ``test-txf``, ``test-rxa`` and ``test-asap7-ram`` do not pass ``+verilator+rand+reset+2`` yet, so their registers start at zero. A check that cannot run (missing tool or file, crash, timeout) is a failure.

The Status column gives the state of each test as of the last update. A test is "passing" when a log of its make target shows it passing, "written, not run" when it exists but no passing log was found, "not yet written" when nobody has written it, and "not built" when the unit it needs does not exist yet.

Stimulus shared by the tests
----------------------------

Gearbox placements. The placement set used wherever a test says "every placement" is: gaps spread evenly, gaps bunched at a framing phase that gives the shortest span (4,366 cycles), gaps bunched at a phase that gives the longest span (4,485 cycles), and eight seeded random placements. Requests on the transmit side use the same set. The tests written so far use the first three and one or two seeded random placements each.

Jitter. Starting from a placement, each word is moved by a seeded amount of at most ``CGF_JITTER`` (32) cycles, keeping word order.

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
     - Field and generator, component decoder against a Berlekamp-Massey reference with an exhaustive root search (patterns of weight 0 to 3, roots beyond the length, 200,000 random syndromes), product encoder gives valid rows and columns and a stream round trip, product decoder against a reference decoder on 12 seeded blocks (bitmaps, flip counts, column snapshots after every pass), 50 dead 4x4 patterns flagged, three blocks through transmit, channel and receive, RS(255,239) with 0 to 11 byte errors. A small Verilator testbench calls the same functions over DPI.
     - ``test-model``
     - passing
   * - BCH cross-check
     - Generator and the parity of 150 messages against galois's BCH class for each of the four component lengths, decode of patterns of weight 0 to 3, weight 4 rejected or miscorrected to the same codeword as galois
     - ``test-model``
     - passing
   * - RS cross-check
     - RS(255,239) encode of 400 codewords against reedsolo, up to 8 byte errors decoded, 9 to 16 rejected or decoded to the same word as reedsolo, 20 frame rows of 16 interleaved codewords
     - ``test-model``
     - passing
   * - Threshold
     - Highest input BER on a 1e-5 grid at which 2,000 seeded blocks decode with no residual error. Recorded: 3.76e-3 at seven iterations with reverting on and with it off, 3.83e-3 at ten iterations with reverting off.
     - ``threshold`` (outside CI)
     - passing
   * - Dead-pattern bound
     - Measured block error rate is not below the NumPy summation bound at the two lowest BERs that still show block errors
     - ``bound-check`` (outside CI)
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
     - Every line word against a bit-serial reference framer in the testbench (FAS, MFAS count, scrambler keystream with FAS unscrambled, parity in the FEC lanes with the 18 frame row lag) and, in the runs without the injector, against the C model's transmitter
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
     - A dropped or unsynchronized info or parity word gives ``syn_hand_ok`` low, and the next complete block is handed with it high
     - ``test-syn``
     - passing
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

The scheduler is tested alone. The handoffs carry syndromes of error patterns worked out in the testbench, and the solver is a behavioral model with the ports and latency of ``cgf_bch`` (``make test-itr ITR_BCH=rtl`` puts ``cgf_bch`` in its place). Because ``cgf_rvt`` does not exist, the testbench drives ``rvt_undo`` and ``rvt_veto``, and the C model runs with reverting off and is compared only on blocks with no planned undo or veto.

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
   * - abandon
     - ``syn_hand_ok`` low at ``syn_hand_b`` (no start, no flips) and at ``syn_hand_c`` (after row pass 1): done without decode. ``rst_n`` in row pass 2. A correctable block after each ends clean.
     - ``test-itr``
     - passing
   * - Cut
     - ``buf_rd_start`` in row pass 1 and in column pass 3: ``itr_blk_done`` with decoded and ``itr_blk_uncorr`` set, then a clean and a correctable block
     - ``test-itr``
     - passing
   * - undo-veto
     - Three undos in every lane of one column pass 1 group, undos in every other lane of a column pass 2 group, vetoes in column passes 1 and 7, against the reference decode
     - ``test-itr``
     - passing
   * - full-group
     - A column pass group with three undos and three new flips in all 16 columns (96 events) from ``cgf_rvt``
     - ``test-itr``
     - not built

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

Terminal top
------------

Client traffic is looped from ``tx_line`` through the model's channel into ``rx_line``. Every top test compares every transmit line word with the model's transmitter, and every output word and its TUSER flags with the model's decoded word (or the raw word, for the blocks allowed to pass undecoded), so info flips equal the model's. It also checks every word's delay against ``CGF_D_RX``, one encoder latency of at most 64 cycles and one block latency per run (a spread of at most 4J with jitter, at most 1,536 cycles), and reports the measured block latency. The sub-test names are the ``TOP_TESTS`` of ``dv/top/top.mk``.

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
     - Three seeded blocks at the model's threshold, 3.76e-3 (``ber-threshold``): no residual error. Three at 4.0e-3 (``ber-above``): two blocks flagged, output equal to the model.
     - ``test-top``
     - passing
   * - dead-pattern
     - The 4x4 dead pattern of ``top_dead_4x4.txt`` in block 1: block flagged, latency unchanged, no info flip, as in the model
     - ``test-top``
     - passing
   * - four-error-row
     - A committed pattern in which row pass 1 miscorrects a four-error row and reverting undoes it: zero residual, flip count equal to the model. Needs ``cgf_rvt``.
     - ``test-top``
     - not built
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
     - Far end re-frames at another phase: per-word delay stays ``CGF_D_RX``, latency before and after within 1,331 to 1,450 cycles
     - ``test-top``
     - not yet written
   * - jitter
     - Up to 32 cycles of jitter on receive and transmit at BER 2.0e-3: no decode cut, no word lost, latency spread within 4J
     - ``test-top``
     - passing
   * - reset-first-cycle
     - ``rst_n`` alone at line word 5,580, with block 2 arriving, block 1 in decode and block 0 in readout: ports quiet in reset, release at a gearbox period start so that requests and line words come from the first cycle, first accepted request in the cycle of the first ``s_axis_tready``, blocks after release bit-exact
     - ``test-top``
     - passing
   * - multiframe-wrap
     - A run across the MFAS wrap with errors in blocks 30, 31 and 0: all three decoded correctly
     - ``test-top``
     - not yet written
   * - Threshold run
     - 2,000 seeded blocks at 3.76e-3 at a seeded random placement: no residual error, output and info-bit flip count equal to the model's, block latency identical on every block
     - ``top-2000`` (outside CI)
     - passing

An earlier ``top-2000`` run failed on blocks 173 and 174, which came out flagged and uncorrected after a loss of frame caused by line errors on FAS. The aligner now tolerates up to two wrong FAS bits in sync, and the run passes. It was last run just before the buffer's per-bank control registers were added.

Units not built yet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Reverting
     - Snapshot, marks, records (1R1W or alternating sets), final-pass withholding and bounds check against the model with reverting on
     - ``test-rvt``
     - not built
   * - RS mode
     - Encode and decode of each frame row against the model (reedsolo-checked), 8 and 9 byte errors, latency unchanged
     - ``test-rs``
     - not built
   * - Counters
     - Corrected ones and zeros equal the injected count on every block that decodes, uncorrectable count, latch on a PM tick
     - ``test-pm``
     - not built
   * - Registers
     - Every register's reset value and access, ``presetn`` alone in mid-traffic, an access in the first cycle after ``presetn`` release
     - ``test-csr``
     - not built
   * - mode-change
     - Super-FEC to RS and back under traffic in loopback, both ends switch on the announced block, 5-of-8 vote with up to 3 errored announcement bytes
     - ``test-top``
     - not built
   * - sfec-to-rs
     - Info words 0 to 1075 of the first RS block flagged, 288 codewords counted
     - ``test-top``
     - not built
   * - datapath-reset-mode
     - In RS mode, ``rst_n`` alone keeps RS active, both resets return to super-FEC
     - ``test-top``
     - not built
   * - Regenerator
     - Transmit line word k exactly D_REGEN after receive line word k, mode conversion in both directions, overhead passed through
     - ``test-regen``
     - not built

Cover points
------------

Coverage runs are to collect these from the tests above, in addition to 90% of lines and branches. The ``coverage`` target is not written yet, so none has been collected.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - ID
     - Cover point
     - Hit by
   * - C1
     - Aligner in hunt, presync, sync, OOF, LOF and OOM
     - test-rxa, test-top lof-mid-block
   * - C2
     - Solver success with v = 0 to 3, each failure reason
     - test-bch, test-top ber-above
   * - C3
     - Tentative flip made firm, tentative flip reverted, correction withheld in column pass 7
     - test-rvt, test-top four-error-row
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
     - test-top placements, test-top jitter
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
     - Flips next to the virtual zeros (row 0 at column 154, column 153 at row 0) and in padding-adjacent positions (row 1015, column 1022)
     - test-itr, test-top random-ber
   * - C12
     - 96 flip events in one column pass group
     - test-itr full-group
   * - C13
     - Mode change in each direction, vote with errored announcements
     - test-top mode-change

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
     - When
     - Status
   * - ``lint``
     - Verilator ``-Wall`` and slang on the terminal build and on each unit, waivers with reasons (the regenerator build does not exist yet)
     - CI
     - passing
   * - ``test``
     - Every ``test-*`` target above
     - CI
     - passing
   * - ``elab``
     - Yosys: no latch, combinational loop, undriven or multiply driven net
     - CI
     - passing
   * - ``coverage``
     - Line, branch and the cover points above
     - CI once every unit runs at the top
     - not yet written
   * - ``formal``
     - SymbiYosys at the reduced size (``CGF_SMALL``): one tx line word per request, one rxa completion per first pulse, no bank clash in the buffer and bitmaps, half-passes never overlap, a started block finishes within a stated bound. Each property also runs as SVA in Verilator.
     - CI once every unit runs at the top
     - not yet written
   * - ``mutants``
     - The one-line RTL faults of ``dv/mutants/mutants.tsv``, each against its test. The plan is 30. The 22 drawn so far cover the seven built units (three or four each), and the other eight are kept for the units not built yet.
     - CI, a unit's share from the landing where its tests first pass
     - passing (22 of 22 killed)
   * - ``threshold``, ``bound-check``, ``top-2000``
     - The threshold and bound runs above
     - outside CI
     - see the rows above

Every mutant drawn so far was killed when its unit's rows were run (M01 to M22, ``make mutants``).
