// Reference frame state of cgf_rxa, for its checker and its formal harness
module cgf_rxa_frame_chk #(
    parameter int LOF_FRAMES = 2568,
    parameter int RUN_W = $clog2(LOF_FRAMES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic word_s2,
    input logic word_s3,
    input logic hunt_hit,
    input logic [5:0] fas_wrong,
    output logic [1:0] state_q,
    output logic [2:0] bad_q,
    output logic [7:0] word_q,
    output logic in_frame,
    output logic oof_q,
    output logic lof_q,
    output logic [RUN_W-1:0] out_run_q,
    output logic [RUN_W-1:0] in_run_q
);

  `include "cgf_frame.vh"

  localparam logic [1:0] HUNT = 2'd0;
  localparam logic [1:0] PRESYNC = 2'd1;
  localparam logic [1:0] SYNC = 2'd2;
  localparam logic [7:0] WORD_LAST = 8'(CGF_FRAME_WORDS - 1);

  // Frame state from the hunt hits and the wrong FAS bits at the locked position. A word right after
  // the last word of a frame is word 0 of the next, where FAS is due.
  wire [7:0] word_next = word_q == WORD_LAST ? 8'd0 : word_q + 8'd1;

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

endmodule
