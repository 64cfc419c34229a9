C reference model
=================

The reference model is a C99 library in ``dv/model`` that computes, from the specification alone, what the design must produce. It covers the component codec, the product encoder, framing and scrambling, a seeded channel, the iterative decoder with dynamic reverting, and the RS(255,239) mode. Testbenches call it over DPI-C, and the Python cross-checks call the same sources through ctypes.

The model works on whole blocks and whole half-passes. It does not model cycles, so every result that the RTL must match bit for bit is defined at block or half-pass granularity.

Sources
-------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``cgf_model.h``
     - C API and the code constants
   * - ``cgf_gf.c``
     - GF(2^10), syndromes of a degree, generator m1*m3*m5, component encoder and closed-form decoder
   * - ``cgf_code.c``
     - Array positions, product encoder, parity stream, seeded error patterns
   * - ``cgf_dec.c``
     - Product decoder, reverting, half-pass syndrome snapshots
   * - ``cgf_stream.c``
     - Transmit and receive streams, scrambler, line channel
   * - ``cgf_rs.c``
     - RS(255,239) over GF(256), 16-way interleave of a frame row
   * - ``cgf_model_dpi.c``, ``cgf_model_dpi.h``, ``cgf_model_dpi.svh``
     - DPI wrappers and their SystemVerilog imports
   * - ``cgf_threshold.c``
     - Threshold bisection and block error rate scans
   * - ``cgf_model_test.c``, ``cgf_model_dpi_tb.sv``, ``check_galois.py``, ``check_reedsolo.py``
     - Self-tests and cross-checks
   * - ``dead_pattern_bound.py``
     - Dead-pattern lower bound on the block error rate

Conventions
-----------

A 512-bit word is passed to C as 64 bytes with byte 0 transmitted first, and byte 0 is bits 511:504 of the SystemVerilog vector. A syndrome word is ``{S5, S3, S1}`` with S1 in bits 9:0, as on the interface page. Array position (r, c) is row r and column c of the 1016 by 1023 array. Row r has column c at degree 1022-c, and column c has row r at degree 1015-r.

The code bits of a block are numbered n = 0 to 1,039,213: the 978,944 information bits in transmission order, then the 60,270 parity stream bits. The seeded channel and the threshold run both draw errors over these bits, so the 5,266 reserved stream bits and bits outside any block never carry a pattern error.

The component decoder follows the closed form of the specification. D = S1^3+S3. With D = 0 it accepts one error at log S1 when S1 is nonzero and S5 = S1^5. With D nonzero it forms sigma2 = (S1^2 S3 + S5)/D and sigma3 = D + S1 sigma2, then solves the quadratic (sigma3 = 0) or the cubic by the substitution x = y + S1 and y = sqrt(p) z, which leaves z^3 + z + c, or a cube root when p = 0. The root tables are built at start-up by exhaustive search. A decode succeeds only when all v roots exist, are distinct and lie at degrees no higher than the component length. Otherwise it fails and flips nothing.

Decoder
-------

The decoder loads SR[0..1015] and SC[0..1022] either from a received array or from an error pattern on the zero codeword (the syndromes are the same, so the threshold run never encodes). Iteration k runs row pass k and then column pass k. Within a half-pass every component is decoded from the syndromes as they stood at the start of the pass. A success flips its positions in the bitmap, clears its own syndrome and XORs the crossing contribution into the other dimension. The snapshot of SR and SC is kept at boundary 0 (after the load) and after every half-pass, so row pass k ends at boundary 2k-1 and column pass k at boundary 2k.

After the last column pass the block is uncorrectable if any syndrome is nonzero. Flips stay applied. The flip counts are taken over the whole array, parity included: ones are flips of received 1s and zeros are flips of received 0s.

Reverting rules
~~~~~~~~~~~~~~~

We chose the simplest rule set that gives the same result as reverting every marked row at the end of its row pass. The reference decoder in the self-test implements that immediate form independently, and the two agree on every block tried.

1. Row pass k clears every revert mark before it starts. Marks therefore live for one row pass and the column pass after it, and a row that later decodes successfully carries no stale mark.
2. In row pass k (k >= 2), a row that was clean at the start of column pass k-1, has a nonzero syndrome and fails is marked. A row that succeeds makes its tentative flips firm by simply not being marked. A clean row whose syndrome is zero is left alone.
3. At the start of column pass k the snapshot clean[r] = (SR[r] = 0) or mark[r] is taken. A marked row counts as clean because its syndrome returns to zero once its undos are applied during this pass.
4. Before column c is decoded in column pass k (k >= 2), each tentative flip recorded for column c in column pass k-1 whose row is marked is undone: the bitmap bit, SC[c] and SR[row] are all updated. Column c is then decoded from the restored SC[c].
5. A column pass flip on a row with clean[r] set is tentative and recorded for column c (at most three per column and pass). Flips on other rows are firm. The records of column pass k replace those of column pass k-1 when the pass ends.
6. In the last column pass a column whose correction would touch any clean row is not corrected at all. No tentative flips are made in that pass.
7. With reverting off, none of the above applies and every success is applied.

Between row pass k and the undos of column pass k the stored syndromes still contain the tentative flips, so the row-pass boundary snapshots differ from the immediate form. Column-pass boundaries are identical in both forms.

Transmit, channel and receive
-----------------------------

The transmit model takes client info words, 239 per frame, writes FAS and MFAS into bytes 0 to 6 of info word 0, encodes row parity as rows complete and column parity at the block end, places the parity stream with the 18 frame row lag (block 0's first 18 frame rows carry zeros), scrambles and queues the 255 line words of each frame once the frame's last info word is pushed. The first word pushed is info word 0 of the frame with MFAS 0.

The channel acts on line words counted from line bit 0. It can add a binary symmetric channel with geometric gaps, the exact block patterns of ``cgf_pattern_block`` (block k starting at line bit 1,044,480 k), bursts at a given line bit (every bit flipped, or each with probability 1/2), and a bit slip that delays the stream by n bits from the current word on.

The receive model takes aligned line words from the first word of block 0, descrambles, collects the information and the parity stream of each block, and decodes a block when frame row 47 of the block has arrived (after frame 3 of the next block). It then queues the block's 1912 corrected info words with their frame start and uncorrectable flags. It keeps the per-block results and the full decoder state (bitmap and snapshots) of the last four blocks.

DPI API
-------

Include ``cgf_model_dpi.svh`` inside the testbench module and compile ``cgf_model_dpi.c`` with the five model sources (Verilator compiles them as C++). Handles are ``chandle``.

.. list-table::
   :header-rows: 1

   * - Call
     - Use
   * - ``cgf_dpi_syn_of_degree(d)``
     - Syndrome word of a single one at degree d
   * - ``cgf_dpi_row_len(r)``, ``cgf_dpi_col_len(c)``
     - Highest valid degree of a row or column
   * - ``cgf_dpi_bch_decode(syn, len, nerr, d0, d1, d2)``
     - One component. Returns 1 on failure. Degrees in increasing order, unused ones zero
   * - ``cgf_dpi_tx_new()``, ``_tx_push(tx, data, sof)``, ``_tx_pop(tx, line)``, ``_tx_slot(tx)``
     - Transmit. Push returns nonzero if ``sof`` disagrees with the slot. Pop returns 1 when a line word was taken
   * - ``cgf_dpi_chan_new(seed, ber)``, ``_chan_set_ber``, ``_chan_set_pattern(ch, on, seed, ber)``, ``_chan_burst(ch, bit, len, full)``, ``_chan_offset(ch, n)``, ``_chan_apply(ch, din, dout)``, ``_chan_flips(ch)``
     - Line channel. Apply returns the bits flipped in that word
   * - ``cgf_dpi_pattern(seed, block, ber)``, ``_pattern_get(i, row, col)``
     - Error pattern of one block, the same one the threshold run used
   * - ``cgf_dpi_rx_new(reverting, iterations)``, ``_rx_push(rx, line)``, ``_rx_pop(rx, data, sof, uncorr)``
     - Receive expectation. Pop returns 1 when a corrected info word was taken
   * - ``cgf_dpi_rx_blocks(rx)``, ``_rx_result(rx, blk, uncorr, ones, zeros)``
     - Per-block flag and flip counts
   * - ``cgf_dpi_rx_flip(rx, blk, r, c)``, ``_rx_snap_row(rx, blk, b, r)``, ``_rx_snap_col(rx, blk, b, c)``
     - Bitmap bit and SR or SC at boundary b, for the last four blocks (-1 otherwise)
   * - ``cgf_dpi_dec_new()``, ``_dec_clear``, ``_dec_add_error(dec, r, c)``, ``_dec_load_pattern(dec, seed, blk, ber)``, ``_dec_run(dec, rev, iter, uncorr, ones, zeros)``, ``_dec_flip``, ``_dec_snap_row``, ``_dec_snap_col``
     - Stand-alone decoder on an error pattern over the zero codeword, for unit testbenches
   * - ``cgf_dpi_rs_encode_frow(din, dout)``, ``cgf_dpi_rs_decode_frow(din, dout, uncorr, corrected)``
     - RS on one 4080-byte frame row (byte 0 in bits 32639:32632). ``corrected`` holds a 4-bit count per subrow, subrow i in bits 4i+3:4i. Decode returns the number of uncorrectable subrows

Tests
-----

``make test-model`` builds the model with -O2 and runs the checks below. It fails if any check fails or if galois or reedsolo cannot be imported (``pip install galois reedsolo``). It takes about a minute, most of it galois.

.. list-table::
   :header-rows: 1

   * - Check
     - What it compares
   * - ``cgf_model_test``: field and generator
     - alpha^1023 = 1, every inverse, g(alpha^1..6) = 0
   * - ``cgf_model_test``: component decoder
     - Every weight 0 to 3 at the four component lengths, rejection of a root past the length, and 200,000 random or weight-4 syndromes against a Berlekamp-Massey decoder with an exhaustive root search
   * - ``cgf_model_test``: product encoder
     - All 2039 component syndromes zero, virtual zeros zero, parity stream round trip, position mapping
   * - ``cgf_model_test``: product decoder
     - 12 seeded blocks from 2.0e-3 to 4.6e-3, reverting on and off, 7 and 10 iterations, against a reference that recomputes every syndrome from the array and reverts at the end of the row pass: bitmap, flag, flip counts, column syndromes at every column-pass boundary, final row syndromes. Reverts, withheld columns and failing blocks must all occur
   * - ``cgf_model_test``: dead patterns
     - 50 isolated 4x4 patterns away from row 0 are flagged and none of their bits is flipped
   * - ``cgf_model_test``: streams
     - Three blocks through transmit, the pattern channel at 2.5e-3 and receive: FAS on the line, every info word back, flip count equal to the injected count
   * - ``cgf_model_test``: RS
     - 2,000 codewords with 0 to 11 byte errors
   * - ``cgf_model_dpi_tb``
     - The imports from Verilator: a component decode, one block through transmit, channel and receive, and an RS frame row
   * - ``check_galois.py``
     - Generator against ``galois.BCH(1023, 993)``, then for lengths 1023, 869, 1016 and 1015: parity of 150 messages, decode of 150 words of every weight 0 to 3, and 150 weight-4 words that must be rejected by both or miscorrected by both to the same codeword
   * - ``check_reedsolo.py``
     - 400 codewords with 0 to 16 byte errors against ``reedsolo.RSCodec(16)``: same encoding, up to 8 errors corrected, above 8 rejected by both or decoded by both to the same word. Also 20 interleaved frame rows

Decoding threshold
------------------

``make threshold`` decodes blocks 0 to 1999 of base seed 1 at BERs on a grid of 0.01e-3 from 0.01e-3 to 6.00e-3, bisecting for the highest grid BER with no residual error in any block (4 threads). A residual error is any array bit where the bitmap differs from the injected pattern. The run takes well under a minute.

.. list-table::
   :header-rows: 1

   * - Decoder
     - Highest BER with no residual error
     - First failing grid BER
   * - Reverting on, 7 iterations
     - 3.76e-3
     - 3.77e-3 (2 blocks)
   * - Reverting off, 7 iterations
     - 3.76e-3
     - 3.77e-3 (3 blocks)
   * - Reverting off, 10 iterations
     - 3.83e-3
     - 3.84e-3 (3 blocks)

The RTL target is therefore 3.76e-3 with these 2,000 blocks. Note that the search assumes the error count rises with BER, which is not exact near the threshold. With reverting on, one block (block 1707) fails at 3.72e-3, below the figure, while 3.73e-3 to 3.76e-3 decode cleanly. With reverting off the same block decodes at 3.72e-3 with 10 iterations but not with 7. Reverting gives no gain in this figure with the rules above.

Dead-pattern bound
------------------

``dead_pattern_bound.py`` sums the probabilities of the minimal dead patterns. A 4x4 pattern (four rows with errors in the same four columns) is counted C(1015,4) C(1023,4) + C(1015,3) C(869,4) times, because a pattern on row 0 must avoid columns 0 to 153, and has probability p^16. We also add the next minimal patterns, 5x5 grids with exactly four errors in every row and column (120 fillings per grid, probability p^20). Any other set in which every row and column holds at least four errors either contains a 4x4 pattern, and is already counted through it, or has 24 errors or more. At 3.8e-3 the 5x5 term is about 0.1% of the 4x4 term, and the next class would be smaller still.

The sum is a lower bound for two reasons. First, a component holding four or five errors never flips one of them: a t=3 decode that succeeds adds a pattern e' with e + e' a codeword, and with weight at least 7 that forces e' to be disjoint from e. Bits of a dead pattern lie only in its own rows and columns, so the pattern stays in place as long as none of those components collects six or more errors. Second, the sum over patterns overstates the probability that at least one occurs, so the script subtracts a Bonferroni pair term. It counts every pair of patterns by how many rows and columns they share and bounds their overlap from above. That term is below 0.1% of the sum over the grid range. The first argument does not hold when other errors pile into a pattern's rows before they are cleared, which is common only near the threshold. That is why the measured rate there exceeds the bound by many orders of magnitude.

``make bound-check`` scans the grid upward from the point after the threshold (``MODEL_THRESHOLD_GRID`` = 376) with the same 2,000 blocks and reverting on, takes the two lowest BERs with block errors and checks that the measured block error rate is not below the bound. It fails if it cannot find two such BERs.

.. list-table::
   :header-rows: 1

   * - BER
     - Block errors of 2,000
     - Measured rate
     - Bound
   * - 3.77e-3
     - 2
     - 1.0e-3
     - 3.3e-18
   * - 3.78e-3
     - 4
     - 2.0e-3
     - 3.5e-18

Limits
------

The transmit model always places a frame-start word in slot 0, so the client realignment rules of the interface page (underrun zeros and discards) are left to the testbench. It does not write the in-band mode announcement byte (frame row 0, byte 13), and the receive model has no aligner: it expects aligned words from the first word of block 0 and decodes every block. Decode cuts, out-of-frame blocks and mode changes are not modelled.
