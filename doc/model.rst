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
     - Transmit and receive streams, scrambler, line channel, FEC mode changes and bypass
   * - ``cgf_rs.c``
     - RS(255,239) over GF(256), 16-way interleave of a frame row
   * - ``cgf_regen.c``
     - Regenerator path, and the check of a transmitted stream
   * - ``cgf_model_dpi.c``, ``cgf_model_dpi.h``, ``cgf_model_dpi.svh``
     - DPI wrappers and their SystemVerilog imports
   * - ``cgf_threshold.c``
     - Threshold bisection, block error rate scans and the reverting comparison table
   * - ``cgf_dead_patterns.c``
     - Seeded 4x4 dead patterns and case files decoded with reverting on and off
   * - ``cgf_revert_case.c``
     - Search of the seeded blocks for the case file ``top_revert_4err.txt``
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

The default rule set (``CGF_RVT_LOAD_VETO``) defers each undo to the next column pass and gives the same result as reverting every marked row at the end of its row pass. The reference decoder in the self-test implements that immediate form independently, and the two agree on every block tried.

1. When ``cgf_dec_run`` starts, zero[r] is set for every row whose syndrome is zero as loaded.
2. Row pass k clears every revert mark before it starts. Marks therefore live for one row pass and the column pass after it, and a row that later decodes successfully carries no stale mark.
3. In row pass k (k >= 2), a row that was clean at the start of column pass k-1, has a nonzero syndrome and fails is marked. A row that succeeds is decoded as usual and is not marked. A clean row whose syndrome is zero is left alone.
4. At the start of column pass k the snapshot clean[r] = (SR[r] = 0) or mark[r] is taken. A marked row counts as clean because its syndrome returns to zero once its undos are applied during this pass.
5. Before column c is decoded in column pass k (k >= 2), each tentative flip recorded for column c in column pass k-1 whose row is marked is undone. The bitmap bit, SC[c] and SR[row] are all updated. Column c is then decoded from the restored SC[c].
6. A column whose successful decode would flip a row with zero[r] set is vetoed. None of its flips are applied and SC[c] keeps its syndrome, while its undos stay applied.
7. Any other column pass flip on a row with clean[r] set is tentative and recorded for column c (at most three per column and pass). Flips on other rows are firm.
8. Every column pass but the last rewrites the record of every column, an empty record included, and the records of column pass k replace those of column pass k-1 when the pass ends. The last column pass records nothing and is otherwise like the others.
9. With reverting off, none of the above applies and every success is applied.

Between row pass k and the undos of column pass k the stored syndromes still contain the tentative flips, so the row-pass boundary snapshots differ from the immediate form. Column-pass boundaries are identical in both forms.

A record lists its rows in the order the solver returns the degrees (increasing degree, so decreasing row), and the undos of a column come out in record order.

Note what a clean row does in the next row pass. Its syndrome is exactly that of its tentative flips, so with three or fewer of them the row decode finds those same positions and flips them back. Only a row with four or more tentative flips can fail and be marked. Rows that row pass 1 miscorrected onto a codeword count as clean, and the column passes that repair them make tentative flips that the next row pass tends to reject. A row with zero[r] set is never touched by a column flip, so it keeps a zero syndrome for the whole run and is never marked.

Rule sets
~~~~~~~~~

The reverting argument of ``cgf_dec_run`` and ``cgf_rx_new`` selects the rule set. 1 (``CGF_RVT_ON``) selects the default, set 5, and the DPI passes its reverting argument through unchanged. Sets 2 to 4, 6 and 7 are kept for ``make revert-table``.

.. list-table::
   :header-rows: 1

   * - Value
     - Rule set
   * - 0 (``CGF_RVT_OFF``)
     - No reverting, every success is applied
   * - 2 (``CGF_RVT_FAILED_ROW``)
     - The earlier rules. No veto (rule 6), and in the last column pass a column whose correction would touch any clean row is withheld, that is not corrected at all
   * - 3 (``CGF_RVT_WHOLE_COLUMN``)
     - As 2, but when any row of a column's record is marked, every tentative flip of that record is undone, on the other rows too. A tentative bit that a successful row decode already flipped back is left as it is.
   * - 4 (``CGF_RVT_FLIP_BACK``)
     - As 2, but a clean row whose successful decode would flip back a bit recorded as tentative in column pass k-1 is marked instead, and its decode is not applied
   * - 5 (``CGF_RVT_LOAD_VETO``)
     - Rules 1 to 8 above, the default
   * - 6 (``CGF_RVT_NO_WITHHOLD``)
     - As 2 without the withholding, which is set 5 without the veto
   * - 7 (``CGF_RVT_VETO_WITHHOLD``)
     - As 2 with the veto, which is set 5 with the withholding

All sets keep within the same schedule (undos only in the next column pass before the column is decoded, at most three undos and three flips per column). Sets 3 and 4 also need the tentative records of column pass k-1 looked up by row during row pass k, which the others do not.

``make revert-table`` decodes blocks 0 to 1999 of base seed 1 at 3.8e-3, 3.9e-3, 4.0e-3 and 4.2e-3 with every rule set at seven iterations and without reverting at seven and ten. It prints the blocks with a residual error, the post-decoding BER, the undos of column passes 2 to 6 with the number of them that the same column flips again in the same pass, and the blocks with a residual error but no flag. It takes about a minute with 4 threads. The table and the choice of set 5 are in the section "Dynamic reverting" of the specification.

Transmit, channel and receive
-----------------------------

The transmit model takes client info words, 239 per frame, writes FAS and MFAS into bytes 0 to 6 of info word 0 and the mode announcement into byte 13, encodes row parity as rows complete and column parity at the block end, places the parity stream with the 18 frame row lag (block 0's first 18 frame rows carry zeros), scrambles and queues the 255 line words of each frame once the frame's last info word is pushed. The first word pushed is info word 0 of the frame with MFAS 0.

The channel acts on line words counted from line bit 0. It can add a binary symmetric channel with geometric gaps, the exact block patterns of ``cgf_pattern_block`` (block k starting at line bit 1,044,480 k), bursts at a given line bit (every bit flipped, or each with probability 1/2), and a bit slip that delays the stream by n bits from the current word on.

The receive model takes aligned line words from the first word of block 0, descrambles, collects the information and the parity stream of each block, and decodes a block when frame row 47 of the block has arrived (after frame 3 of the next block). It then queues the block's 1912 corrected info words with their frame start and uncorrectable flags. It keeps the per-block results and the full decoder state (bitmap and snapshots) of the last four blocks.

FEC modes and bypass
~~~~~~~~~~~~~~~~~~~~

Both models start in super-FEC mode with no change pending. Without a request they behave as a plain super-FEC link, and byte 13 of every frame carries 0x3F (super-FEC, nothing pending).

A change request (``cgf_tx_request``, mode and a lead L of 32 to 62) waits for the next block start, which is the push of info word 0 of a frame whose frame count is a multiple of 8. At each block start the transmitter first counts a pending change down, switching its mode when the count reaches zero, and then takes a waiting request with d = L. Byte 13 of every frame is then ``{next mode, d}`` while a change is pending and ``{active mode, 63}`` otherwise. A request made while another one waits or counts down is refused with 1, and a lead or mode out of range with -1. The testbench calls it in the cycle in which it drives ``cfg_fec_commit``, so it must commit away from a block start to keep the model and the design on the same block.

The FEC lanes of a frame row follow the table of the interface page ("Mode control"). In an RS block, ``cgf_rs_encode_frow`` writes the parity of frame rows 18 to 31, and of rows 0 to 17 too when the block before was also RS. Rows 0 to 17 after a super-FEC block keep that block's parity stream, and rows 0 to 17 of a super-FEC block after an RS block are zero. The super-FEC encoder runs in both modes, but its parity is placed only as the table says.

The receive model takes the mode and the bypass setting of a block when the block's first line word is pushed. ``cgf_rx_bypass`` sets the level that the next block start takes. Byte 13 of frame row 0 of each frame is read after descrambling and before any correction, and after frame 7 of block b the eight bytes are voted. If at least 5 of them are equal with a mode of 0 or 1 and d from 1 to 62, a switch to that mode is scheduled at block b + d, replacing any earlier schedule. An agreed byte with d = 63 schedules a switch at block b + 1 when its mode differs from the active one and otherwise drops any schedule. The model is always in frame and in multiframe, so every frame votes.

In an RS block each frame row is RS decoded from its own 4080 bytes as the frame arrives, and the corrections of the information lanes are written into the stored words unless the block is in bypass. Frame rows 0 to 17 of an RS block whose previous block mode is super-FEC are not decoded and count 16 uncorrectable codewords each. ``cgf_rx_row_skipped`` gives, for such a row, the symbols that a decode would have fixed, so a test can show that the row held line errors.

Each block takes its previous block mode at its block start. Normally that is the mode of the block before. Block 0 takes the value given by ``cgf_rx_hold`` (super-FEC without it). A caller that knows the sync of each block start says so with ``cgf_rx_start_sync`` before the block's first word, as the regenerator model and both testbenches do. The held previous mode then stays through every block start out of frame or out of multiframe and moves again only at the first one in sync, as the interface page asks after a datapath reset. For example, after ``rst_n`` alone in frame 0 of the first RS block, the aligner is in multiframe again from frame 3, so frame rows 12 to 17 of that block leave without RS decoding, and the next block start, which is in sync, gives an RS block after an RS block. A codeword counts as corrected when the decoder fixed 1 to 8 symbols and as uncorrectable when it failed. The super-FEC decoder is not run on an RS block, whose result entry is all zero. Its words are queued at the same point as those of a super-FEC block, so the output order does not depend on the mode. A word of an RS block is flagged when one of its four lanes is in a frame row that was not decoded or holds an uncorrectable codeword. In a super-FEC block in bypass the decoder runs as usual and sets the flag, but its bitmap is not applied.

For example, with a request for RS and L = 32 pushed during block 0, block 1 announces 0x60 (RS, d = 32), block 32 announces 0x41, and block 33 is the first RS block and announces 0x7F. Its info words 0 to 1075 are flagged and it counts 288 uncorrectable codewords before any channel error.

Regenerator
-----------

The regenerator model (``cgf_regen_*``) takes the raw received line words and gives the line words that ``cgf_regen_top`` must transmit, one for each word received. Its own aligner follows the rules of the interface page ("Aligner to buffer and syndrome generator"): FAS at the lowest of the 512 shifts in hunt, presync, sync with up to two wrong FAS bits, out of frame at the fifth errored FAS, multiframe from two MFAS in a row and lost at the fifth mismatch, and LOF after the given number of frames. A hunt hit is a frame word 0, so the MFAS count advances there as at any other frame word 0. The aligned words are gathered into frames on the aligner's frame word count, and a frame ends early when a hunt hit restarts the count.

Inside it a receive model decodes the stream as above. The receive model counts frames on its own, so after a slip the regenerator feeds it filler frames until its frame in the block matches MFAS[2:0] of the next received frame. Byte 13 of a frame whose frame word 0 arrived out of frame or out of multiframe is changed to read 0xFF before the receive model sees it, so such a frame never votes. When a block's corrected words come out, the model picks for each word of a super-FEC block the corrected word, or the received word as it arrived if any frame row of the block up to frame row 47 (its last input word) came out of sync or the block got no slot (below). In an RS block the choice is made per frame row, as the specification asks: the lanes of a frame row whose 255 lanes all arrived in frame and in multiframe carry the RS corrections, and the other lanes are taken as received. A word with a lane out of sync is replaced by all ones (ODU-AIS). FAS, the receive MFAS count and the announcement are then written into info word 0 of every frame.

The aligner gives block slots by the rule of the specification ("Blocks and slots"). It counts every line word it takes, in every state, and at each block start (frame word 0 of a frame whose MFAS count has bits 2:0 at 0, also in hunt and presync) it gives the next slot of the rotation 0, 1, 2 only if at least ``CGF_SLOT_FREE_WORDS`` = 6,000 line words have come since that slot was last given. Otherwise the block gets no slot and the rotation stays where it is, so the next block start asks for the same slot. Every slot is free in a new regenerator. A super-FEC block with no slot is never decoded, whatever its sync, so its words are taken as received and flagged and it gives no monitor result. RS frame rows do not use the slot. For example, when a far end restarts at another frame phase as in ``far-restart`` of ``test-top``, the block of MFAS 144 starts 4,634 line words after the acquisition block that last took its slot, so it gets none, and the block of MFAS 152 takes that slot 2,040 words later.

The aligner forgets the last MFAS it read whenever it is out of frame, so after it finds the frame again it needs two MFAS in a row before it goes in multiframe. A word that a frame slip leaves open is completed with its missing lanes zero after descrambling, as in the design, and it leaves flagged and out of sync.

The transmitted frames are the received frames, with the same lengths and MFAS. When a frame follows one that was cut short, or its MFAS is not the last one plus one, we have a transmit slip. The block in progress ends with the frame before, and the encoder is held from the slip up to the next block start after it. The frames in between go out with zeros in their super-FEC lanes and RS parity in their RS frame rows, and the block at that block start counts as the first block after a reset. A block is encoded with the model's product encoder and framed by the table of the interface page ("Mode control"), so its frame rows 0 to 17 carry the previous block's parity stream, zeros or RS parity. The first block after ``cgf_regen_new`` counts as the first block after a reset. A datapath reset alone is modelled by a new regenerator that is given the held modes with ``cgf_regen_hold``. The testbench takes the receive modes from ``cgf_regen_rx_modes`` of the old one at the fall of ``rst_n`` and the transmit mode from the last block on ``tx_line``, because the model's transmitter runs about half a block ahead of the design's. The transmit mode follows one of two rules:

* by default it changes only through ``cgf_regen_tx_request(regen, block, mode, lead)``, which the transmitter takes at the start of the given block and counts down as the terminal model does, and byte 13 is the transmitter's own announcement;
* with ``cgf_regen_follow`` set, each block is sent in the mode it was received in and byte 13 keeps the received byte. An ODU-AIS word keeps 0xFF there, as the specification asks.

Transmit blocks are numbered as they are sent, a block cut by a slip or begun at one counting as a block of its own. The model works a block at a time, so the line words of a block come out once frame 3 of the next block has been received.

The same receive side also gives the words that the terminal build puts on ``m_axis`` once ``cgf_regen_client_on`` is called, so that a terminal test can follow a receive MFAS jump or a far-end restart. They come out a frame at a time in the order the frames were received, one word for each info word whose first lane arrived. A word whose lanes all arrived in frame and in multiframe is chosen as above. Any other word is taken as received and flagged, where the regenerator sends ODU-AIS. Each word carries four flags: frame start, not corrected, out of frame when its first lane arrived, and a lane out of frame or out of multiframe. The interface page gives the out-of-frame flag of ``m_axis`` by the first lane in the port table and by the sync of every lane in the buffer stream, so the model gives both.

``cgf_regen_check_*`` decodes a transmitted stream, given the transmit mode of each block with its words. It finds the frames by their FAS and tracks slips the way the model makes them. A whole super-FEC block must have every row and column syndrome zero and its 5,266 reserved stream bits zero, every RS codeword of a whole RS frame row must decode with no correction, and the FEC lanes of frame rows 0 to 17 of a super-FEC block after an RS block, a slip or the start, and of every super-FEC frame row from a slip to the next block start, must be zero. It also counts the frames, the cut frames, the frames without FAS at word 0, the slips, the whole blocks whose announcement bytes agree by the receive vote rule (and those that name RS), and the ODU-AIS frames with byte 13 other than 0xFF, and it returns the descrambled info words of whole frames with their MFAS. The self-test ``dv/regen/cgf_regen_test.c`` runs in ``make test-regen`` and is described in the test plan.

.. list-table::
   :header-rows: 1

   * - Call
     - Use
   * - ``cgf_regen_new(reverting, iterations)``, ``cgf_regen_free``
     - A regenerator that starts like one after both resets, with ``CGF_LOF_FRAMES`` of 3
   * - ``cgf_regen_push_raw(regen, line)``
     - Raw received line word through the model's aligner, returns 1 when the word is in frame and in multiframe
   * - ``cgf_regen_push(regen, line, sync)``
     - Aligned received line word with its sync flag, frame word 0 every 255 words from the first
   * - ``cgf_regen_pop(regen, line)``, ``cgf_regen_pop_block(regen, line, block)``
     - Expected transmit line word (1 when one was taken), with the number of its transmit block
   * - ``cgf_regen_follow(regen, on)``, ``cgf_regen_tx_request(regen, block, mode, lead)``
     - Transmit mode rules above. A request returns 1 while another waits or counts down or while the mode follows the receiver, and -1 for a mode or lead out of range
   * - ``cgf_regen_lof_frames(regen, frames)``, ``cgf_regen_align_status(regen, align)``
     - LOF frame count of the aligner, and its state (in frame, in multiframe, shift, LOF, LOF seen, hunt hits, and the frame word and MFAS count of the last raw word)
   * - ``cgf_regen_bypass(regen, on)``
     - Decoder bypass request. Every block start of the aligner takes the request as it stands when the block's frame word 0 is pushed, and the receive model decodes that block with it
   * - ``cgf_regen_hold(regen, tx_mode, rx_mode, rx_prev_mode)``, ``cgf_regen_rx_modes(regen, mode, prev_mode)``
     - Modes kept through a datapath reset alone, given to a new regenerator, and the receive mode and previous block mode of the block in progress. A frame begun at a block start counts as past that block start, as in the design, although the receive model takes the frame only when it ends
   * - ``cgf_regen_client_on(regen)``, ``cgf_regen_client_pop(regen, info, flags)``
     - Received info words as the terminal build outputs them, with the frame start, not-corrected, out-of-frame (first lane) and out-of-sync (any lane) flags in bits 0 to 3
   * - ``cgf_regen_client_pop_word(regen, info, word)``
     - The same word with its receive block, its index in the block and the line word that completed its first lane, counted from the first word pushed, so a testbench can give it its ``CGF_D_RX`` cycle, and the number of bits in which it differs from the word as received
   * - ``cgf_regen_rx_block_info(regen, block, info)``
     - What became of a receive block once its words are out: the MFAS count of its first frame (-1 for a filler frame), its slot (-1 for none), its mode, whether its super-FEC decode reached its words, and the decoder's flag and corrected ones and zeros. Returns -1 before that
   * - ``cgf_regen_block_status(regen, block, status)``
     - Whether a sent block was corrected, its ODU-AIS words, its transmit and receive modes, byte 13 of its first frame, its first MFAS, whether the encoder was held, its line words, and its RS frame rows that arrived in sync but were not RS decoded, with the symbols a decode would have fixed in them
   * - ``cgf_regen_check_new``, ``_push(check, line, mode)``, ``_pop(check, info)``, ``_pop_mfas(check, info, mfas)``, ``_counts_get``
     - Stream check and its counts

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
     - Stand-alone decoder on an error pattern over the zero codeword, for unit testbenches. ``rev`` is a rule set value
   * - ``cgf_dpi_dec_mark(dec, k, r)``, ``_dec_clean(dec, k, r)``
     - Revert mark of row r set in row pass k, and clean[r] of column pass k (0 or 1, -1 outside the run)
   * - ``cgf_dpi_dec_rec(dec, k, c, e)``, ``_dec_rec_tentative(dec, k, c, e)``
     - Row of entry e (0 to 2) of the record that column pass k wrote for column c, -1 past the last entry. The second call gives the entry's tentative bit, which is 1 for every entry because the model records tentative flips only
   * - ``cgf_dpi_dec_undo(dec, k, c, e)``
     - Row of undo e applied to column c in column pass k, -1 past the last undo
   * - ``cgf_dpi_dec_vetoed(dec, k, c)``
     - 1 when column c was vetoed in column pass k. With sets 2 to 4 and 7 a correction withheld in the last column pass also counts as vetoed there
   * - ``cgf_dpi_dec_load_zero(dec, r)``
     - 1 when row r had a zero syndrome at load (-1 outside 0 to 1015)
   * - ``cgf_dpi_dec_dead(dec, h)``
     - Components that found a dead pattern in half-pass h, 1 to 14 (row pass k is 2k-1, column pass k is 2k). With sets 5 and 7 any of them flags the block
   * - ``cgf_dpi_dec_withheld(dec, c)``
     - ``_dec_vetoed`` of the last column pass, kept for older testbenches
   * - ``cgf_dpi_rs_encode_frow(din, dout)``, ``cgf_dpi_rs_decode_frow(din, dout, uncorr, corrected)``
     - RS on one 4080-byte frame row (byte 0 in bits 32639:32632). ``corrected`` holds a 4-bit count per subrow, subrow i in bits 4i+3:4i. Decode returns the number of uncorrectable subrows
   * - ``cgf_dpi_tx_request(tx, mode, lead)``, ``_tx_mode(tx)``, ``_tx_pending(tx)``, ``_tx_announce(tx)``
     - Change request (0 taken, 1 pending, -1 out of range), active mode, pending flag and byte 13 of the frame being pushed
   * - ``cgf_dpi_rx_bypass(rx, on)``, ``_rx_mode(rx)``, ``_rx_started(rx)``
     - Bypass for the next block start, the mode of the block being received and the number of blocks started
   * - ``cgf_dpi_rx_hold(rx, mode, prev_mode)``, ``_rx_start_sync(rx, sync)``
     - Modes kept through a datapath reset alone, and the sync of the next block start (see "FEC modes and bypass")
   * - ``cgf_dpi_rx_block_status(rx, blk, mode, bypass, rs_corrected, rs_uncorr, vote_mode, vote_dist, vote_count)``
     - Mode and bypass of a started block, its corrected and uncorrectable RS codewords so far, and its vote (``vote_mode`` -1 when no frame carried a valid announcement). Returns -1 for a block not started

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
     - 12 seeded blocks from 2.0e-3 to 4.6e-3 at 7 and 10 iterations, against a reference that recomputes every syndrome from the array and reverts at the end of the row pass. Seven blocks use the default rules, one the earlier rules (set 2) and four no reverting. Compared are the bitmap, flag, flip counts, column syndromes at every column-pass boundary, final row syndromes, the load vector, and per pass the marks, clean snapshot, records (empty ones included), undos and vetoed columns. Reverts, vetoes, a withholding of set 2 and failing blocks must all occur
   * - ``cgf_model_test``: dead patterns
     - 50 isolated 4x4 patterns away from row 0 are flagged and none of their bits is flipped
   * - ``cgf_model_test``: scrambler
     - The keystream of a scrambled all-zero frame against FF FF 4E 91 05 D2 13 1F 77 E7 from the MFAS byte on and against 1 + x + x^3 + x^12 + x^16 bit by bit, the FAS bytes left clear, and byte 13 of an all-ones line descrambled to 0xE0
   * - ``cgf_model_test``: streams
     - Three blocks through transmit, the pattern channel at 2.5e-3 and receive: FAS on the line, every info word back with 0x3F in byte 13, flip count equal to the injected count
   * - ``cgf_model_test``: RS
     - 2,000 codewords with 0 to 11 byte errors
   * - ``cgf_model_test``: FEC mode changes
     - 70 blocks with a change to RS (L = 32, switch at block 33) and back (L = 32, switch at block 67), and a request while pending that must be refused. Byte errors in every RS codeword (0 to 8, and 20 in one codeword of blocks 34 and 65), super-FEC errors at 2.5e-3 in blocks 31, 32, 67 and 68, bypass in blocks 35 (RS) and 68 (super-FEC), and 3 of 8 errored announcement bytes in every announcing block, except block 20 where 4 frames agree on a wrong switch. Checks the announcement of every frame, the zero FEC area of rows 0 to 17 of block 67, the mode, bypass, vote and RS counts of every block, and every word and flag against the sent words with the errors that no correction removes
   * - ``cgf_dead_patterns case``
     - ``top_dead_4x4.txt`` and ``top_dead_4x4_revert.txt`` flagged with reverting on and off, ``top_revert_4err.txt`` corrected with reverting on and flagged with it off. The two generated case files must come out of their generators unchanged
   * - ``cgf_model_dpi_tb``
     - The imports from Verilator: a component decode, one block through transmit, channel and receive, and an RS frame row
   * - ``check_galois.py``
     - Generator against ``galois.BCH(1023, 993)``, then for lengths 1023, 869, 1016 and 1015: parity of 150 messages, decode of 150 words of every weight 0 to 3, and 150 weight-4 words that must be rejected by both or miscorrected by both to the same codeword
   * - ``check_reedsolo.py``
     - 400 codewords with 0 to 16 byte errors against ``reedsolo.RSCodec(16)``: same encoding, up to 8 errors corrected, above 8 rejected by both or decoded by both to the same word. Also 20 interleaved frame rows, and the streams with a change to RS: the parity of the 94 RS frame rows sent, and the 3,824 words of two RS blocks with 0 to 12 byte errors per codeword received as reedsolo corrects them, flagged where it fails

Decoding threshold
------------------

``make threshold`` decodes blocks 0 to 1999 of base seed 1 at BERs on a grid of 0.01e-3 from 0.01e-3 to 6.00e-3, bisecting for the highest grid BER with no residual error in any block (4 threads). A residual error is any array bit where the bitmap differs from the injected pattern. The run takes well under a minute.

.. list-table::
   :header-rows: 1

   * - Decoder
     - Highest BER with no residual error
     - First failing grid BER
   * - Reverting on, 7 iterations
     - 3.79e-3
     - 3.80e-3 (2 blocks)
   * - Reverting off, 7 iterations
     - 3.76e-3
     - 3.77e-3 (3 blocks)
   * - Reverting off, 10 iterations
     - 3.83e-3
     - 3.84e-3 (3 blocks)

The RTL target stays 3.76e-3 with these 2,000 blocks, which the default rules decode without a residual error. Note that the search assumes the error count rises with BER, which is not exact near the threshold. With reverting on, block 1707 fails at 3.72e-3 and two blocks fail at 3.78e-3, while 3.73e-3 to 3.77e-3 and 3.79e-3 decode cleanly. With reverting off block 1707 also fails at 3.72e-3, and it decodes there with 10 iterations. The block error rates above the threshold are in the section "Dynamic reverting" of the specification.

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
   * - 3.78e-3
     - 2
     - 1.0e-3
     - 3.5e-18
   * - 3.80e-3
     - 2
     - 1.0e-3
     - 3.8e-18

Dead 4x4 patterns
-----------------

``make dead-4x4`` decodes 200 seeded 4x4 patterns (four random rows and four random columns, a draw that puts row 0 on a virtual zero is repeated, no other errors) at seven iterations with reverting on and off. The four rows of such a pattern have the same syndrome apart from the length of row 0, and so do the four columns, so either all four rows accept their four errors (and miscorrect onto the same three columns) or none does, and likewise for the columns.

.. list-table::
   :header-rows: 1

   * - Rows accept
     - Columns accept
     - Patterns of 200
     - Without reverting
     - With reverting
   * - No
     - No
     - 145
     - Nothing is flipped, flagged with 16 wrong bits
     - The same
   * - Yes
     - No
     - 28
     - The rows grow the pattern to 4x7, which no column accepts, flagged with 28 wrong bits
     - The same
   * - No
     - Yes
     - 22
     - The columns grow the pattern to 7x4, flagged with 28 wrong bits
     - Every column is vetoed, flagged with 16 wrong bits
   * - Yes
     - Yes
     - 5
     - The rows grow the pattern to 4x7 and the columns to 7x7, a product codeword of weight 49, with no flag
     - The rows grow the pattern to 4x7, every column is vetoed, flagged with 28 wrong bits

So with reverting all 200 patterns are flagged, and without it 5 end on another codeword with no flag. The columns of such a pattern always add three rows that were free of errors at load, which is what the veto catches. The target fails if any pattern ends other than its class predicts, with the wrong-bit counts above, or if any is unflagged with reverting.

The same target then puts every pattern on top of background errors (``cgf_dead_patterns mixed``), pattern k on seeded block k of the threshold runs at 1e-3 and at 3.76e-3, where a background error on a pattern bit cancels it. It fails if any block ends on a wrong codeword with no flag. Last, it decodes the 2,000 seeded blocks at the threshold grid point and fails if any is flagged.

.. list-table::
   :header-rows: 1

   * - Background BER
     - Dead-pattern flag
     - Flagged
     - Corrected
     - Wrong codeword, no flag
   * - 1e-3
     - off (before)
     - 198
     - 1
     - 1 (pattern 184)
   * - 1e-3
     - on
     - 199 (1 by the flag)
     - 1
     - 0
   * - 3.76e-3
     - off (before)
     - 179
     - 16
     - 5 (patterns 48, 55, 97, 121 and 184)
   * - 3.76e-3
     - on
     - 185 (6 by the flag)
     - 15
     - 0

The unflagged blocks are all patterns whose rows and columns accept, closed on the 7x7 codeword of weight 49 in a late pass, after the background errors around them were corrected. Pattern 144 at 3.76e-3 is flagged by the rule although it decodes correctly. None of the 2,000 seeded blocks at 3.76e-3 is flagged, and the thresholds of ``make threshold`` are unchanged (3.79e-3 with reverting, 3.76e-3 and 3.83e-3 without), because the flag changes no flip. ``top_dead_4x4_mixed.txt`` is pattern 97 on its block at 3.76e-3 (``cgf_dead_patterns show -s 1 -k 97 -b 3.76e-3``). It is flagged with reverting on and ends on a wrong codeword with reverting off.

The same target, and ``make test-model``, decode the case files of the top-level tests. ``top_dead_4x4.txt`` (rows 100 to 103, columns 200 to 203) is in the first class and is flagged with reverting on and off. ``top_dead_4x4_revert.txt`` is pattern 12 of seed 1, in the third class. ``top_revert_4err.txt`` is block 1 of seed 1 at 4.0e-3, the first block that ``cgf_revert_case`` accepts. The search asks for a row with four errors that row pass 1 miscorrects and that ends wrong without reverting, an undo on that row that the same column does not make again in its pass, and a block that decodes with reverting. In that block row 536 holds errors at columns 230, 353, 723 and 767, and column pass 6 undoes its tentative flip at column 602. Without reverting the block is flagged with 75 wrong bits.

Limits
------

The transmit model always places a frame-start word in slot 0, so the client realignment rules of the interface page (underrun zeros and discards) are left to the testbench. The receive model has no aligner. It expects aligned words from the first word of block 0, decodes every block and counts every frame as in frame and in multiframe, so every frame takes part in the vote. Decode cuts and out-of-frame blocks are not modelled, and neither are the frame rows that the design leaves undecoded and uncounted because they arrived out of frame. Both models start in super-FEC mode with bypass off, as after both resets.
