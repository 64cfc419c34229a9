// Formal harness for the frame state of cgf_rxa. The assertions are those of the bound
// cgf_rxa_frame_chk, and the sby script cuts the FAS compare, so the hunt hit and the wrong-bit
// count of the locked FAS are free inputs in every cycle.
module cgf_rxa_fv (
    input logic clk,
    input logic rst_n,
    input logic rx_line_valid,
    input logic [511:0] rx_line_data
);

  localparam int LOF_FRAMES = 2568;

  cgf_rxa #(
      .CGF_LOF_FRAMES(LOF_FRAMES)
  ) u_rxa (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_line_valid   (rx_line_valid),
      .rx_line_data    (rx_line_data),
      .rxa_first       (),
      .rxa_info_valid  (),
      .rxa_info_data   (),
      .rxa_info_index  (),
      .rxa_info_slot   (),
      .rxa_info_blk    (),
      .rxa_info_sof    (),
      .rxa_info_sync   (),
      .rxa_par_valid   (),
      .rxa_par_data    (),
      .rxa_par_index   (),
      .rxa_par_slot    (),
      .rxa_par_sync    (),
      .rxa_par_last    (),
      .mode_rst_n      (rst_n),
      .cfg_fec_bypass  (1'b0),
      .rxa_info_rs     (),
      .rxa_info_prev_rs(),
      .rxa_info_bypass (),
      .sts_fec_mode_rx (),
      .sts_oof         (),
      .sts_lof         (),
      .sts_oom         ()
  );

  // Reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

endmodule
