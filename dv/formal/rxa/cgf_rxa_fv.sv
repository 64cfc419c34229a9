// Formal harness for the frame state of cgf_rxa. The FAS compare is cut in the sby script,
// so the hunt hit and the wrong-bit count of the locked FAS are free inputs in every cycle.
module cgf_rxa_fv (
    input logic clk,
    input logic rst_n,
    input logic rx_line_valid,
    input logic [511:0] rx_line_data
);

  localparam int LOF_FRAMES = 2568;

  wire sts_oof;
  wire sts_lof;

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
      .sts_oof         (sts_oof),
      .sts_lof         (sts_lof),
      .sts_oom         ()
  );

  // Reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

  // Frame-level view of each line word, two cycles after it arrives
  logic word_s1;
  logic word_s2;
  logic word_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_s1 <= 1'b0;
      word_s2 <= 1'b0;
      word_s3 <= 1'b0;
    end else begin
      word_s1 <= rx_line_valid;
      word_s2 <= word_s1;
      word_s3 <= word_s2;
    end
  end

  // Reference frame state
  logic [1:0] state_q;
  logic [2:0] bad_q;
  logic [7:0] word_q;
  logic in_frame;
  logic oof_q;
  logic lof_q;
  logic [11:0] out_run_q;
  logic [11:0] in_run_q;

  cgf_rxa_frame_chk #(
      .LOF_FRAMES(LOF_FRAMES)
  ) u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .word_s2  (word_s2),
      .word_s3  (word_s3),
      .hunt_hit (u_rxa.u_fas.hunt_hit),
      .fas_wrong(u_rxa.u_fas.fas_wrong),
      .state_q  (state_q),
      .bad_q    (bad_q),
      .word_q   (word_q),
      .in_frame (in_frame),
      .oof_q    (oof_q),
      .lof_q    (lof_q),
      .out_run_q(out_run_q),
      .in_run_q (in_run_q)
  );

  always_ff @(posedge clk) begin
    if (rst_n && !init) begin
      a_sync : assert (u_rxa.u_fas.rxa_sync_s3 == in_frame);
      a_oof : assert (sts_oof == oof_q);
      a_lof : assert (sts_lof == lof_q);

      // Frame position, state and counts of the aligner against the reference
      a_word : assert (u_rxa.u_fas.rxa_fword_s3 == word_q);
      a_state : assert (u_rxa.u_fas.rxa_state_q == state_q && u_rxa.u_fas.rxa_err_q == bad_q);
      a_reference : assert (state_q != 2'd3 && bad_q <= 3'd4 && (in_frame || bad_q == '0));
      a_valid : assert (u_rxa.u_fas.rxa_valid_s2 == word_s2 && u_rxa.rxa_valid_s3 == word_s3);
      a_lof_count : assert (u_rxa.u_unpack.rxa_lof_cnt_q == (lof_q ? in_run_q : out_run_q));
      a_run_bound : assert (32'(lof_q ? in_run_q : out_run_q) < LOF_FRAMES);
    end
  end

endmodule
