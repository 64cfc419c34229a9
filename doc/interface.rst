Interface
=========

This page gives everything that can be seen at the ports of the two tops and on the streams between units. Names of constants refer to the localparam include files in ``rtl/include`` (``cgf_gf.vh``, ``cgf_code.vh``, ``cgf_frame.vh``, ``cgf_sched.vh``). Bit 511 of a word is transmitted first, and byte 0 of a word is bits 511:504. A GF(2^10) element is a 10-bit vector in the polynomial basis of x^10+x^3+1, bit i being the coefficient of alpha^i. A syndrome word is 30 bits wide and holds {S5, S3, S1}, with S1 in bits 9:0.

The terminal top ``cgf_term_top`` exists. The regenerator top ``cgf_regen_top`` and the APB4 register port are not built yet, and their rows below are marked as such.

Clock and resets
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 320 MHz in the reference flow.
   * - ``rst_n``
     - in
     - 1
     - Datapath reset, active low, asserted asynchronously and released through ``cgf_rst_sync``.

While ``rst_n`` is low and for the three cycles of the reset synchronizer after its release, ``s_axis_tready``, ``tx_line_valid`` and ``m_axis_tvalid`` are low and ``rx_line_valid`` and ``tx_line_req`` are ignored. The first line word accepted after reset is the one that arrives in the first cycle in which the synchronized reset is high. That word and the following ones start the aligner's hunt.

Line receive
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_line_valid``
     - in
     - 1
     - A line word is present. There is no backpressure.
   * - ``rx_line_data``
     - in
     - 512
     - Raw, unaligned, scrambled line bits. Bit 511 arrived first.

The gearbox envelope is 255 words in every 374 cycles. The 119 empty cycles of a period are placed once per run (spread, bunched or seeded random) and the placement repeats in every period. A word can move by at most ``CGF_JITTER`` cycles from that placement.

Line transmit
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tx_line_req``
     - in
     - 1
     - The TX gearbox asks for one line word.
   * - ``tx_line_valid``
     - out
     - 1
     - High exactly ``CGF_D_TX`` cycles after each accepted request, never otherwise.
   * - ``tx_line_data``
     - out
     - 512
     - Framed, encoded, scrambled line word, with injected errors.

Requests follow the same envelope as the receive side. The first line word after reset is word 0 of a frame with MFAS 0, so it starts block 0. ``CGF_D_TX`` is 8. A request made while ``rst_n`` is low is ignored, and a request in the first cycle after release is served. A reset in mid-traffic drops the words in flight and the next line word is again word 0 of MFAS 0.

Line word k of a frame holds frame lanes 4k to 4k+3, and frame lane 255r+j is lane j of frame row r. Lanes 0 to 238 of a row carry info words in slot order, four lanes each, and lanes 239 to 254 carry the parity stream. Frame row k of a block (k = 0 to 31, counted from the frame with MFAS[2:0] = 0) takes, in FEC lane 239+j, stream bits 2048m+128j to 2048m+128j+127 of block b, where m = k-18 and b is the current block for k of 18 or more, and m = k+14 and b is the previous block otherwise. Frame rows 0 to 17 of the first block after reset carry zeros there.

The scrambler runs over every bit of the frame except the 48 FAS bits. Its state s[15:0] is 16'hFFFF at the first bit of the MFAS byte. For each bit in transmission order the line bit is the data bit XOR s[15], and then s becomes {s[14:0], s[15]^s[14]^s[12]^s[3]}. The parity stream is computed on the unscrambled bits.

The parity stream of a block is the 30 row parity bits of rows 0 to 985, then the 30 column parity bits of columns 0 to 1022 (row 986 first), then 5,266 zeros. Row and column parity are both sent highest degree first. Information bit q of the block, bit 511-(q mod 512) of its info word q/512, sits at row (q+154)/993 and column (q+154) mod 993.

Client transmit (AXI4-Stream, terminal build)
---------------------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_tvalid``
     - in
     - 1
     - Client info word valid.
   * - ``s_axis_tready``
     - out
     - 1
     - Asserted in the cycle of the ``tx_line_req`` whose line word holds the first lane of the next info word.
   * - ``s_axis_tdata``
     - in
     - 512
     - One info word, four information lanes.
   * - ``s_axis_tuser[0]``
     - in
     - 1
     - Frame start. Marks info word 0 of a frame (the word whose first lane is overhead lane 0 of frame row 0).

A frame holds 239 info words, so ``s_axis_tready`` is high in the request cycle of each of the 239 info slots of a frame, except while a frame-start word waits for slot 0. A transfer takes place when both are high. Bytes 0 to 6 of info word 0 of each frame are replaced by FAS and MFAS, so the client's values there are not sent.

If ``s_axis_tvalid`` is low in a slot's request cycle, the slot is sent as zeros, frame timing holds and the sticky ``sts_tx_underrun`` is set. A word marked as frame start is always placed in info slot 0. A marked word offered at another slot waits there with ``s_axis_tready`` low, and its slots up to the end of the frame are sent as zeros with ``sts_tx_underrun`` set. An unmarked word offered at slot 0 is taken and discarded, and so is every following unmarked word, one per slot, with the slots sent as zeros, until a marked word arrives. Each discarded word counts in ``sts_tx_discard``. In either case the client is realigned within one frame.

Put another way, ``sts_tx_underrun`` is set by every slot without a transfer, and a discarded word sets only ``sts_tx_discard``. The discard state is entered when slot 0 takes an unmarked word and left when slot 0 takes a marked one. Reset clears it. ``s_axis_tready`` is a combinational function of ``tx_line_req``, ``s_axis_tvalid`` and ``s_axis_tuser[0]`` in the same cycle, which AXI4-Stream allows. The word taken in a request cycle has its first lane in the line word that leaves ``CGF_D_TX`` cycles later, so the payload to line word latency is 8 cycles for every word.

Client receive (AXI4-Stream without TREADY, terminal build)
-----------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_tvalid``
     - out
     - 1
     - One corrected info word, exactly ``CGF_D_RX`` cycles after the ``rx_line_valid`` cycle of the line word that held its first lane (see below for a bit offset).
   * - ``m_axis_tdata``
     - out
     - 512
     - The info word with the block's flips applied.
   * - ``m_axis_tuser[0]``
     - out
     - 1
     - Frame start: info word 0 of a frame.
   * - ``m_axis_tuser[1]``
     - out
     - 1
     - Not corrected: the word's block was not decoded (out of frame, slip, incomplete or cut) or stayed uncorrectable after seven iterations.
   * - ``m_axis_tuser[2]``
     - out
     - 1
     - Out of frame: the aligner was not in frame when the word's first lane arrived.

The line word that held the first lane is counted after alignment. The aligner rebuilds each frame word from the received word that holds its last bit and the one before. At bit offset 0 the two are the same word. At any other offset the reference is the received word that completes the aligned word holding the first lane, which is one received word after the one where that lane began.

Every line word that arrives carries zero or one info word start. The output carries exactly one word for each start, so the output word count equals the input word count for every block and in every state.

Configuration and status ports
------------------------------

Until the register file exists, the controls of the error injector and the aligner are top-level ports. They are sampled every cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cfg_inj_rand_en``
     - in
     - 1
     - Enables random injection.
   * - ``cfg_inj_rand_thr``
     - in
     - 16
     - A line word gets one flipped bit when the first draw of the injector's LFSR is below this value. The second draw gives the bit position.
   * - ``cfg_inj_mask_en``
     - in
     - 1
     - Enables directed injection.
   * - ``cfg_inj_mask_mfas``
     - in
     - 8
     - The frame (by its MFAS) that gets the mask.
   * - ``cfg_inj_mask_word``
     - in
     - 8
     - The word of that frame (0 to 254) that gets the mask.
   * - ``cfg_inj_mask``
     - in
     - 512
     - XORed into that line word after scrambling.
   * - ``sts_inj_count``
     - out
     - 32
     - Bits flipped by the injector since reset, wrapping.
   * - ``sts_tx_underrun``
     - out
     - 1
     - Sticky, cleared by reset.
   * - ``sts_tx_discard``
     - out
     - 16
     - Client words discarded for realignment, saturating.
   * - ``sts_oof``
     - out
     - 1
     - Aligner out of frame.
   * - ``sts_lof``
     - out
     - 1
     - Loss of frame.
   * - ``sts_oom``
     - out
     - 1
     - Out of multiframe.

The injector's LFSR is reset to 16'hACE1 and steps 32 times for every line word, each step being s = {s[14:0], s[15]^s[13]^s[12]^s[10]}. The state after the first 16 steps is compared with ``cfg_inj_rand_thr`` and bits 8:0 of the state after all 32 give the position, as the index into ``tx_line_data``. With a random hit and the mask on the same word, the two patterns are XORed, and ``sts_inj_count`` adds the bits that actually changed. The injector controls are used in the fourth cycle after the word's ``tx_line_req``, and ``sts_inj_count`` includes a word from the cycle in which the word leaves. For example, a threshold of 16'h0900 hits about one word in 28.

Internal streams
----------------

All internal streams are 512-bit words with a valid and no backpressure.

Aligner to buffer and syndrome generator (``cgf_rxa``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``rxa_first``
     - 1
     - Pulses exactly ``CGF_RXA_LAT`` cycles after the ``rx_line_valid`` cycle of a line word that holds the first lane of an info word.
   * - ``rxa_info_valid``
     - 1
     - An info word is complete. Completions come in the order of their ``rxa_first`` pulses, exactly one for each pulse, and at most one per line word, ``CGF_RXA_LAT`` cycles after a line word (see below).
   * - ``rxa_info_data``
     - 512
     - Descrambled info word.
   * - ``rxa_info_index``
     - 11
     - Info word index in its block, 0 to 1911.
   * - ``rxa_info_slot``
     - 2
     - Block slot, 0 to 2, from a counter that advances at every block start (info word 0 of a frame with MFAS[2:0] = 0).
   * - ``rxa_info_blk``
     - 5
     - MFAS[7:3] of the block.
   * - ``rxa_info_sof``
     - 1
     - Info word 0 of a frame.
   * - ``rxa_info_sync``
     - 1
     - The aligner was in frame and in multiframe for every lane of the word.
   * - ``rxa_par_valid``
     - 1
     - A parity word (four FEC lanes) is complete, ``CGF_RXA_LAT`` cycles after the line word that holds its last lane.
   * - ``rxa_par_data``
     - 512
     - Descrambled parity stream bits, stream bit 512k in bit 511.
   * - ``rxa_par_index``
     - 7
     - Parity stream word k, 0 to 127, of the owning block.
   * - ``rxa_par_slot``
     - 2
     - Slot of the owning block: the current block for frame rows 18 to 31, the previous one for frame rows 0 to 17.
   * - ``rxa_par_sync``
     - 1
     - As ``rxa_info_sync``.
   * - ``rxa_par_last``
     - 1
     - This parity word is word 117, so its line word is the owning block's last input word.

The aligner joins each line word with the previous one and looks for FAS at 512 shifts. Shift o means that the frame starts o bits before the first bit of the current line word, so shift 0 is a frame that starts on a word boundary. The aligned word at shift o is bits 511+o down to o of the 1024-bit pair {previous word, current word}, and a frame found at shift o has its frame word 0 in the current line word. The first line word after reset has no previous word, so only shift 0 can match in it.

The frame state works on line words as follows.

.. list-table::
   :header-rows: 1

   * - State
     - Line word
     - Next
   * - Hunt
     - FAS at one or more shifts
     - The lowest shift is taken, this line word becomes frame word 0, presync.
   * - Presync
     - Frame word 0 (one frame after the hit)
     - Sync if FAS is exact at the same shift, otherwise hunt from the next line word.
   * - Sync
     - Frame word 0
     - A FAS with more than ``CGF_FAS_TOL`` (2) of its 48 bits wrong at the current shift is errored, and any other FAS clears the count. The fifth errored FAS in a row gives hunt.

Only sync tolerates wrong bits, and hunt and presync need an exact FAS. For example, in sync four FAS with three wrong bits each, then one with two, then four more with three keep the frame, and one more errored FAS after them gives hunt.

The frame word counter counts line words modulo 255 in every state, so while hunting it keeps the last frame position. After reset the first line word accepted is frame word 0 at shift 0. A hunt hit restarts the counter at frame word 0. When that hit is at a different shift or frame position, we call it a frame slip. ``sts_oof`` is high whenever the state is not sync.

The descrambler restarts at every frame word 0. The multiframe logic reads MFAS (byte 6 of frame word 0, after descrambling) at each frame word 0 while in sync. Out of multiframe, the aligner goes in multiframe when an MFAS equals the previous one plus one (modulo 256). In multiframe, the MFAS count advances by one per frame whatever is received, and five received values in a row that differ from it give out of multiframe. Any state other than sync forces out of multiframe. ``sts_oom`` is high out of multiframe. The block number, the frame of the block (MFAS[2:0]) and the parity stream index are taken from the MFAS count. Out of multiframe the count follows the received MFAS while in sync and counts on by one per frame otherwise.

``sts_lof`` rises when the aligner has been out of frame at ``CGF_LOF_FRAMES`` frame word 0 events in a row, and falls when it has been in sync at as many in a row. ``CGF_LOF_FRAMES`` is a parameter of ``cgf_rxa``, 2568 by default (about 3 ms). After reset ``sts_oof`` and ``sts_oom`` are high, ``sts_lof`` is low, the MFAS count is 255 so that the first frame is MFAS 0, and the slot counter is 2 so that the first block start gives slot 0. Because a multiframe holds 32 blocks, the slot is not MFAS[7:3] mod 3 and does not restart at the MFAS wrap (with the first frame after reset at MFAS 0, blocks 30 and 31 get slots 0 and 1, and blocks 0 and 1 of the next multiframe get slots 2 and 0).

Statuses and sync flags change with the events of the line word that caused the change, ``CGF_RXA_LAT`` cycles after it. The sync flag of a line word uses the state after that word, so frame word 0 of a fifth errored FAS is already out of frame, and frame word 0 where presync becomes sync is in frame.

Info words are normally complete in the line word that holds their last lane. A frame slip can leave an info word open (its first lanes were sent, as in frame words 59 to 62, 123 to 126 and 187 to 190). Frame word 0 of the new frame then completes that word as it is, with its missing lanes zero and its sync flag low, followed by info word 0 of the new frame. Because only one completion leaves per line word, the completions of the new frame trail their last lane by one line word until the first line word that completes nothing (frame word 59). The buffer and the syndrome generator must therefore take completions in order and must not assume that a completion arrives in the cycle of its last lane. Parity words left open by a frame slip are dropped without a completion.

Syndrome generator to scheduler (``cgf_syn``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Column syndromes from the syndrome generator are partial. They cover rows 0 to 985 with row r at degree 985-r, and the scheduler completes them with the column parity updates. Row syndromes are final, row r taking column c at degree 1022-c.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``syn_hand_a``
     - 1
     - One-cycle strobe exactly 3 cycles after the ``rxa_info_valid`` cycle of info word 1911. The scheduler loads columns 0 to 992 of ``syn_col`` and rows 0 to 886 of ``syn_row`` in that cycle.
   * - ``syn_hand_b``
     - 1
     - One-cycle strobe exactly 4 cycles after the ``rxa_par_valid`` cycle of parity word 57 (the last row parity bit). The scheduler loads columns 993 to 1022 of ``syn_col`` and rows 887 to 985 of ``syn_row``.
   * - ``syn_hand_c``
     - 1
     - One-cycle strobe exactly 7 cycles after the ``rxa_par_valid`` cycle of parity word 117 (the last input word). The scheduler loads ``syn_prow`` into rows 986 to 1015. Every column parity update of the block has been issued before it.
   * - ``syn_hand_slot``
     - 2
     - Slot of the handed block, valid with each strobe.
   * - ``syn_hand_ok``
     - 1
     - Valid with each strobe. Every info and parity word of the block so far arrived in sync, in order and with no word missing (see below).
   * - ``syn_col``
     - 1023 x 30
     - Partial column syndromes, column c in bits 30c+29:30c.
   * - ``syn_row``
     - 986 x 30
     - Row syndromes of the information rows, row r in bits 30r+29:30r.
   * - ``syn_prow``
     - 30 x 30
     - Row syndromes of the column parity rows 986 to 1015, row 986+p in bits 30p+29:30p.
   * - ``syn_cpar_valid``
     - 1
     - A column parity update for group g.
   * - ``syn_cpar_group``
     - 6
     - Group g, 0 to 60, columns 17g to 17g+16 (columns past 1022 are zero).
   * - ``syn_cpar_upd``
     - 17 x 30
     - Update u of column 17g+k in bits 30k+29:30k. The scheduler sets SC[c] to SC[c] times {alpha^150, alpha^90, alpha^30} plus u, where u is the syndrome of the column's 30 parity bits, parity row 986+p at degree 29-p.

The handed values are only guaranteed in the strobe cycle. From the next cycle on, the next block's information may already change columns 0 to 992 and rows 0 to 886, so the scheduler must copy them in the cycle of ``syn_hand_a``.

Groups are issued in increasing order, at most one per cycle, each exactly once per block, and only between ``syn_hand_b`` and ``syn_hand_c`` of the same block (never in the cycle of either strobe). A block handed with ``syn_hand_c`` and ``syn_hand_ok`` high has had all 61 groups. A block whose ``syn_hand_b`` came with ``syn_hand_ok`` low gets no groups. If a block breaks after its ``syn_hand_b``, because a parity word arrives with ``rxa_par_sync`` low or shows by its index that the word before it is missing, no group of that block is issued from 4 cycles after the ``rxa_par_valid`` of that word on, and groups still waiting then are dropped.

The strobes of a block always come in the order A, B, C, and a block can stop after A or after B. ``syn_hand_a`` comes for every info word 1911 that arrives, whatever its flags. ``syn_hand_b`` and ``syn_hand_c`` come when parity word 57 or 117 arrives with the slot of the last ``syn_hand_a``, provided that block has had A (for B) or B (for C). A new ``syn_hand_a`` ends the previous block, and any strobe still due for it is dropped. A broken block is therefore still handed at each trigger word that arrives, with ``syn_hand_ok`` low, and a block whose info word 1911 is lost gets no strobes at all.

``syn_hand_ok`` is high at A when info words 0 to 1911 of the block all arrived with sync set, consecutively and with one slot, and parity words 0 to 51 of the same slot had done the same, with no parity word past 56 yet. At B it also needs parity words 52 to 57, and at C parity words up to 117 and all 61 groups issued. Parity words 118 to 127 are ignored. After a datapath reset, nothing is handed with ``syn_hand_ok`` high until a block has been seen from info word 0 and parity word 0, so the block that was in flight at the reset is either not handed or handed with ``syn_hand_ok`` low. A word that arrives in the first cycle with ``rst_n`` high is taken.

Scheduler and solvers (``cgf_itr``, ``cgf_bch``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All 16 solver lanes move together.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``bch_in_valid``
     - 1
     - A group of 16 components.
   * - ``bch_in_syn``
     - 16 x 30
     - Syndrome word of lane k in bits 30k+29:30k.
   * - ``bch_in_len``
     - 16 x 10
     - Highest valid degree of lane k's component. A root at a higher degree is rejected.
   * - ``bch_out_valid``
     - 1
     - ``bch_in_valid`` delayed by exactly ``CGF_BCH_LAT`` cycles.
   * - ``bch_out_fail``
     - 16
     - Lane k failed. It then reports no errors.
   * - ``bch_out_nerr``
     - 16 x 2
     - Errors found, 0 to 3.
   * - ``bch_out_deg``
     - 16 x 3 x 10
     - Degrees of the errors, lane k error e in bits 30k+10e+9:30k+10e, in increasing degree. Unused entries are zero.

A solver succeeds when the syndrome is zero, or when the syndrome is that of exactly one error pattern of weight v, 1 to 3, and every one of its v positions is at a degree no higher than ``bch_in_len``. Otherwise it fails. A row at index r has highest degree 868 for r = 0 and 1022 otherwise. A column c has highest degree 1014 for c < 154 and 1015 otherwise.

While ``bch_out_valid`` is low, ``bch_out_fail``, ``bch_out_nerr`` and ``bch_out_deg`` are zero. When ``rst_n`` is asserted, every group in flight is dropped and produces no output. A group offered in the first cycle after reset is released is taken and leaves ``CGF_BCH_LAT`` cycles later.

The reduced build (``CGF_SMALL``) has ``CGF_NSOLV`` = 4 lanes over GF(2^5). Every field element, length and degree is then 5 bits wide and a syndrome word is 15 bits.

Scheduler to buffer (``cgf_itr`` to ``cgf_buf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``itr_flip_valid``
     - 1
     - The flip matrix of one group.
   * - ``itr_flip_col``
     - 1
     - 0 for a row pass, 1 for a column pass.
   * - ``itr_flip_first``
     - 1
     - Row pass 1. Every tile is written without a read.
   * - ``itr_flip_group``
     - 6
     - Group g, 0 to 63.
   * - ``itr_flip_slot``
     - 2
     - Block slot.
   * - ``itr_flip_map``
     - 16 x 1024
     - Bit 1024k+x. Row pass: row 16g+k, column x. Column pass: column 16g+k, row x. Positions outside the array are zero.
   * - ``itr_blk_start``
     - 1
     - The scheduler starts the block in ``itr_blk_slot``.
   * - ``itr_blk_done``
     - 1
     - The block in ``itr_blk_slot`` is finished.
   * - ``itr_blk_slot``
     - 2
     - Slot of the start or finish.
   * - ``itr_blk_decoded``
     - 1
     - With ``itr_blk_done``: the bitmap of the block is valid and must be applied.
   * - ``itr_blk_uncorr``
     - 1
     - With ``itr_blk_done``: a syndrome is nonzero after column pass 7, or the decode was cut.
   * - ``buf_rd_start``
     - 1
     - From the buffer: the readout of the block in ``buf_rd_slot`` starts now. A decode still running on that slot is cut.
   * - ``buf_rd_slot``
     - 2
     - Slot of the readout.

Groups of a half-pass arrive in increasing order. A group's matrix is XORed into the block's bitmap. Row pass 1 sends every group 0 to 63 once, groups 0 to 60 before ``syn_hand_c`` and groups 61 to 63 after it.

The matrix of a group issued in cycle t is on ``itr_flip_map`` in cycle t+15. A block that was not ok at every handoff strobe still gets ``itr_blk_done``, with ``itr_blk_decoded`` low, in the cycle after its ``syn_hand_c``. If row pass 1 had already started for it, its bitmap holds some flips, which the buffer ignores.

Decode schedule
~~~~~~~~~~~~~~~

The schedule depends only on the handoff strobes, never on the errors. Let B be the cycle of ``syn_hand_b`` and C the cycle of ``syn_hand_c`` of a block that was ok at all three strobes. Cycle numbers below are the cycles in which a signal is high.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Row pass 1, group g = 0 to 60 issued
     - B+1+g
   * - ``itr_blk_start``
     - C+1
   * - Row pass 1, group g = 61 to 63 issued
     - C+g-60
   * - Half-pass h = 1 to 13 (odd h is column pass (h+1)/2, even h is row pass h/2+1), group g issued
     - C+40+88(h-1)+g
   * - Result of the group issued in cycle t on ``itr_res_*``
     - t+12
   * - Veto for that result sampled on ``rvt_veto``
     - t+14
   * - Flip matrix of that group on ``itr_flip_*``
     - t+15
   * - ``itr_blk_done`` with ``itr_blk_decoded`` high
     - C+1184 (C + ``CGF_DECODE_CYCLES``)

The last group of a half-pass is folded into the other dimension in cycle t+16, so every syndrome is settled well before the next half-pass reads it. ``syn_hand_c`` must come at least 62 cycles after ``syn_hand_b``, which the frame timing gives with more than a thousand cycles to spare. Testbenches can compare the decoder syndromes through the hierarchical names ``u_state.itr_sr_q`` (row r in bits 30r+29:30r) and ``u_state.itr_sc_q`` (column c likewise) inside ``cgf_itr``. At the first cycle of each half-pass every entry equals the syndrome of the received block XOR the flips sent so far.

A decode is cut when ``buf_rd_start`` names its slot, or when ``syn_hand_a``, ``syn_hand_b`` or ``syn_hand_c`` arrives while it runs (outside the gearbox envelope only). Issue stops at once, every group in flight is dropped, and ``itr_blk_done`` follows in the next cycle with ``itr_blk_decoded`` and ``itr_blk_uncorr`` high. Flip matrices already sent stay in the bitmap.

Buffer readout (``cgf_buf``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer writes every info word into a ring of 5,736 words when its ``rxa_info_valid`` comes and reads it back exactly ``CGF_D_RX`` - ``CGF_RXA_LAT`` cycles after its ``rxa_first``. The output valid is therefore ``rxa_first`` delayed by that amount in every cycle, whatever the data, the alignment state or the decode. The terminal top maps the stream to ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tuser[2:0]``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``buf_out_valid``
     - 1
     - One info word, ``CGF_D_RX`` - ``CGF_RXA_LAT`` cycles after its ``rxa_first``.
   * - ``buf_out_data``
     - 512
     - The word, with its block's flips XORed in when that block was decoded.
   * - ``buf_out_sof``
     - 1
     - ``rxa_info_sof`` of the word.
   * - ``buf_out_err``
     - 1
     - The word was not corrected: its block was not started, not decoded, cut, or reported uncorrectable.
   * - ``buf_out_oof``
     - 1
     - ``rxa_info_sync`` of the word was low.

The sideband outputs are low while ``buf_out_valid`` is low. Info word i of a block holds information bits q = 512i to 512i+511, bit q = 512i+k in data bit 511-k, at row (q+154)/993 and column (q+154) mod 993. For example, word 0 covers row 0, columns 154 to 665, and word 1 covers row 0, columns 666 to 992, then row 1, columns 0 to 184.

``buf_rd_start`` pulses 7 cycles before ``buf_out_valid`` of every word with index 0 and ``rxa_info_sync`` high, with that word's slot on ``buf_rd_slot``.

A run is a sequence of words written one after the other in the same slot, each with an index one above the word before. A word with index 0 always begins a run. At ``itr_blk_start`` the buffer records the run that holds the newest word written to that slot, so the start must come after the ``rxa_info_valid`` of the block's word 1911 (the same cycle is allowed) and before any word of the next block of that slot arrives. A later ``itr_blk_done`` for the slot sets the result of that record. A word of the recorded run is corrected when the result has ``itr_blk_decoded`` high and has ``buf_out_err`` low when ``itr_blk_uncorr`` is also low. The record is dropped after its run's word 1911 has been read out, and ``itr_blk_done`` without a record is ignored. The result is sampled for each word 2 cycles before its ``buf_out_valid``. The scheduler reports a cut one cycle after ``buf_rd_start``, which leaves 4 cycles to spare.

Flip groups 2P and 2P+1 of one half-pass and slot must follow each other in the sequence of groups, the even one first, at most one group per cycle. The pair is XORed into tile row P (row pass) or tile column P (column pass) of the slot's bitmap, or written outright in row pass 1, so a bitmap never depends on what an earlier block left. The even group is held for as long as its partner takes, which covers the split of row pass 1 after group 60. Each slot's bitmap has 32 banks of 32 words of 1024 bits. Tile (I,J) sits in bank (I+J) mod 32, word I, and bit 32y+x of the word is row 32I+y, column 32J+x. Parity positions are stored like any other, but the received parity store for counting corrected parity bits is not built yet.

``rst_n`` clears the pointers, the pacing ring and the block records, and the words in flight are lost. The bitmaps keep their contents until the next row pass 1 of each slot overwrites them. An ``rxa_first`` in the first cycle after reset is output normally.

Scheduler and reverting (``cgf_itr``, ``cgf_rvt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``rvt_undo_valid``
     - in
     - 16 x 3
     - Undo e of column lane k valid, bit 3k+e. Sampled in the issue cycle of a column-pass group and ignored in row passes.
   * - ``rvt_undo_row``
     - in
     - 16 x 3 x 10
     - Row of undo e of lane k in bits 30k+10e+9:30k+10e. A row of 1016 or more is ignored.
   * - ``rvt_veto``
     - in
     - 16
     - Lane k's own flips are withheld. Sampled two cycles after the result cycle.
   * - ``itr_res_valid``
     - out
     - 1
     - Solver results of one group, in every half-pass.
   * - ``itr_res_col``
     - out
     - 1
     - 0 for a row pass, 1 for a column pass.
   * - ``itr_res_pass``
     - out
     - 3
     - Iteration, 1 to 7.
   * - ``itr_res_group``
     - out
     - 6
     - Group g. Lane k is row or column 16g+k.
   * - ``itr_res_fail``
     - out
     - 16
     - Lane k failed.
   * - ``itr_res_nerr``
     - out
     - 16 x 2
     - Errors found by lane k, 0 when it failed.
   * - ``itr_res_pos``
     - out
     - 16 x 3 x 10
     - Array index of error e of lane k in bits 30k+10e+9:30k+10e (column in a row pass, row in a column pass), in decreasing index. Unused entries are zero.

An undo is a flip like any other. Its syndrome is added to SC[c] before the solver sees the column, its position goes into the flip matrix and the row accumulator, and it is applied whether or not the lane is vetoed. A veto withholds only the lane's new flips, so SC[c] then keeps the syndrome the solver saw. The idle lanes (rows 1016 to 1023 and column 1023) always report success with no errors. With ``rvt_undo_valid`` and ``rvt_veto`` tied low the scheduler runs plain iterative decoding.

Framer to encoder (``cgf_txf``, ``cgf_enc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The framer passes every info slot to the encoder, the client word or zeros, with FAS and MFAS already in place. The encoder keeps the parity ring, two blocks of 128 words, and the framer reads it through a read port with a fixed read latency of one cycle. Another parity source (the RS encoder) can sit behind the same port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``txf_info_valid``
     - 1
     - An info word, in the cycle after the request whose line word holds its first lane.
   * - ``txf_info_data``
     - 512
     - The info word as it is sent, before scrambling.
   * - ``txf_info_index``
     - 11
     - Info word index in its block, 0 to 1911.
   * - ``txf_info_start``
     - 1
     - Index 0, the first word of a block.
   * - ``txf_info_slot``
     - 1
     - Ring half of the block, MFAS[3].
   * - ``txf_par_rd``
     - 1
     - Read of one parity word, in the cycle after the request whose line word holds its first FEC lane.
   * - ``txf_par_slot``
     - 1
     - Ring half of the owning block.
   * - ``txf_par_index``
     - 7
     - Parity stream word k, 0 to 127, stream bit 512k first.
   * - ``enc_par_data``
     - 512
     - The word read, in the cycle after ``txf_par_rd``.

Every index of a block arrives once and in order, at most one word per cycle. Each ring word is written once and then read exactly once before it is written again. The framer does not read the ring for frame rows 0 to 17 of the first block after reset. Row parity word k is written 8 cycles after the info word that completes its last row, and words 57 to 127 from 8 to about 80 cycles after info word 1911. The framer reads them no earlier than 62 and 65 line words after those info words.

Meeting on one resource
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write and read of the data delay buffer in one cycle
     - They are always in different banks, because the read trails the write by 1,912 to 3,824 words (3,649 to 3,765 measured with spread, bunched and random gaps).
   * - A readout row fetch and a bitmap update of one slot in one cycle (only after the readout cut a running decode)
     - The fetch wins and the update of that pair is dropped. The block is flagged anyway.
   * - ``itr_blk_start`` for a slot while another block of that slot is still being read out (outside the gearbox envelope only)
     - The record is replaced, and the remaining words of the older block pass uncorrected and flagged.
   * - A decode and the readout of one slot
     - The readout start cuts the decode. The flips made so far are applied and the block is flagged.
   * - Row pass 1 of a new block and a bitmap left by an earlier block in the same slot
     - Row pass 1 overwrites every tile, so nothing of the earlier block remains.
   * - A flip and its undo at one position in one group
     - They cancel, because the matrix is XORed.
   * - Block b+1's information and the syndromes block b still hands over at B and C
     - They never share a register. Block b+1 first reaches row 887 at its info word 1719, long after block b's B, and the parity columns and rows are only written by parity words.
   * - A rejected ``syn_hand_c`` and a cut in one cycle
     - The cut is reported first and the rejected block's ``itr_blk_done`` follows one cycle later.
   * - Row parity write and column parity write to the parity ring in one cycle
     - The row parity word is written and the column parity word waits one cycle.
   * - Write and read of one parity ring word in one cycle
     - Does not occur, because a word is read at least 50 cycles after it is written and its next write is a block later.
