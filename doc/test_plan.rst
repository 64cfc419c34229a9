Test plan
=========

Every test is self-checking and runs on fixed seeds. Expected values come from the C reference model in ``dv/model`` (called over DPI) or from an independent implementation in the testbench, never from the design. A testbench prints one PASS or FAIL line, exits nonzero on failure and has a cycle watchdog. Tests run with assertions on, with the unit's checker (``dv/checkers/cgf_<unit>_chk.sv``) bound in, and from random initial state. A check that cannot run (missing tool or file, crash, timeout) is a failure.

Every item on this page is planned. The Status column is updated as tests land.

Stimulus shared by the tests
----------------------------

Gearbox placements. The placement set used wherever a test says "every placement" is: gaps spread evenly, gaps bunched at a framing phase that gives the shortest span (4,366 cycles), gaps bunched at a phase that gives the longest span (4,485 cycles), and eight seeded random placements. Requests on the transmit side use the same set.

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
     - Product encoder gives valid rows and columns, mapping and parity stream positions, scrambler keystream, decoder on directed patterns
     - ``test-model``
     - planned
   * - BCH cross-check
     - Component codec against galois's BCH class on random patterns of weight 0 to 4
     - ``test-model``
     - planned
   * - RS cross-check
     - RS(255,239) encode and decode against reedsolo, up to 8 and 9 byte errors
     - ``test-model``
     - planned
   * - Threshold
     - Highest input BER at which 2,000 seeded blocks decode with no residual error, with reverting and seven iterations. The result is recorded before RTL tests use it.
     - ``threshold`` (outside CI)
     - planned
   * - Dead-pattern bound
     - Measured block error rate is not below the NumPy summation bound at the two lowest BERs that still show block errors
     - ``bound-check`` (outside CI)
     - planned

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
     - Every syndrome word of GF(2^5) on every lane against a brute-force decoder in the testbench
     - ``test-bch-small``
     - planned
   * - Full field, directed
     - Zero syndrome, every single-error degree 0 to 1022 at each length (868, 1014, 1015, 1022), roots at length and length + 1, D = 0 with S5 != S1^5, S1 = 0 with S3 != 0, the y^3 = b case, repeated roots
     - ``test-bch-full``
     - planned
   * - Full field, random
     - Random syndrome words and random patterns of weight 0 to 4 against ``bch_ref.c``, all 16 lanes, valid every cycle and with gaps, output exactly ``CGF_BCH_LAT`` cycles later
     - ``test-bch-full``
     - planned
   * - X propagation
     - From X in Icarus, outputs are known after reset and the first valid group
     - ``test-bch-xprop``
     - planned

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
     - All 128 parity words of each block against the model, back-to-back blocks, info words with gaps at every placement
     - ``test-enc``
     - planned
   * - Directed
     - All zeros, a single one at q = 0 and at q = 978,943, a one at the end and start of straddling rows, FAS and MFAS bytes in info word 0
     - ``test-enc``
     - planned
   * - Reset in mid-block
     - ``rst_n`` alone in mid-block, then the first complete block is correct
     - ``test-enc``
     - planned

cgf_txf
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Frame format
     - FAS, MFAS count, scrambler keystream (first bytes FF FF 0F 09) with FAS unscrambled, parity in the FEC lanes with the 18 frame row lag, against the model
     - ``test-txf``
     - planned
   * - Pacing
     - ``s_axis_tready`` only in the request of each info slot, ``tx_line_valid`` exactly ``CGF_D_TX`` after every request, at every placement
     - ``test-txf``
     - planned
   * - underrun-realign
     - Missed slot sent as zeros with ``sts_tx_underrun`` set, frame start offered early (waits for slot 0), unmarked word at slot 0 (discarded and counted), ``sts_tx_discard`` saturating
     - ``test-txf``
     - planned
   * - Injector
     - Random rate matches ``sts_inj_count`` and the flipped bits, directed mask lands in the chosen frame and word
     - ``test-txf``
     - planned
   * - Reset and first cycle
     - ``rst_n`` alone in mid-frame, a request in the first cycle after release, first line word is word 0 of MFAS 0
     - ``test-txf``
     - planned

cgf_rxa
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Offset sweep
     - Alignment at each of the 512 bit offsets, descrambled words against the model
     - ``test-rxa``
     - planned
   * - States
     - Hunt, presync, sync, OOF, LOF and OOM, entry and exit, a slip to a new offset
     - ``test-rxa``
     - planned
   * - Tags
     - Info index, sof, sync, slot, block number, parity word index, parity slot (previous block in frame rows 0 to 17), ``rxa_par_last`` at parity word 117, ``rxa_first`` exactly ``CGF_RXA_LAT`` after its line word, one completion per pulse across a slip
     - ``test-rxa``
     - planned
   * - slot-wrap
     - The slot counter across the MFAS wrap: block 30 and the next block 0 get different slots
     - ``test-rxa``
     - planned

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
     - Partial column syndromes, row syndromes and parity row syndromes against the model, with errors straddling word boundaries
     - ``test-syn``
     - planned
   * - back-to-back
     - Strobes a, b and c after line words 2035, 2101 and 3057 of each block while the next block arrives, at every placement
     - ``test-syn``
     - planned
   * - Column parity
     - Groups 0 to 60 once per block, in order, between ``syn_hand_b`` and ``syn_hand_c``, updates against the model
     - ``test-syn``
     - planned
   * - Slip
     - ``syn_hand_ok`` low after a slip or a missing word, high again from the first complete block
     - ``test-syn``
     - planned

cgf_itr
~~~~~~~

The scheduler is tested with ``cgf_bch`` inside and the handoffs driven from model syndromes. Until ``cgf_rvt`` exists the model runs with reverting off.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - Random blocks
     - SR and SC at every half-pass boundary and every flip matrix against the model's snapshots, at several BERs
     - ``test-itr``
     - planned
   * - Fixed schedule
     - Every half-pass 88 cycles, decode done 1,184 cycles after ``syn_hand_c``, also for a block with no errors
     - ``test-itr``
     - planned
   * - Directed
     - Errors in parity rows (groups 61 to 63), row 0 and columns below 154, row pass 1 split at groups 60 and 61
     - ``test-itr``
     - planned
   * - abandon
     - A block abandoned in row pass 1 and another in a later half-pass, then the next block matches the model
     - ``test-itr``
     - planned
   * - Cut
     - ``buf_rd_start`` during a decode: flips so far stand, ``itr_blk_uncorr`` set
     - ``test-itr``
     - planned
   * - full-group
     - A column pass group with three undos and three new flips in all 16 columns (96 events)
     - ``test-itr``
     - planned, needs ``cgf_rvt``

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
     - Every info word out exactly ``CGF_D_RX`` after its first lane's line word, at every placement and with jitter, output count equal to input count
     - ``test-buf``
     - planned
   * - Bitmap
     - Flips of decoded blocks applied, undecoded blocks untouched, tile row 30 across the split, bank (I + J) mod 32 never hit twice in a cycle
     - ``test-buf``
     - planned
   * - reset-readout
     - ``rst_n`` alone during a block's readout, then the next block in that slot decodes cleanly and shows no stale flips
     - ``test-buf``
     - planned
   * - power-up
     - Random bitmap contents at start, first block correct
     - ``test-buf``
     - planned
   * - resync
     - A block starting about 60 words early: write and read never in the same bank
     - ``test-buf``
     - planned

Terminal top
------------

All top tests compare every output word, its TUSER flags and every block's flip count with the model, and check every word's delay against ``CGF_D_RX``. They report the measured block latency.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Test
     - Checks
     - Target
     - Status
   * - random-ber
     - Seeded blocks at three BERs (well below, at and above the model's threshold), bit-exact with the model
     - ``test-top``
     - planned
   * - dead-pattern
     - A 4x4 dead pattern in the information area: block flagged, latency unchanged, flips equal to the model
     - ``test-top``
     - planned
   * - four-error-row
     - A committed pattern in which row pass 1 miscorrects a four-error row and reverting undoes it: zero residual, flip count equal to the model
     - ``test-top``
     - planned, needs ``cgf_rvt``
   * - checks-on-checks
     - Errors only at r >= 986 and c >= 993: info words unchanged and unflagged, flips only at parity positions
     - ``test-top``
     - planned
   * - lof-mid-block
     - OOF during a block's information span and during the previous block's decode: those blocks pass flagged at D_RX, the next complete block is bit-exact, word counts equal
     - ``test-top``
     - planned
   * - restart
     - Far end re-frames at another phase: per-word delay stays ``CGF_D_RX``, latency before and after within 1,331 to 1,450 cycles
     - ``test-top``
     - planned
   * - placements
     - Every placement: identical block latency for every block of the run
     - ``test-top``
     - planned
   * - jitter
     - Jitter up to 32 cycles on receive and transmit: no decode cut, no word lost
     - ``test-top``
     - planned
   * - reset-alone
     - ``rst_n`` alone in a block's information span, in its decode and in its readout: ports quiet as the interface says, first complete block after release bit-exact
     - ``test-top``
     - planned
   * - first-cycle
     - A line word, a request and a client word in the first cycle after ``rst_n`` release are taken as the interface says
     - ``test-top``
     - planned
   * - multiframe-wrap
     - A run across the MFAS wrap with errors in blocks 30, 31 and 0: all three decoded correctly
     - ``test-top``
     - planned
   * - Threshold run
     - 2,000 seeded blocks at the model's recorded threshold BER: no residual error, flip counts equal to the model
     - ``threshold-rtl`` (outside CI)
     - planned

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
     - planned
   * - RS mode
     - Encode and decode of each frame row against the model (reedsolo-checked), 8 and 9 byte errors, latency unchanged
     - ``test-rs``
     - planned
   * - Counters
     - Corrected ones and zeros equal the injected count on every block that decodes, uncorrectable count, latch on a PM tick
     - ``test-pm``
     - planned
   * - Registers
     - Every register's reset value and access, ``presetn`` alone in mid-traffic, an access in the first cycle after ``presetn`` release
     - ``test-csr``
     - planned
   * - mode-change
     - Super-FEC to RS and back under traffic in loopback, both ends switch on the announced block, 5-of-8 vote with up to 3 errored announcement bytes
     - ``test-top``
     - planned
   * - sfec-to-rs
     - Info words 0 to 1075 of the first RS block flagged, 288 codewords counted
     - ``test-top``
     - planned
   * - datapath-reset-mode
     - In RS mode, ``rst_n`` alone keeps RS active, both resets return to super-FEC
     - ``test-top``
     - planned
   * - Regenerator
     - Transmit line word k exactly D_REGEN after receive line word k, mode conversion in both directions, overhead passed through
     - ``test-regen``
     - planned

Cover points
------------

Coverage runs collect these from the tests above, in addition to 90% of lines and branches.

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
     - test-bch, test-top random-ber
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
     - test-top reset-alone, test-csr
   * - C9
     - A transfer in the first cycle after each reset
     - test-top first-cycle, test-csr
   * - C10
     - Underrun, early frame start, discarded word
     - test-txf underrun-realign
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
   * - ``lint``
     - Verilator ``-Wall`` and slang on each shipped build, waivers with reasons
     - CI
   * - ``test``
     - Every ``test-*`` target above
     - CI
   * - ``elab``
     - Yosys: no latch, combinational loop, undriven or multiply driven net
     - CI
   * - ``coverage``
     - Line, branch and the cover points above
     - CI once every unit runs at the top
   * - ``formal``
     - SymbiYosys at the reduced size (``CGF_SMALL``): one tx line word per request, one rxa completion per first pulse, no bank clash in the buffer and bitmaps, half-passes never overlap, a started block finishes within a stated bound. Each property also runs as SVA in Verilator.
     - CI once every unit runs at the top
   * - ``mutants``
     - 30 one-line RTL faults from ``dv/mutants/mutants.tsv``, each against its test
     - CI, a unit's share from the landing where its tests first pass
   * - ``threshold``, ``bound-check``, ``threshold-rtl``
     - The threshold and bound runs above
     - outside CI
