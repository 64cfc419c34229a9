// Frame aligner. We look for FAS at every bit offset of the raw line, run hunt, presync
// and sync on what we find, and shift each word so frames start on a word boundary.
// The aligned words are descrambled and split into info words and parity words for the
// buffer and the syndrome generator. Every event leaves CGF_RXA_LAT cycles after its
// line word, and a line word that arrives during reset is dropped.
module cgf_rxa (
    clk,
    rst_n,
    rx_line_valid,
    rx_line_data,
    rxa_first,
    rxa_info_valid,
    rxa_info_data,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_blk,
    rxa_info_sof,
    rxa_info_sync,
    rxa_par_valid,
    rxa_par_data,
    rxa_par_index,
    rxa_par_slot,
    rxa_par_sync,
    rxa_par_last,
    mode_rst_n,
    cfg_fec_bypass,
    rxa_info_rs,
    rxa_info_prev_rs,
    rxa_info_bypass,
    sts_fec_mode_rx,
    sts_oof,
    sts_lof,
    sts_oom
);

  `include "cgf_frame.vh"

  parameter integer CGF_LOF_FRAMES = 2568;

  localparam integer SHIFT_W = 9;
  localparam integer SLOT_W = 2;
  localparam integer BLK_W = 5;

  input wire clk;
  input wire rst_n;
  input wire rx_line_valid;
  input wire [CGF_WORD-1:0] rx_line_data;
  output wire rxa_first;
  output wire rxa_info_valid;
  output wire [CGF_WORD-1:0] rxa_info_data;
  output wire [CGF_IWW-1:0] rxa_info_index;
  output wire [SLOT_W-1:0] rxa_info_slot;
  output wire [BLK_W-1:0] rxa_info_blk;
  output wire rxa_info_sof;
  output wire rxa_info_sync;
  output wire rxa_par_valid;
  output wire [CGF_WORD-1:0] rxa_par_data;
  output wire [CGF_PWW-1:0] rxa_par_index;
  output wire [SLOT_W-1:0] rxa_par_slot;
  output wire rxa_par_sync;
  output wire rxa_par_last;
  input wire mode_rst_n;
  input wire cfg_fec_bypass;
  output wire rxa_info_rs;
  output wire rxa_info_prev_rs;
  output wire rxa_info_bypass;
  output wire sts_fec_mode_rx;
  output wire sts_oof;
  output wire sts_lof;
  output wire sts_oom;

  wire rxa_valid_s3;
  wire [2*CGF_WORD-1:0] rxa_window_s3;
  wire [SHIFT_W-1:0] rxa_shift_s3;
  wire [CGF_FWW-1:0] rxa_fword_s3;
  wire rxa_sync_s3;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire rxa_skid_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  cgf_rxa_fas u_fas (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_line_valid(rx_line_valid),
      .rx_line_data (rx_line_data),
      .rxa_valid_s3 (rxa_valid_s3),
      .rxa_window_s3(rxa_window_s3),
      .rxa_shift_s3 (rxa_shift_s3),
      .rxa_fword_s3 (rxa_fword_s3),
      .rxa_sync_s3  (rxa_sync_s3)
  );

  cgf_rxa_unpack #(
      .CGF_LOF_FRAMES(CGF_LOF_FRAMES)
  ) u_unpack (
      .clk             (clk),
      .rst_n           (rst_n),
      .rxa_valid_s3    (rxa_valid_s3),
      .rxa_window_s3   (rxa_window_s3),
      .rxa_shift_s3    (rxa_shift_s3),
      .rxa_fword_s3    (rxa_fword_s3),
      .rxa_sync_s3     (rxa_sync_s3),
      .rxa_first       (rxa_first),
      .rxa_info_valid  (rxa_info_valid),
      .rxa_info_data   (rxa_info_data),
      .rxa_info_index  (rxa_info_index),
      .rxa_info_slot   (rxa_info_slot),
      .rxa_info_blk    (rxa_info_blk),
      .rxa_info_sof    (rxa_info_sof),
      .rxa_info_sync   (rxa_info_sync),
      .rxa_par_valid   (rxa_par_valid),
      .rxa_par_data    (rxa_par_data),
      .rxa_par_index   (rxa_par_index),
      .rxa_par_slot    (rxa_par_slot),
      .rxa_par_sync    (rxa_par_sync),
      .rxa_par_last    (rxa_par_last),
      .sts_oof         (sts_oof),
      .sts_lof         (sts_lof),
      .sts_oom         (sts_oom),
      .rxa_skid_overrun(rxa_skid_overrun)
  );

  cgf_rxa_mode u_mode (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode_rst_n      (mode_rst_n),
      .rxa_info_valid  (rxa_info_valid),
      .rxa_info_index  (rxa_info_index),
      .rxa_info_sof    (rxa_info_sof),
      .rxa_info_sync   (rxa_info_sync),
      .rxa_info_ann    (rxa_info_data[CGF_WORD-1-8*CGF_ANN_BYTE-:8]),
      .cfg_fec_bypass  (cfg_fec_bypass),
      .mode_tag_rs     (rxa_info_rs),
      .mode_tag_prev_rs(rxa_info_prev_rs),
      .mode_tag_bypass (rxa_info_bypass),
      .sts_fec_mode_rx (sts_fec_mode_rx)
  );

endmodule
