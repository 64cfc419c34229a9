// Reference frame state of cgf_rxa, bound into every cgf_rxa and read by the formal harness too
module cgf_rxa_frame_chk #(
    parameter int LOF_FRAMES = 2568,
    parameter int RUN_W = $clog2(LOF_FRAMES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic rx_line_valid,
    input logic hunt_hit,
    input logic [5:0] fas_wrong,
    input logic valid_s2,
    input logic valid_s3,
    input logic [7:0] fword_s3,
    input logic [1:0] fas_state,
    input logic [2:0] fas_bad,
    input logic sync_s3,
    input logic [RUN_W-1:0] lof_count,
    input logic sts_oof,
    input logic sts_lof
);

  `include "cgf_frame.vh"

  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] PRESYNC = 2'd1;
  localparam logic [1:0] SYNC = 2'd2;
  localparam logic [7:0] WORD_LAST = 8'(CGF_FRAME_WORDS - 1);

  // Line word timing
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

  // Frame state from the hunt hits and the wrong FAS bits at the locked position. A word right after
  // the last word of a frame is word 0 of the next, where FAS is due.
  logic [1:0] state_q;
  logic [2:0] bad_q;
  logic [7:0] word_q;

  wire  [7:0] word_next = word_q == WORD_LAST ? 8'd0 : word_q + 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HUNT;
      bad_q   <= '0;
      word_q  <= WORD_LAST;
    end else if (word_s2) begin
      word_q <= word_next;
      if (state_q == HUNT) begin
        if (hunt_hit) begin
          state_q <= PRESYNC;
          word_q  <= 8'd0;
        end
      end else if (word_next == 8'd0) begin
        if (state_q == PRESYNC) begin
          state_q <= fas_wrong == '0 ? SYNC : HUNT;
          bad_q   <= '0;
        end else if (fas_wrong <= 6'(CGF_FAS_TOL)) begin
          bad_q <= '0;
        end else if (bad_q == 3'd4) begin
          // fifth errored FAS in a row
          state_q <= HUNT;
          bad_q   <= '0;
        end else begin
          bad_q <= bad_q + 3'd1;
        end
      end
    end
  end

  // OOF and LOF, from the runs of frames out of frame and in frame. A run counts on past LOF_FRAMES
  // only while it is not compared, so its counter can be as narrow as the design's.
  logic in_frame;
  logic oof_q;
  logic lof_q;
  logic [RUN_W-1:0] out_run_q;
  logic [RUN_W-1:0] in_run_q;

  assign in_frame = state_q == SYNC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oof_q     <= 1'b1;
      lof_q     <= 1'b0;
      out_run_q <= '0;
      in_run_q  <= '0;
    end else if (word_s3) begin
      oof_q <= !in_frame;
      if (word_q == 8'd0) begin
        out_run_q <= in_frame ? '0 : out_run_q + 1'b1;
        in_run_q  <= in_frame ? in_run_q + 1'b1 : '0;
        if (!lof_q && !in_frame && 32'(out_run_q) == LOF_FRAMES - 1) begin
          lof_q    <= 1'b1;
          in_run_q <= '0;
        end
        if (lof_q && in_frame && 32'(in_run_q) == LOF_FRAMES - 1) begin
          lof_q     <= 1'b0;
          out_run_q <= '0;
        end
      end
    end
  end

  // Aligner against the reference. The position, state and count checks are what the proof needs to
  // close by induction, and simulation runs them as well.
  wire [RUN_W-1:0] run_q = lof_q ? in_run_q : out_run_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_frame_sync : assert (sync_s3 == in_frame);
      a_oof : assert (sts_oof == oof_q);
      a_lof : assert (sts_lof == lof_q);
      a_valid : assert (valid_s2 == word_s2 && valid_s3 == word_s3);
      a_word : assert (fword_s3 == word_q);
      a_state : assert (fas_state == state_q && fas_bad == bad_q);
      a_reference : assert (state_q != 2'd3 && bad_q <= 3'd4 && (in_frame || bad_q == '0));
      a_lof_count : assert (lof_count == run_q);
      a_run_bound : assert (32'(run_q) < LOF_FRAMES);
    end
  end

endmodule

bind cgf_rxa cgf_rxa_frame_chk #(
    .LOF_FRAMES(CGF_LOF_FRAMES)
) u_rxa_frame_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_line_valid(rx_line_valid),
    .hunt_hit     (u_fas.hunt_hit),
    .fas_wrong    (u_fas.fas_wrong),
    .valid_s2     (u_fas.rxa_valid_s2),
    .valid_s3     (rxa_valid_s3),
    .fword_s3     (rxa_fword_s3),
    .fas_state    (u_fas.rxa_state_q),
    .fas_bad      (u_fas.rxa_err_q),
    .sync_s3      (rxa_sync_s3),
    .lof_count    (u_unpack.rxa_lof_cnt_q),
    .sts_oof      (sts_oof),
    .sts_lof      (sts_lof)
);
