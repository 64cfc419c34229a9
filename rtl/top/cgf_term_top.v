// Terminal build: line ports on one side, AXI4-Stream client ports on the other.
// The receive path is aligner, syndrome generator, scheduler with its solvers and the
// block buffer. The transmit path is framer and encoder. This level only connects units.
module cgf_term_top (
    clk,
    rst_n,
    rx_line_valid,
    rx_line_data,
    tx_line_req,
    tx_line_valid,
    tx_line_data,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
    cfg_inj_rand_en,
    cfg_inj_rand_thr,
    cfg_inj_mask_en,
    cfg_inj_mask_mfas,
    cfg_inj_mask_word,
    cfg_inj_mask,
    sts_inj_count,
    sts_tx_underrun,
    sts_tx_discard,
    sts_oof,
    sts_lof,
    sts_oom
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"

  parameter integer CGF_LOF_FRAMES = 2568;

  localparam integer SLOT_W = 2;
  localparam integer BLK_W = 5;
  localparam integer UNDOS = 3;
  localparam integer DISC_W = 16;

  input wire clk;
  input wire rst_n;

  input wire rx_line_valid;
  input wire [CGF_WORD-1:0] rx_line_data;

  input wire tx_line_req;
  output wire tx_line_valid;
  output wire [CGF_WORD-1:0] tx_line_data;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [CGF_WORD-1:0] s_axis_tdata;
  input wire [0:0] s_axis_tuser;

  output wire m_axis_tvalid;
  output wire [CGF_WORD-1:0] m_axis_tdata;
  output wire [2:0] m_axis_tuser;

  input wire cfg_inj_rand_en;
  input wire [15:0] cfg_inj_rand_thr;
  input wire cfg_inj_mask_en;
  input wire [CGF_FWW-1:0] cfg_inj_mask_mfas;
  input wire [CGF_FWW-1:0] cfg_inj_mask_word;
  input wire [CGF_WORD-1:0] cfg_inj_mask;
  output wire [31:0] sts_inj_count;
  output wire sts_tx_underrun;
  output wire [DISC_W-1:0] sts_tx_discard;
  output wire sts_oof;
  output wire sts_lof;
  output wire sts_oom;

  // Reset release
  wire rst_sync_n;

  cgf_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Aligner to buffer and syndrome generator
  wire rxa_first;
  wire rxa_info_valid;
  wire [CGF_WORD-1:0] rxa_info_data;
  wire [CGF_IWW-1:0] rxa_info_index;
  wire [SLOT_W-1:0] rxa_info_slot;
  wire [BLK_W-1:0] rxa_info_blk;
  wire rxa_info_sof;
  wire rxa_info_sync;
  wire rxa_par_valid;
  wire [CGF_WORD-1:0] rxa_par_data;
  wire [CGF_PWW-1:0] rxa_par_index;
  wire [SLOT_W-1:0] rxa_par_slot;
  wire rxa_par_sync;
  wire rxa_par_last;

  // Syndrome generator to scheduler
  wire syn_hand_a;
  wire syn_hand_b;
  wire syn_hand_c;
  wire [SLOT_W-1:0] syn_hand_slot;
  wire syn_hand_ok;
  wire [CGF_COLS*CGF_SW-1:0] syn_col;
  wire [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  wire [CGF_PAR*CGF_SW-1:0] syn_prow;
  wire syn_cpar_valid;
  wire [CGF_GW-1:0] syn_cpar_group;
  wire [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;

  // Scheduler and solvers
  wire bch_in_valid;
  wire [CGF_NSOLV*CGF_SW-1:0] bch_in_syn;
  wire [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  wire bch_out_valid;
  wire [CGF_NSOLV-1:0] bch_out_fail;
  wire [CGF_NSOLV*2-1:0] bch_out_nerr;
  wire [CGF_NSOLV*3*CGF_M-1:0] bch_out_deg;

  // Scheduler to buffer
  wire itr_flip_valid;
  wire itr_flip_col;
  wire itr_flip_first;
  wire [CGF_GW-1:0] itr_flip_group;
  wire [SLOT_W-1:0] itr_flip_slot;
  wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  wire itr_blk_start;
  wire itr_blk_done;
  wire [SLOT_W-1:0] itr_blk_slot;
  wire itr_blk_decoded;
  wire itr_blk_uncorr;
  wire buf_rd_start;
  wire [SLOT_W-1:0] buf_rd_slot;

  // Reverting hooks, idle until cgf_rvt is present
  wire [CGF_NSOLV*UNDOS-1:0] rvt_undo_valid;
  wire [CGF_NSOLV*UNDOS*CGF_RW-1:0] rvt_undo_row;
  wire [CGF_NSOLV-1:0] rvt_veto;
  wire itr_res_valid;
  wire itr_res_col;
  wire [2:0] itr_res_pass;
  wire [CGF_GW-1:0] itr_res_group;
  wire [CGF_NSOLV-1:0] itr_res_fail;
  wire [CGF_NSOLV*2-1:0] itr_res_nerr;
  wire [CGF_NSOLV*UNDOS*CGF_RW-1:0] itr_res_pos;

  assign rvt_undo_valid = {CGF_NSOLV * UNDOS{1'b0}};
  assign rvt_undo_row   = {CGF_NSOLV * UNDOS * CGF_RW{1'b0}};
  assign rvt_veto       = {CGF_NSOLV{1'b0}};

  // Buffer output
  wire buf_out_valid;
  wire [CGF_WORD-1:0] buf_out_data;
  wire buf_out_sof;
  wire buf_out_err;
  wire buf_out_oof;

  // Transmit framer and encoder
  wire txf_info_valid;
  wire [CGF_WORD-1:0] txf_info_data;
  wire [CGF_IWW-1:0] txf_info_index;
  wire txf_info_start;
  wire txf_info_slot;
  wire txf_par_rd;
  wire txf_par_slot;
  wire [CGF_PWW-1:0] txf_par_index;
  wire [CGF_WORD-1:0] enc_par_data;

  // Receive path
  cgf_rxa #(
      .CGF_LOF_FRAMES(CGF_LOF_FRAMES)
  ) u_rxa (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .rx_line_valid (rx_line_valid),
      .rx_line_data  (rx_line_data),
      .rxa_first     (rxa_first),
      .rxa_info_valid(rxa_info_valid),
      .rxa_info_data (rxa_info_data),
      .rxa_info_index(rxa_info_index),
      .rxa_info_slot (rxa_info_slot),
      .rxa_info_blk  (rxa_info_blk),
      .rxa_info_sof  (rxa_info_sof),
      .rxa_info_sync (rxa_info_sync),
      .rxa_par_valid (rxa_par_valid),
      .rxa_par_data  (rxa_par_data),
      .rxa_par_index (rxa_par_index),
      .rxa_par_slot  (rxa_par_slot),
      .rxa_par_sync  (rxa_par_sync),
      .rxa_par_last  (rxa_par_last),
      .sts_oof       (sts_oof),
      .sts_lof       (sts_lof),
      .sts_oom       (sts_oom)
  );

  cgf_syn u_syn (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .rxa_info_valid(rxa_info_valid),
      .rxa_info_data (rxa_info_data),
      .rxa_info_index(rxa_info_index),
      .rxa_info_slot (rxa_info_slot),
      .rxa_info_sync (rxa_info_sync),
      .rxa_par_valid (rxa_par_valid),
      .rxa_par_data  (rxa_par_data),
      .rxa_par_index (rxa_par_index),
      .rxa_par_slot  (rxa_par_slot),
      .rxa_par_sync  (rxa_par_sync),
      .syn_hand_a    (syn_hand_a),
      .syn_hand_b    (syn_hand_b),
      .syn_hand_c    (syn_hand_c),
      .syn_hand_slot (syn_hand_slot),
      .syn_hand_ok   (syn_hand_ok),
      .syn_col       (syn_col),
      .syn_row       (syn_row),
      .syn_prow      (syn_prow),
      .syn_cpar_valid(syn_cpar_valid),
      .syn_cpar_group(syn_cpar_group),
      .syn_cpar_upd  (syn_cpar_upd)
  );

  cgf_itr u_itr (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .syn_hand_a     (syn_hand_a),
      .syn_hand_b     (syn_hand_b),
      .syn_hand_c     (syn_hand_c),
      .syn_hand_slot  (syn_hand_slot),
      .syn_hand_ok    (syn_hand_ok),
      .syn_col        (syn_col),
      .syn_row        (syn_row),
      .syn_prow       (syn_prow),
      .syn_cpar_valid (syn_cpar_valid),
      .syn_cpar_group (syn_cpar_group),
      .syn_cpar_upd   (syn_cpar_upd),
      .bch_in_valid   (bch_in_valid),
      .bch_in_syn     (bch_in_syn),
      .bch_in_len     (bch_in_len),
      .bch_out_valid  (bch_out_valid),
      .bch_out_fail   (bch_out_fail),
      .bch_out_nerr   (bch_out_nerr),
      .bch_out_deg    (bch_out_deg),
      .rvt_undo_valid (rvt_undo_valid),
      .rvt_undo_row   (rvt_undo_row),
      .rvt_veto       (rvt_veto),
      .itr_res_valid  (itr_res_valid),
      .itr_res_col    (itr_res_col),
      .itr_res_pass   (itr_res_pass),
      .itr_res_group  (itr_res_group),
      .itr_res_fail   (itr_res_fail),
      .itr_res_nerr   (itr_res_nerr),
      .itr_res_pos    (itr_res_pos),
      .itr_flip_valid (itr_flip_valid),
      .itr_flip_col   (itr_flip_col),
      .itr_flip_first (itr_flip_first),
      .itr_flip_group (itr_flip_group),
      .itr_flip_slot  (itr_flip_slot),
      .itr_flip_map   (itr_flip_map),
      .itr_blk_start  (itr_blk_start),
      .itr_blk_done   (itr_blk_done),
      .itr_blk_slot   (itr_blk_slot),
      .itr_blk_decoded(itr_blk_decoded),
      .itr_blk_uncorr (itr_blk_uncorr),
      .buf_rd_start   (buf_rd_start),
      .buf_rd_slot    (buf_rd_slot)
  );

  cgf_bch u_bch (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .bch_in_valid (bch_in_valid),
      .bch_in_syn   (bch_in_syn),
      .bch_in_len   (bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail (bch_out_fail),
      .bch_out_nerr (bch_out_nerr),
      .bch_out_deg  (bch_out_deg)
  );

  cgf_buf u_buf (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rxa_first      (rxa_first),
      .rxa_info_valid (rxa_info_valid),
      .rxa_info_data  (rxa_info_data),
      .rxa_info_index (rxa_info_index),
      .rxa_info_slot  (rxa_info_slot),
      .rxa_info_sof   (rxa_info_sof),
      .rxa_info_sync  (rxa_info_sync),
      .itr_flip_valid (itr_flip_valid),
      .itr_flip_col   (itr_flip_col),
      .itr_flip_first (itr_flip_first),
      .itr_flip_group (itr_flip_group),
      .itr_flip_slot  (itr_flip_slot),
      .itr_flip_map   (itr_flip_map),
      .itr_blk_start  (itr_blk_start),
      .itr_blk_done   (itr_blk_done),
      .itr_blk_slot   (itr_blk_slot),
      .itr_blk_decoded(itr_blk_decoded),
      .itr_blk_uncorr (itr_blk_uncorr),
      .buf_rd_start   (buf_rd_start),
      .buf_rd_slot    (buf_rd_slot),
      .buf_out_valid  (buf_out_valid),
      .buf_out_data   (buf_out_data),
      .buf_out_sof    (buf_out_sof),
      .buf_out_err    (buf_out_err),
      .buf_out_oof    (buf_out_oof)
  );

  assign m_axis_tvalid = buf_out_valid;
  assign m_axis_tdata  = buf_out_data;
  assign m_axis_tuser  = {buf_out_oof, buf_out_err, buf_out_sof};

  // Transmit path
  cgf_txf u_txf (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .tx_line_req      (tx_line_req),
      .tx_line_valid    (tx_line_valid),
      .tx_line_data     (tx_line_data),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .cfg_inj_rand_en  (cfg_inj_rand_en),
      .cfg_inj_rand_thr (cfg_inj_rand_thr),
      .cfg_inj_mask_en  (cfg_inj_mask_en),
      .cfg_inj_mask_mfas(cfg_inj_mask_mfas),
      .cfg_inj_mask_word(cfg_inj_mask_word),
      .cfg_inj_mask     (cfg_inj_mask),
      .sts_inj_count    (sts_inj_count),
      .sts_tx_underrun  (sts_tx_underrun),
      .sts_tx_discard   (sts_tx_discard),
      .txf_info_valid   (txf_info_valid),
      .txf_info_data    (txf_info_data),
      .txf_info_index   (txf_info_index),
      .txf_info_start   (txf_info_start),
      .txf_info_slot    (txf_info_slot),
      .txf_par_rd       (txf_par_rd),
      .txf_par_slot     (txf_par_slot),
      .txf_par_index    (txf_par_index),
      .enc_par_data     (enc_par_data)
  );

  cgf_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .txf_info_valid(txf_info_valid),
      .txf_info_data (txf_info_data),
      .txf_info_index(txf_info_index),
      .txf_info_start(txf_info_start),
      .txf_info_slot (txf_info_slot),
      .txf_par_rd    (txf_par_rd),
      .txf_par_slot  (txf_par_slot),
      .txf_par_index (txf_par_index),
      .enc_par_data  (enc_par_data)
  );

endmodule
