// Assertions for cgf_buf, bound to every instance
module cgf_buf_chk (
    clk,
    rst_n,
    rxa_first,
    rxa_info_valid,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_sync,
    rxa_info_rs,
    rxa_info_bypass,
    rxa_par_valid,
    rxa_par_index,
    rxa_par_slot,
    buf_par_store,
    itr_flip_valid,
    itr_flip_first,
    itr_flip_slot,
    itr_blk_start,
    itr_blk_done,
    itr_blk_slot,
    itr_blk_decoded,
    buf_go,
    buf_upd,
    buf_upd_lonely,
    buf_upd_slot,
    buf_upd_first,
    buf_par_counting,
    buf_fetch,
    buf_bm_upd_rd,
    buf_bm_upd_wr,
    buf_bm_drop,
    buf_dly_wbank,
    buf_dly_woff,
    buf_dly_rbank,
    buf_dly_roff,
    buf_blk_live,
    buf_blk_done,
    buf_rd_start,
    buf_rd_slot,
    buf_ro_apply,
    buf_rs_word,
    buf_rs_bypass,
    buf_out_valid,
    buf_out_sof,
    buf_out_err,
    buf_out_oof
);

  `include "cgf_frame.vh"
  `include "cgf_sched.vh"
  `include "cgf_ring.vh"

  localparam int Delay = CGF_D_RX - CGF_RXA_LAT;
  localparam int PaceDelay = Delay - 12;  // less the read pipeline of cgf_buf
  localparam int BankWords = CGF_RING_BANK_WORDS;
  localparam int RingWords = CGF_RING_WORDS;
  localparam int MaxOpen = 4;

  input logic clk;
  input logic rst_n;
  input logic rxa_first;
  input logic rxa_info_valid;
  input logic [CGF_IWW-1:0] rxa_info_index;
  input logic [1:0] rxa_info_slot;
  input logic rxa_info_sync;
  input logic rxa_info_rs;
  input logic rxa_info_bypass;
  input logic rxa_par_valid;
  input logic [CGF_PWW-1:0] rxa_par_index;
  input logic [1:0] rxa_par_slot;
  input logic buf_par_store;
  input logic itr_flip_valid;
  input logic itr_flip_first;
  input logic [1:0] itr_flip_slot;
  input logic itr_blk_start;
  input logic itr_blk_done;
  input logic [1:0] itr_blk_slot;
  input logic itr_blk_decoded;
  input logic buf_go;
  input logic buf_upd;
  input logic buf_upd_lonely;
  input logic [1:0] buf_upd_slot;
  input logic buf_upd_first;
  input logic [CGF_SLOTS-1:0] buf_par_counting;
  input logic [CGF_SLOTS-1:0] buf_fetch;
  input logic [CGF_SLOTS-1:0] buf_bm_upd_rd;
  input logic [CGF_SLOTS-1:0] buf_bm_upd_wr;
  input logic [CGF_SLOTS-1:0] buf_bm_drop;
  input logic [1:0] buf_dly_wbank;
  input logic [CGF_IWW-1:0] buf_dly_woff;
  input logic [1:0] buf_dly_rbank;
  input logic [CGF_IWW-1:0] buf_dly_roff;
  input logic [CGF_SLOTS-1:0] buf_blk_live;
  input logic [CGF_SLOTS-1:0] buf_blk_done;
  input logic buf_rd_start;
  input logic [1:0] buf_rd_slot;
  input logic buf_ro_apply;
  input logic buf_rs_word;
  input logic buf_rs_bypass;
  input logic buf_out_valid;
  input logic buf_out_sof;
  input logic buf_out_err;
  input logic buf_out_oof;

  // Fixed delay: rxa_first history over exactly Delay cycles
  bit chk_first_hist[Delay];
  int chk_hist_ptr;
  int chk_since;
  wire chk_first_then = (chk_since >= Delay) && chk_first_hist[chk_hist_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since <= 0;
      chk_hist_ptr <= 0;
    end else begin
      chk_first_hist[chk_hist_ptr] <= rxa_first;
      chk_hist_ptr <= (chk_hist_ptr == Delay - 1) ? 0 : chk_hist_ptr + 1;
      if (chk_since < Delay) chk_since <= chk_since + 1;
    end
  end

  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n) buf_out_valid == chk_first_then)
  else $error("cgf_buf: buf_out_valid is not rxa_first delayed by %0d cycles", Delay);

  a_flags_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !buf_out_valid |-> !buf_out_sof && !buf_out_err && !buf_out_oof)
  else $error("cgf_buf: output flag without buf_out_valid");

  // Starts and completions pair up in order
  int chk_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_open <= 0;
    else chk_open <= chk_open + int'(rxa_first) - int'(rxa_info_valid);
  end

  a_open_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_open + int'(rxa_first) - int'(rxa_info_valid) inside {[0 : MaxOpen]})
  else $error("cgf_buf: rxa_info_valid without an open rxa_first, or too many open words");

  // Data delay buffer pointers, counted independently
  int chk_wr_words;
  int chk_rd_words;
  int chk_trail_min;
  int chk_trail_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_words <= 0;
      chk_rd_words <= 0;
    end else begin
      chk_wr_words <= chk_wr_words + int'(rxa_info_valid);
      chk_rd_words <= chk_rd_words + int'(buf_go);
    end
  end

  a_wr_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxa_info_valid |-> int'(buf_dly_wbank) == (chk_wr_words % RingWords) / BankWords &&
      int'(buf_dly_woff) == chk_wr_words % BankWords)
  else $error("cgf_buf: write pointer off its count");

  a_rd_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_go |-> int'(buf_dly_rbank) == (chk_rd_words % RingWords) / BankWords &&
      int'(buf_dly_roff) == chk_rd_words % BankWords)
  else $error("cgf_buf: read pointer off its count");

  a_bank_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxa_info_valid && buf_go |-> buf_dly_wbank != buf_dly_rbank)
  else $error("cgf_buf: delay buffer read and write in bank %0d in one cycle", buf_dly_wbank);

  a_trail_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_go |-> chk_wr_words - chk_rd_words <= 2 * BankWords)
  else $error("cgf_buf: read trails the write by %0d words", chk_wr_words - chk_rd_words);

  // The lower bound is checked only in cycles with both, because the reads drain the ring
  // after the line stops
  a_trail_min :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxa_info_valid && buf_go |-> chk_wr_words - chk_rd_words >= BankWords)
  else $error("cgf_buf: read only %0d words behind the write", chk_wr_words - chk_rd_words);

  a_go_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) chk_since < PaceDelay |-> !buf_go)
  else $error("cgf_buf: paced read %0d cycles after reset", chk_since);

  initial begin
    chk_trail_min = RingWords;
    chk_trail_max = 0;
  end

  always @(posedge clk) begin
    if (rst_n && buf_go && rxa_info_valid) begin
      if (chk_wr_words - chk_rd_words < chk_trail_min) chk_trail_min = chk_wr_words - chk_rd_words;
      if (chk_wr_words - chk_rd_words > chk_trail_max) chk_trail_max = chk_wr_words - chk_rd_words;
    end
  end

  final begin
    if (chk_trail_max > 0)
      $display(
          "cgf_buf_chk: read trailed write by %0d to %0d words in cycles with both",
          chk_trail_min,
          chk_trail_max
      );
  end

  // Flip groups
  a_flip_slot :
  assert property (@(posedge clk) disable iff (!rst_n) itr_flip_valid |-> itr_flip_slot < CGF_SLOTS)
  else $error("cgf_buf: flip group for slot 3");

  a_blk_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      itr_blk_start || itr_blk_done |->
      itr_blk_slot < CGF_SLOTS && !(itr_blk_start && itr_blk_done))
  else $error("cgf_buf: bad block start or done");

  a_pair_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !buf_upd_lonely)
  else $error("cgf_buf: odd flip group without its even partner");

  // Row pass 1 of a slot never starts while that slot's column parity is still being counted
  a_par_count_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_upd && buf_upd_first && buf_upd_slot < CGF_SLOTS |-> !buf_par_counting[buf_upd_slot])
  else $error("cgf_buf: row pass 1 of slot %0d during its parity count", buf_upd_slot);

  // Received parity store seal, modelled here from the parity stream. Word 117 seals the slot's
  // store and word 0 of that slot opens it, and words 0 to 117 are stored exactly when open.
  bit [CGF_SLOTS-1:0] chk_sealed;
  wire chk_par_slotted = rxa_par_valid && rxa_par_slot < CGF_SLOTS;
  wire chk_par_first = rxa_par_index == '0;
  wire chk_par_open = chk_par_first || !chk_sealed[rxa_par_slot];
  wire chk_par_kept = chk_par_slotted && chk_par_open && 32'(rxa_par_index) <= CGF_PAR_WORD_LAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sealed <= '0;
    end else if (chk_par_slotted) begin
      if (chk_par_first) chk_sealed[rxa_par_slot] <= 1'b0;
      else if (32'(rxa_par_index) == CGF_PAR_WORD_LAST) chk_sealed[rxa_par_slot] <= 1'b1;
    end
  end

  a_par_sealed :
  assert property (@(posedge clk) disable iff (!rst_n) buf_par_store |-> chk_par_kept)
  else $error("cgf_buf: parity word %0d written to the sealed store of slot %0d", rxa_par_index,
              rxa_par_slot);

  a_par_open :
  assert property (@(posedge clk) disable iff (!rst_n) chk_par_kept |-> buf_par_store)
  else $error("cgf_buf: parity word %0d of slot %0d not stored", rxa_par_index, rxa_par_slot);

  // One read and one write per bank in every two cycles
  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) buf_upd |=> !buf_upd)
  else $error("cgf_buf: bitmap pair updates in consecutive cycles");

  // Bitmap ownership, proved at the reduced size by formal-bufmap (dv/formal/bufmap). The ring
  // model keeps the tags of every stored word and follows the word read to its row fetch and to
  // the cycle that decides its mask.
  localparam int FetchStage = 5;
  localparam int ApplyStage = 11;

  typedef struct packed {
    logic [1:0] slot;
    logic [CGF_IWW-1:0] index;
    logic sync;
    logic rs;
    logic bypass;
    int run;
  } chk_word_t;

  chk_word_t chk_ring[RingWords];
  chk_word_t chk_pipe[1:ApplyStage];
  bit [ApplyStage:1] chk_pipe_valid;

  // Runs as the interface defines them, each known by the write count of its first word
  bit chk_prev_valid;
  logic [1:0] chk_prev_slot;
  logic [CGF_IWW-1:0] chk_prev_index;
  int chk_prev_run;
  int chk_slot_run[CGF_SLOTS];

  wire chk_continues = chk_prev_valid && rxa_info_slot == chk_prev_slot &&
      rxa_info_index != '0 && rxa_info_index == chk_prev_index + 1'b1;
  int chk_run_now;

  always_comb chk_run_now = chk_continues ? chk_prev_run : chk_wr_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_valid <= 1'b0;
      chk_pipe_valid <= '0;
    end else begin
      if (rxa_info_valid) begin
        chk_prev_valid <= 1'b1;
        chk_prev_slot <= rxa_info_slot;
        chk_prev_index <= rxa_info_index;
        chk_prev_run <= chk_run_now;
        if (rxa_info_slot < CGF_SLOTS) chk_slot_run[rxa_info_slot] <= chk_run_now;
        chk_ring[chk_wr_words%RingWords] <= '{rxa_info_slot, rxa_info_index, rxa_info_sync,
                                               rxa_info_rs, rxa_info_bypass, chk_run_now};
      end
      chk_pipe_valid <= {chk_pipe_valid[ApplyStage-1:1], buf_go};
      chk_pipe[1] <= chk_ring[chk_rd_words%RingWords];
      for (int k = 2; k <= ApplyStage; k++) chk_pipe[k] <= chk_pipe[k-1];
    end
  end

  // Decode ownership: from the first row pass 1 group of a slot to its itr_blk_done, cut when
  // the readout start names the slot. Block records as the interface gives them.
  bit [CGF_SLOTS-1:0] chk_own;
  bit [CGF_SLOTS-1:0] chk_own_cut;
  logic [CGF_SLOTS-1:0] chk_own_cut_now;
  bit [CGF_SLOTS-1:0] chk_rec_valid;
  bit [CGF_SLOTS-1:0] chk_rec_done;
  bit [CGF_SLOTS-1:0] chk_rec_decoded;
  int chk_rec_run[CGF_SLOTS];

  always_comb begin
    for (int s = 0; s < CGF_SLOTS; s++)
      chk_own_cut_now[s] = chk_own[s] && buf_rd_start && buf_rd_slot == s;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_own <= '0;
      chk_own_cut <= '0;
      chk_rec_valid <= '0;
      chk_rec_done <= '0;
    end else begin
      for (int s = 0; s < CGF_SLOTS; s++) begin
        if (itr_blk_done && itr_blk_slot == s) begin
          chk_own[s] <= 1'b0;
          chk_own_cut[s] <= 1'b0;
        end else begin
          if (itr_flip_valid && itr_flip_first && itr_flip_slot == s) chk_own[s] <= 1'b1;
          if (chk_own_cut_now[s]) chk_own_cut[s] <= 1'b1;
        end
        if (itr_blk_start && itr_blk_slot == s) begin
          chk_rec_valid[s] <= 1'b1;
          chk_rec_done[s] <= 1'b0;
          chk_rec_run[s] <= (rxa_info_valid && rxa_info_slot == s) ? chk_run_now : chk_slot_run[s];
        end else if (itr_blk_done && itr_blk_slot == s && chk_rec_valid[s]) begin
          chk_rec_done[s] <= 1'b1;
          chk_rec_decoded[s] <= itr_blk_decoded;
        end
      end
    end
  end

  // A new block reaches its slot's parity store with its word 0, its bitmap with the first group of
  // row pass 1 and the readout's block record with itr_blk_start. By then the block before it in
  // the slot must have left all three: its record is gone and its column parity count has ended.
  // The reduced schedule has no hidden part, so there the start can come before the first group.
  bit [CGF_SLOTS-1:0] chk_early_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_early_start <= '0;
    end else begin
      for (int s = 0; s < CGF_SLOTS; s++) begin
        if ((itr_blk_done && itr_blk_slot == s) || chk_own[s]) chk_early_start[s] <= 1'b0;
        else if (itr_blk_start && itr_blk_slot == s) chk_early_start[s] <= 1'b1;
      end
    end
  end

  a_reuse_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_par_slotted && chk_par_first |->
      !buf_blk_live[rxa_par_slot] && !buf_par_counting[rxa_par_slot])
  else
    $error(
        "cgf_buf: parity of a new block in slot %0d while its earlier block is read out (record %b, count %b)",
        rxa_par_slot,
        buf_blk_live[rxa_par_slot],
        buf_par_counting[rxa_par_slot]
    );

  a_reuse_bitmap :
  assert property (@(posedge clk) disable iff (!rst_n)
      itr_flip_valid && itr_flip_first && itr_flip_slot < CGF_SLOTS && !chk_own[itr_flip_slot] |->
      !buf_par_counting[itr_flip_slot] &&
      (!buf_blk_live[itr_flip_slot] || chk_early_start[itr_flip_slot]))
  else
    $error(
        "cgf_buf: row pass 1 of a new block in slot %0d while its earlier block is read out (record %b, count %b)",
        itr_flip_slot,
        buf_blk_live[itr_flip_slot],
        buf_par_counting[itr_flip_slot]
    );

  a_reuse_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      itr_blk_start && itr_blk_slot < CGF_SLOTS |->
      !buf_blk_live[itr_blk_slot] && !buf_par_counting[itr_blk_slot])
  else $error("cgf_buf: block start in slot %0d while its earlier block is read out", itr_blk_slot);

  a_fetch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pipe_valid[FetchStage] |-> (buf_fetch & ~(3'b001 << chk_pipe[FetchStage].slot)) == '0)
  else
    $error("cgf_buf: row fetch of a word of slot %0d in another slot", chk_pipe[FetchStage].slot);

  a_rd_start_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rd_start == (chk_pipe_valid[FetchStage] && chk_pipe[FetchStage].index == '0 &&
      chk_pipe[FetchStage].sync) && (!buf_rd_start || buf_rd_slot == chk_pipe[FetchStage].slot))
  else $error("cgf_buf: buf_rd_start not with the row fetch of a word 0 in sync");

  a_apply_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_pipe_valid[ApplyStage] && buf_ro_apply |->
      chk_rec_valid[chk_pipe[ApplyStage].slot] && chk_rec_done[chk_pipe[ApplyStage].slot] &&
      chk_rec_decoded[chk_pipe[ApplyStage].slot] &&
      chk_rec_run[chk_pipe[ApplyStage].slot] == chk_pipe[ApplyStage].run)
  else $error("cgf_buf: mask applied to a word outside the recorded decoded run of its slot");

  // Every word leaves with the mode and bypass it was written with, also when two blocks in a
  // row share slot tag 3
  a_word_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rs_word == (chk_pipe_valid[ApplyStage] && chk_pipe[ApplyStage].rs) &&
      buf_rs_bypass == (chk_pipe_valid[ApplyStage] && chk_pipe[ApplyStage].bypass))
  else $error("cgf_buf: word read with RS %b bypass %b, written with RS %b bypass %b", buf_rs_word,
              buf_rs_bypass, chk_pipe[ApplyStage].rs, chk_pipe[ApplyStage].bypass);

  // A fetch meets an update only when the readout cut a running decode. The cut takes effect in
  // the cycle of buf_rd_start, which is also the cycle of the block's first row fetch, so that
  // cycle already counts as cut.
  bit [CGF_SLOTS-1:0] chk_cut;
  logic [CGF_SLOTS-1:0] chk_cut_now;

  always_comb begin
    for (int s = 0; s < CGF_SLOTS; s++)
      chk_cut_now[s] = buf_rd_start && buf_rd_slot == s && buf_blk_live[s] && !buf_blk_done[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cut <= '0;
    end else begin
      for (int s = 0; s < CGF_SLOTS; s++) begin
        if (itr_blk_start && itr_blk_slot == s) chk_cut[s] <= 1'b0;
        else if (chk_cut_now[s]) chk_cut[s] <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < CGF_SLOTS; s++) begin : g_slot
    a_port_single :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {buf_fetch[s], buf_bm_upd_rd[s], buf_bm_upd_wr[s]}
    ) <= 1)
    else $error("cgf_buf: bitmap %0d banks got two accesses in one cycle", s);

    a_drop_cut :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_bm_drop[s] |-> chk_cut[s] || chk_cut_now[s])
    else $error("cgf_buf: bitmap %0d dropped an update outside a cut", s);

    a_fetch_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_fetch[s] |-> !chk_own[s] || chk_own_cut[s] || chk_own_cut_now[s])
    else $error("cgf_buf: row fetch of bitmap %0d while an uncut decode writes it", s);

    c_fetch :
    cover property (@(posedge clk) disable iff (!rst_n) buf_fetch[s]);

    c_update :
    cover property (@(posedge clk) disable iff (!rst_n) buf_bm_upd_wr[s]);
  end

endmodule

bind cgf_buf cgf_buf_chk u_cgf_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rxa_first       (rxa_first),
    .rxa_info_valid  (rxa_info_valid),
    .rxa_info_index  (rxa_info_index),
    .rxa_info_slot   (rxa_info_slot),
    .rxa_info_sync   (rxa_info_sync),
    .rxa_info_rs     (rxa_info_rs),
    .rxa_info_bypass (rxa_info_bypass),
    .rxa_par_valid   (rxa_par_valid),
    .rxa_par_index   (rxa_par_index),
    .rxa_par_slot    (rxa_par_slot),
    .buf_par_store   (u_par.buf_par_wr_row || u_par.buf_par_wr_col),
    .itr_flip_valid  (itr_flip_valid),
    .itr_flip_first  (itr_flip_first),
    .itr_flip_slot   (itr_flip_slot),
    .itr_blk_start   (itr_blk_start),
    .itr_blk_done    (itr_blk_done),
    .itr_blk_slot    (itr_blk_slot),
    .itr_blk_decoded (itr_blk_decoded),
    .buf_go          (buf_go),
    .buf_upd         (buf_upd),
    .buf_upd_lonely  (buf_upd_lonely),
    .buf_upd_slot    (buf_upd_slot),
    .buf_upd_first   (buf_upd_first),
    .buf_par_counting(buf_par_counting),
    .buf_fetch       (buf_fetch),
    .buf_bm_upd_rd   (buf_bm_upd_rd),
    .buf_bm_upd_wr   (buf_bm_upd_wr),
    .buf_bm_drop     (buf_bm_drop),
    .buf_dly_wbank   (u_delay.buf_dly_wbank_q),
    .buf_dly_woff    (u_delay.buf_dly_woff_q),
    .buf_dly_rbank   (u_delay.buf_dly_rbank_q),
    .buf_dly_roff    (u_delay.buf_dly_roff_q),
    .buf_blk_live    (u_readout.buf_ro_live_q),
    .buf_blk_done    (u_readout.buf_ro_done_q),
    .buf_rd_start    (buf_rd_start),
    .buf_rd_slot     (buf_rd_slot),
    .buf_ro_apply    (u_readout.buf_ro_apply),
    .buf_rs_word     (buf_rs_word),
    .buf_rs_bypass   (buf_rs_bypass),
    .buf_out_valid   (buf_out_valid),
    .buf_out_sof     (buf_out_sof),
    .buf_out_err     (buf_out_err),
    .buf_out_oof     (buf_out_oof)
);

// Read-modify-write of a bitmap update, proved at the reduced size by formal-buf (dv/formal/buf)
module cgf_buf_bitmap_chk #(
    parameter int TileW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic upd_col,
    input logic [TileW-1:0] upd_pair,
    input logic upd_rd,
    input logic upd_wr,
    input logic wr_first,
    input logic wr_col,
    input logic [TileW-1:0] wr_pair
);

  // An update write follows its own read in the cycle before
  a_rmw :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_wr && !wr_first |-> $past(upd_rd) && $past(upd_col) == wr_col && $past(upd_pair) == wr_pair)
  else $error("cgf_buf: bitmap write without its read in the cycle before");

endmodule

bind cgf_buf_bitmap cgf_buf_bitmap_chk #(
    .TileW(TILE_W)
) u_cgf_buf_bitmap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .upd_col(buf_bm_upd_col),
    .upd_pair(buf_bm_upd_pair),
    .upd_rd(buf_bm_upd_rd),
    .upd_wr(buf_bm_upd_wr),
    .wr_first(buf_bm_wr_first_q),
    .wr_col(buf_bm_wr_col_q),
    .wr_pair(buf_bm_wr_pair_q)
);

// RS record store of the readout. A record waits at its place from its write until the word that
// opened its frame row takes it, and nothing may land on that place in between.
module cgf_buf_rs_chk #(
    parameter int Depth = 1,
    parameter int AddrW = 1
) (
    input logic clk,
    input logic rst_n,
    input logic rec_store,
    input logic [AddrW-1:0] rec_addr,
    input logic [1:0] rec_slot,
    input logic [4:0] rec_frow,
    input logic claim,
    input logic [AddrW-1:0] claim_addr,
    input logic [Depth-1:0] fresh,
    input logic hit,
    input logic [AddrW-1:0] hit_addr,
    input logic [6:0] hit_key
);

  a_rs_rec_unread :
  assert property (@(posedge clk) disable iff (!rst_n) rec_store |-> !fresh[rec_addr])
  else $error("cgf_buf_rs: record written over the unread record at place %0d", rec_addr);

  a_rs_claim_unread :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !fresh[claim_addr])
  else $error("cgf_buf_rs: frame row opened on the unread record at place %0d", claim_addr);

  a_rs_place_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rec_store || int'(rec_addr) < Depth) && (!claim || int'(claim_addr) < Depth))
  else $error("cgf_buf_rs: record place out of range");

  // The record a word takes belongs to the slot and frame row that the word opens
  logic [6:0] chk_key[Depth];

  always_ff @(posedge clk) begin
    if (rec_store) chk_key[rec_addr] <= {rec_slot, rec_frow};
  end

  a_rs_hit_key :
  assert property (@(posedge clk) disable iff (!rst_n) hit |-> chk_key[hit_addr] == hit_key)
  else $error("cgf_buf_rs: record of slot %0d row %0d taken by a word of slot %0d row %0d",
              chk_key[hit_addr][6:5], chk_key[hit_addr][4:0], hit_key[6:5], hit_key[4:0]);

  c_rs_hit :
  cover property (@(posedge clk) disable iff (!rst_n) hit);

endmodule

bind cgf_buf_rs cgf_buf_rs_chk #(
    .Depth(DEPTH),
    .AddrW(ADDR_W)
) u_cgf_buf_rs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rec_store (rec_store),
    .rec_addr  (rec_addr),
    .rec_slot  (buf_rs_rec_slot_r1),
    .rec_frow  (buf_rs_rec_frow_r1),
    .claim     (buf_rs_claim_c2),
    .claim_addr(buf_rs_claim_addr_c2),
    .fresh     (buf_rs_fresh_q),
    .hit       (rd_hit_s6),
    .hit_addr  (buf_rs_addr_s6),
    .hit_key   (buf_rs_last_s6)
);
