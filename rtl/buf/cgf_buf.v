// Block buffer: data delay buffer, three flip bitmaps and the corrected readout.
// Every info word is stored at its completion and read back exactly CGF_D_RX cycles after
// the line word holding its first lane, with its block's flips XORed in when the scheduler
// reported that block decoded. The readout start of each block goes back to the scheduler,
// which cuts a decode still running on that slot.
module cgf_buf (
    clk,
    rst_n,
    rxa_first,
    rxa_info_valid,
    rxa_info_data,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_sof,
    rxa_info_sync,
    rxa_info_rs,
    rxa_info_prev_rs,
    rxa_info_bypass,
    rs_rec_valid,
    rs_rec_slot,
    rs_rec_frow,
    rs_rec_dec,
    rs_rec_uncorr,
    rs_rec_ent_valid,
    rs_rec_ent_lane,
    rs_rec_ent_value,
    rs_rec_symbols,
    rs_rec_corr_cws,
    rs_rec_uncorr_cws,
    rs_rec_fec_ones,
    rs_rec_fec_zeros,
    sts_rs_corrected,
    sts_rs_uncorrectable,
    rxa_par_valid,
    rxa_par_data,
    rxa_par_index,
    rxa_par_slot,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_first,
    itr_flip_group,
    itr_flip_slot,
    itr_flip_map,
    itr_blk_start,
    itr_blk_done,
    itr_blk_slot,
    itr_blk_decoded,
    itr_blk_uncorr,
    buf_rd_start,
    buf_rd_slot,
    buf_out_valid,
    buf_out_data,
    buf_out_sof,
    buf_out_err,
    buf_out_oof,
    buf_pm_start,
    buf_pm_start_slot,
    buf_pm_info_valid,
    buf_pm_info_slot,
    buf_pm_info_data,
    buf_pm_info_mask,
    buf_pm_rs_mask,
    buf_pm_rs_split,
    buf_pm_rs_start,
    buf_pm_rs_end,
    buf_pm_rs_row,
    buf_pm_rs_row_dec,
    buf_pm_rs_symbols,
    buf_pm_rs_corr,
    buf_pm_rs_uncorr,
    buf_pm_rs_fec_ones,
    buf_pm_rs_fec_zeros,
    buf_pm_rpar_valid,
    buf_pm_rpar_slot,
    buf_pm_rpar_data,
    buf_pm_rpar_mask,
    buf_pm_cpar_valid,
    buf_pm_cpar_slot,
    buf_pm_cpar_data,
    buf_pm_cpar_mask,
    buf_pm_done,
    buf_pm_done_slot,
    buf_pm_done_decoded,
    buf_pm_done_uncorr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] NO_SLOT = 2'd3;
  localparam integer BASE_W = 2 + CGF_IWW;
  localparam integer TILE_W = $clog2(CGF_NTILE);
  localparam integer LINE_W = $clog2(CGF_TILE);
  localparam integer MASK_W = CGF_NTILE * CGF_TILE * CGF_TILE;
  localparam integer RS_FROW_W = 5;
  localparam integer RS_WAYS = 16;
  localparam integer RS_ENT = 128;
  localparam integer RS_SYM_W = 8;
  localparam integer RS_CW_W = 5;
  localparam integer RS_FEC_W = 11;
  localparam integer ROW_W = CGF_RW + 1;
  localparam integer PAR_W = 32;

  // Cycles from the pacing pulse to buf_out_valid, two of them for the registered bank
  // controls of the delay buffer and the bitmaps
  localparam integer RD_PIPE = 12;
  localparam integer PACE_DELAY = CGF_D_RX - CGF_RXA_LAT - RD_PIPE;

  input wire clk;
  input wire rst_n;
  input wire rxa_first;
  input wire rxa_info_valid;
  input wire [CGF_WORD-1:0] rxa_info_data;
  input wire [CGF_IWW-1:0] rxa_info_index;
  input wire [SLOT_W-1:0] rxa_info_slot;
  input wire rxa_info_sof;
  input wire rxa_info_sync;
  input wire rxa_info_rs;
  input wire rxa_info_prev_rs;
  input wire rxa_info_bypass;
  input wire rs_rec_valid;
  input wire [SLOT_W-1:0] rs_rec_slot;
  input wire [RS_FROW_W-1:0] rs_rec_frow;
  input wire rs_rec_dec;
  input wire [RS_WAYS-1:0] rs_rec_uncorr;
  input wire [RS_ENT-1:0] rs_rec_ent_valid;
  input wire [RS_ENT*RS_SYM_W-1:0] rs_rec_ent_lane;
  input wire [RS_ENT*RS_SYM_W-1:0] rs_rec_ent_value;
  input wire [RS_SYM_W-1:0] rs_rec_symbols;
  input wire [RS_CW_W-1:0] rs_rec_corr_cws;
  input wire [RS_CW_W-1:0] rs_rec_uncorr_cws;
  input wire [RS_FEC_W-1:0] rs_rec_fec_ones;
  input wire [RS_FEC_W-1:0] rs_rec_fec_zeros;
  output wire [31:0] sts_rs_corrected;
  output wire [31:0] sts_rs_uncorrectable;
  input wire rxa_par_valid;
  input wire [CGF_WORD-1:0] rxa_par_data;
  input wire [CGF_PWW-1:0] rxa_par_index;
  input wire [SLOT_W-1:0] rxa_par_slot;
  input wire itr_flip_valid;
  input wire itr_flip_col;
  input wire itr_flip_first;
  input wire [CGF_GW-1:0] itr_flip_group;
  input wire [SLOT_W-1:0] itr_flip_slot;
  input wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  input wire itr_blk_start;
  input wire itr_blk_done;
  input wire [SLOT_W-1:0] itr_blk_slot;
  input wire itr_blk_decoded;
  input wire itr_blk_uncorr;
  output wire buf_rd_start;
  output wire [SLOT_W-1:0] buf_rd_slot;
  output wire buf_out_valid;
  output wire [CGF_WORD-1:0] buf_out_data;
  output wire buf_out_sof;
  output wire buf_out_err;
  output wire buf_out_oof;
  output wire buf_pm_start;
  output wire [SLOT_W-1:0] buf_pm_start_slot;
  output wire buf_pm_info_valid;
  output wire [SLOT_W-1:0] buf_pm_info_slot;
  output wire [CGF_WORD-1:0] buf_pm_info_data;
  output wire [CGF_WORD-1:0] buf_pm_info_mask;
  output wire [CGF_WORD-1:0] buf_pm_rs_mask;
  output wire [2:0] buf_pm_rs_split;
  output wire buf_pm_rs_start;
  output wire buf_pm_rs_end;
  output wire buf_pm_rs_row;
  output wire buf_pm_rs_row_dec;
  output wire [RS_SYM_W-1:0] buf_pm_rs_symbols;
  output wire [RS_CW_W-1:0] buf_pm_rs_corr;
  output wire [RS_CW_W-1:0] buf_pm_rs_uncorr;
  output wire [RS_FEC_W-1:0] buf_pm_rs_fec_ones;
  output wire [RS_FEC_W-1:0] buf_pm_rs_fec_zeros;
  output wire buf_pm_rpar_valid;
  output wire [SLOT_W-1:0] buf_pm_rpar_slot;
  output wire [PAR_W-1:0] buf_pm_rpar_data;
  output wire [PAR_W-1:0] buf_pm_rpar_mask;
  output wire buf_pm_cpar_valid;
  output wire [SLOT_W-1:0] buf_pm_cpar_slot;
  output wire [PAR_W-1:0] buf_pm_cpar_data;
  output wire [PAR_W-1:0] buf_pm_cpar_mask;
  output wire buf_pm_done;
  output wire [SLOT_W-1:0] buf_pm_done_slot;
  output wire buf_pm_done_decoded;
  output wire buf_pm_done_uncorr;

  // Pacing
  wire buf_go;

  cgf_buf_pace #(
      .DELAY(PACE_DELAY)
  ) u_pace (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_pace_first(rxa_first),
      .buf_pace_go_q (buf_go)
  );

  // Data delay buffer
  wire [  BASE_W-1:0] buf_wr_base;
  wire [  BASE_W-1:0] buf_wr_pos;
  wire                buf_rd_valid;
  wire [CGF_WORD-1:0] buf_rd_data;
  wire [ CGF_IWW-1:0] buf_rd_index;
  wire [  SLOT_W-1:0] buf_rd_tag_slot;
  wire [  BASE_W-1:0] buf_rd_base;
  wire [  BASE_W-1:0] buf_rd_pos;
  wire                buf_rd_sof;
  wire                buf_rd_sync;
  wire                buf_rd_rs;
  wire                buf_rd_bypass;

  cgf_buf_delay u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .buf_dly_wr         (rxa_info_valid),
      .buf_dly_wr_data    (rxa_info_data),
      .buf_dly_wr_index   (rxa_info_index),
      .buf_dly_wr_slot    (rxa_info_slot),
      .buf_dly_wr_sof     (rxa_info_sof),
      .buf_dly_wr_sync    (rxa_info_sync),
      .buf_dly_wr_rs      (rxa_info_rs),
      .buf_dly_wr_bypass  (rxa_info_bypass),
      .buf_dly_wr_base    (buf_wr_base),
      .buf_dly_wr_pos     (buf_wr_pos),
      .buf_dly_go         (buf_go),
      .buf_dly_rd_valid_q (buf_rd_valid),
      .buf_dly_rd_data_q  (buf_rd_data),
      .buf_dly_rd_index_q (buf_rd_index),
      .buf_dly_rd_slot_q  (buf_rd_tag_slot),
      .buf_dly_rd_base_q  (buf_rd_base),
      .buf_dly_rd_pos_q   (buf_rd_pos),
      .buf_dly_rd_sof_q   (buf_rd_sof),
      .buf_dly_rd_sync_q  (buf_rd_sync),
      .buf_dly_rd_rs_q    (buf_rd_rs),
      .buf_dly_rd_bypass_q(buf_rd_bypass)
  );

  // Newest run base per slot, forwarded so a block start can meet the write of its last word
  reg     [          BASE_W-1:0] buf_last_base_q[0:CGF_SLOTS-1];
  wire    [CGF_SLOTS*BASE_W-1:0] buf_last_base;
  integer                        m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < CGF_SLOTS; m = m + 1) buf_last_base_q[m] <= {BASE_W{1'b0}};
    end else if (rxa_info_valid && (rxa_info_slot != NO_SLOT)) begin
      buf_last_base_q[rxa_info_slot] <= buf_wr_base;
    end
  end

  genvar s;
  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_last
      assign buf_last_base[s*BASE_W+:BASE_W] = (rxa_info_valid && (rxa_info_slot == s)) ?
          buf_wr_base : buf_last_base_q[s];
    end
  endgenerate

  // Flip merger
  wire              buf_upd;
  wire [SLOT_W-1:0] buf_upd_slot;
  wire              buf_upd_first;
  wire              buf_upd_col;
  wire [TILE_W-1:0] buf_upd_pair;
  wire [MASK_W-1:0] buf_upd_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              buf_upd_lonely;
  /* verilator lint_on UNUSEDSIGNAL */

  cgf_buf_flips u_flips (
      .clk              (clk),
      .rst_n            (rst_n),
      .itr_flip_valid   (itr_flip_valid),
      .itr_flip_col     (itr_flip_col),
      .itr_flip_first   (itr_flip_first),
      .itr_flip_group   (itr_flip_group),
      .itr_flip_slot    (itr_flip_slot),
      .itr_flip_map     (itr_flip_map),
      .buf_flp_upd      (buf_upd),
      .buf_flp_upd_slot (buf_upd_slot),
      .buf_flp_upd_first(buf_upd_first),
      .buf_flp_upd_col  (buf_upd_col),
      .buf_flp_upd_pair (buf_upd_pair),
      .buf_flp_mask_q   (buf_upd_mask),
      .buf_flp_lonely   (buf_upd_lonely)
  );

  // Bitmaps, one per slot
  wire [         CGF_SLOTS-1:0] buf_fetch;
  wire [            TILE_W-1:0] buf_fetch_tile;
  wire [            LINE_W-1:0] buf_fetch_line;
  wire [CGF_SLOTS*CGF_GRID-1:0] buf_rows;

  // Parity count fetches, never in a cycle of a readout fetch or an update of their slot
  wire [         CGF_SLOTS-1:0] buf_par_fetch;
  wire [            TILE_W-1:0] buf_par_fetch_tile;
  wire [            LINE_W-1:0] buf_par_fetch_line;
  wire [         CGF_SLOTS-1:0] buf_par_busy;
  reg  [         CGF_SLOTS-1:0] buf_upd_q;

  // Port activity, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         CGF_SLOTS-1:0] buf_bm_upd_rd;
  wire [         CGF_SLOTS-1:0] buf_bm_upd_wr;
  wire [         CGF_SLOTS-1:0] buf_bm_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_bitmap
      cgf_buf_bitmap u_bitmap (
          .clk              (clk),
          .rst_n            (rst_n),
          .buf_bm_upd       (buf_upd && (buf_upd_slot == s)),
          .buf_bm_upd_first (buf_upd_first),
          .buf_bm_upd_col   (buf_upd_col),
          .buf_bm_upd_pair  (buf_upd_pair),
          .buf_bm_upd_mask  (buf_upd_mask),
          .buf_bm_fetch     (buf_fetch[s] || buf_par_fetch[s]),
          .buf_bm_fetch_tile(buf_fetch[s] ? buf_fetch_tile : buf_par_fetch_tile),
          .buf_bm_fetch_line(buf_fetch[s] ? buf_fetch_line : buf_par_fetch_line),
          .buf_bm_row       (buf_rows[s*CGF_GRID+:CGF_GRID]),
          .buf_bm_upd_rd    (buf_bm_upd_rd[s]),
          .buf_bm_upd_wr    (buf_bm_upd_wr[s]),
          .buf_bm_drop      (buf_bm_drop[s])
      );
    end
  endgenerate

  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_busy
      assign buf_par_busy[s] = buf_fetch[s] || (buf_upd && (buf_upd_slot == s)) || buf_upd_q[s];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_upd_q <= {CGF_SLOTS{1'b0}};
    end else begin
      buf_upd_q <= buf_upd ? (3'b001 << buf_upd_slot) : 3'b000;
    end
  end

  // RS corrections and flags
  wire                buf_rs_word;
  wire                buf_rs_bypass;
  wire                buf_rs_err;
  wire [CGF_WORD-1:0] buf_rs_mask;

  cgf_buf_rs u_rs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxa_info_valid      (rxa_info_valid),
      .rxa_info_index      (rxa_info_index),
      .rxa_info_slot       (rxa_info_slot),
      .rxa_info_rs         (rxa_info_rs),
      .rxa_info_prev_rs    (rxa_info_prev_rs),
      .buf_rs_wr_pos       (buf_wr_pos),
      .rs_rec_valid        (rs_rec_valid),
      .rs_rec_slot         (rs_rec_slot),
      .rs_rec_frow         (rs_rec_frow),
      .rs_rec_dec          (rs_rec_dec),
      .rs_rec_uncorr       (rs_rec_uncorr),
      .rs_rec_ent_valid    (rs_rec_ent_valid),
      .rs_rec_ent_lane     (rs_rec_ent_lane),
      .rs_rec_ent_value    (rs_rec_ent_value),
      .rs_rec_symbols      (rs_rec_symbols),
      .rs_rec_corr_cws     (rs_rec_corr_cws),
      .rs_rec_uncorr_cws   (rs_rec_uncorr_cws),
      .rs_rec_fec_ones     (rs_rec_fec_ones),
      .rs_rec_fec_zeros    (rs_rec_fec_zeros),
      .buf_rs_in_valid     (buf_rd_valid),
      .buf_rs_in_index     (buf_rd_index),
      .buf_rs_in_slot      (buf_rd_tag_slot),
      .buf_rs_in_pos       (buf_rd_pos),
      .buf_rs_in_rs        (buf_rd_rs),
      .buf_rs_in_bypass    (buf_rd_bypass),
      .buf_rs_word_s10     (buf_rs_word),
      .buf_rs_bypass_s10   (buf_rs_bypass),
      .buf_rs_err_s10      (buf_rs_err),
      .buf_rs_mask_s10     (buf_rs_mask),
      .buf_rs_split_s10    (buf_pm_rs_split),
      .buf_rs_start_s10    (buf_pm_rs_start),
      .buf_rs_end_s10      (buf_pm_rs_end),
      .buf_rs_row_s10      (buf_pm_rs_row),
      .buf_rs_row_dec_s10  (buf_pm_rs_row_dec),
      .buf_rs_symbols_s10  (buf_pm_rs_symbols),
      .buf_rs_corr_s10     (buf_pm_rs_corr),
      .buf_rs_uncorr_s10   (buf_pm_rs_uncorr),
      .buf_rs_fec_ones_s10 (buf_pm_rs_fec_ones),
      .buf_rs_fec_zeros_s10(buf_pm_rs_fec_zeros),
      .sts_rs_corrected    (sts_rs_corrected),
      .sts_rs_uncorrectable(sts_rs_uncorrectable)
  );

  // Readout
  wire               buf_ro_row_req;
  wire [ SLOT_W-1:0] buf_ro_row_slot;
  wire [  ROW_W-1:0] buf_ro_row_num;
  wire [CGF_PAR-1:0] buf_ro_row_par;
  wire               buf_ro_cnt_valid;
  wire               buf_ro_end;
  wire [ SLOT_W-1:0] buf_ro_end_slot;
  wire               buf_ro_end_decoded;
  wire               buf_ro_end_uncorr;

  cgf_buf_readout u_readout (
      .clk                 (clk),
      .rst_n               (rst_n),
      .buf_ro_in_valid     (buf_rd_valid),
      .buf_ro_in_data      (buf_rd_data),
      .buf_ro_in_index     (buf_rd_index),
      .buf_ro_in_slot      (buf_rd_tag_slot),
      .buf_ro_in_base      (buf_rd_base),
      .buf_ro_in_sof       (buf_rd_sof),
      .buf_ro_in_sync      (buf_rd_sync),
      .buf_ro_last_base    (buf_last_base),
      .itr_blk_start       (itr_blk_start),
      .itr_blk_done        (itr_blk_done),
      .itr_blk_slot        (itr_blk_slot),
      .itr_blk_decoded     (itr_blk_decoded),
      .itr_blk_uncorr      (itr_blk_uncorr),
      .buf_rs_word_s10     (buf_rs_word),
      .buf_rs_bypass_s10   (buf_rs_bypass),
      .buf_rs_err_s10      (buf_rs_err),
      .buf_rs_mask_s10     (buf_rs_mask),
      .buf_ro_fetch        (buf_fetch),
      .buf_ro_fetch_tile   (buf_fetch_tile),
      .buf_ro_fetch_line   (buf_fetch_line),
      .buf_ro_rows         (buf_rows),
      .buf_rd_start        (buf_rd_start),
      .buf_rd_slot         (buf_rd_slot),
      .buf_out_valid       (buf_out_valid),
      .buf_out_data        (buf_out_data),
      .buf_out_sof         (buf_out_sof),
      .buf_out_err         (buf_out_err),
      .buf_out_oof         (buf_out_oof),
      .buf_ro_pm_start     (buf_pm_start),
      .buf_ro_pm_start_slot(buf_pm_start_slot),
      .buf_ro_row_req      (buf_ro_row_req),
      .buf_ro_row_slot     (buf_ro_row_slot),
      .buf_ro_row_num      (buf_ro_row_num),
      .buf_ro_row_par      (buf_ro_row_par),
      .buf_ro_cnt_valid    (buf_ro_cnt_valid),
      .buf_ro_cnt_slot     (buf_pm_info_slot),
      .buf_ro_cnt_data     (buf_pm_info_data),
      .buf_ro_cnt_mask     (buf_pm_info_mask),
      .buf_ro_end          (buf_ro_end),
      .buf_ro_end_slot     (buf_ro_end_slot),
      .buf_ro_end_decoded  (buf_ro_end_decoded),
      .buf_ro_end_uncorr   (buf_ro_end_uncorr)
  );

  // Words of a block with no slot still go to the RS counts, and cgf_pm adds them to no block sum
  assign buf_pm_info_valid = buf_ro_cnt_valid;
  assign buf_pm_rs_mask = buf_rs_mask;

  // Received parity and the parity compares
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CGF_SLOTS-1:0] buf_par_counting;
  /* verilator lint_on UNUSEDSIGNAL */

  cgf_buf_par u_par (
      .clk                (clk),
      .rst_n              (rst_n),
      .rxa_par_valid      (rxa_par_valid),
      .rxa_par_data       (rxa_par_data),
      .rxa_par_index      (rxa_par_index),
      .rxa_par_slot       (rxa_par_slot),
      .buf_par_row_req    (buf_ro_row_req),
      .buf_par_row_slot   (buf_ro_row_slot),
      .buf_par_row_num    (buf_ro_row_num),
      .buf_par_row_flips  (buf_ro_row_par),
      .buf_par_end        (buf_ro_end),
      .buf_par_end_slot   (buf_ro_end_slot),
      .buf_par_end_decoded(buf_ro_end_decoded),
      .buf_par_end_uncorr (buf_ro_end_uncorr),
      .buf_par_busy       (buf_par_busy),
      .buf_par_fetch      (buf_par_fetch),
      .buf_par_fetch_tile (buf_par_fetch_tile),
      .buf_par_fetch_line (buf_par_fetch_line),
      .buf_par_rows       (buf_rows),
      .buf_par_counting   (buf_par_counting),
      .buf_pm_rpar_valid  (buf_pm_rpar_valid),
      .buf_pm_rpar_slot   (buf_pm_rpar_slot),
      .buf_pm_rpar_data   (buf_pm_rpar_data),
      .buf_pm_rpar_mask   (buf_pm_rpar_mask),
      .buf_pm_cpar_valid  (buf_pm_cpar_valid),
      .buf_pm_cpar_slot   (buf_pm_cpar_slot),
      .buf_pm_cpar_data   (buf_pm_cpar_data),
      .buf_pm_cpar_mask   (buf_pm_cpar_mask),
      .buf_pm_done        (buf_pm_done),
      .buf_pm_done_slot   (buf_pm_done_slot),
      .buf_pm_done_decoded(buf_pm_done_decoded),
      .buf_pm_done_uncorr (buf_pm_done_uncorr)
  );

endmodule
