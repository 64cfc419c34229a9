// Regenerator link from the receive readout to the framer. The transmit request is the receive
// line valid delayed by D_RX + D_LINK, and the readout words reach the framer through D_LINK
// registers, so each word is offered in the request cycle of its own line slot. The MFAS count
// and mode of every receive frame start ride a small queue from the aligner to the readout, and
// words that arrived out of frame are replaced by ODU-AIS.
module cgf_regen_link (
    clk,
    rst_n,
    core_rx_valid,
    core_info_valid,
    core_info_sof,
    core_info_index,
    core_info_blk,
    core_info_rs,
    buf_out_valid,
    buf_out_data,
    buf_out_user,
    rgn_tx_req,
    rgn_s_tvalid,
    rgn_s_tdata,
    rgn_s_tuser,
    rgn_mfas,
    rgn_rs
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RGN_D_LINK = 2;
  localparam integer RGN_BLK_W = 5;
  localparam integer RGN_USER_W = 3;
  localparam integer RGN_TAG_DEPTH = 32;
  localparam integer RGN_TAG_AW = 5;
  localparam integer RGN_TAG_W = CGF_FWW + 1;
  localparam integer RGN_FRAME_W = 3;

  // Readout sideband bits
  localparam integer RGN_USER_SOF = 0;
  localparam integer RGN_USER_OOF = 2;

  input wire clk;
  input wire rst_n;
  input wire core_rx_valid;
  input wire core_info_valid;
  input wire core_info_sof;
  input wire [CGF_IWW-1:0] core_info_index;
  input wire [RGN_BLK_W-1:0] core_info_blk;
  input wire core_info_rs;
  input wire buf_out_valid;
  input wire [CGF_WORD-1:0] buf_out_data;
  // The framer has no use for the uncorrected flag
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RGN_USER_W-1:0] buf_out_user;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rgn_tx_req;
  output reg rgn_s_tvalid;
  output reg [CGF_WORD-1:0] rgn_s_tdata;
  output reg [0:0] rgn_s_tuser;
  output reg [CGF_FWW-1:0] rgn_mfas;
  output reg rgn_rs;

  // Transmit request
  cgf_buf_pace #(
      .DELAY(CGF_D_RX + RGN_D_LINK)
  ) u_pace (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_pace_first(core_rx_valid),
      .buf_pace_go_q (rgn_tx_req)
  );

  // Frame of the block from the index of a frame start (0, 239, 478 and so on)
  function automatic [RGN_FRAME_W-1:0] rgn_frame_of;
    input [CGF_IWW-1:0] index;
    integer k;
    /* verilator lint_off UNUSEDSIGNAL */
    integer first;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rgn_frame_of = {RGN_FRAME_W{1'b0}};
      for (k = 1; k < CGF_BLK_FRAMES; k = k + 1) begin
        first = k * CGF_FRAME_INFO_WORDS;
        if (index >= first[CGF_IWW-1:0]) rgn_frame_of = rgn_frame_of + 1'b1;
      end
    end
  endfunction

  // Frame start queue. Every frame start completed by the aligner is read out once, in order,
  // and fewer than 24 frames fit in D_RX, so 32 entries never fill.
  reg [RGN_TAG_W-1:0] rgn_tag_q[0:RGN_TAG_DEPTH-1];
  reg [RGN_TAG_AW-1:0] rgn_tag_wr_q;
  reg [RGN_TAG_AW-1:0] rgn_tag_rd_q;
  wire rgn_tag_push;
  wire rgn_tag_pop;
  wire [RGN_TAG_W-1:0] rgn_tag_in;

  assign rgn_tag_push = core_info_valid & core_info_sof;
  assign rgn_tag_pop  = buf_out_valid & buf_out_user[RGN_USER_SOF];
  assign rgn_tag_in   = {core_info_rs, core_info_blk, rgn_frame_of(core_info_index)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgn_tag_wr_q <= {RGN_TAG_AW{1'b0}};
      rgn_tag_rd_q <= {RGN_TAG_AW{1'b0}};
    end else begin
      if (rgn_tag_push) rgn_tag_wr_q <= rgn_tag_wr_q + 1'b1;
      if (rgn_tag_pop) rgn_tag_rd_q <= rgn_tag_rd_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rgn_tag_push) rgn_tag_q[rgn_tag_wr_q] <= rgn_tag_in;
  end

  // Stage 1: readout word and its frame start tag
  reg rgn_valid_s1;
  reg [CGF_WORD-1:0] rgn_data_s1;
  reg rgn_sof_s1;
  reg rgn_oof_s1;
  reg [RGN_TAG_W-1:0] rgn_tag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rgn_valid_s1 <= 1'b0;
    else rgn_valid_s1 <= buf_out_valid;
  end

  always @(posedge clk) begin
    rgn_data_s1 <= buf_out_data;
    rgn_sof_s1  <= buf_out_user[RGN_USER_SOF];
    rgn_oof_s1  <= buf_out_user[RGN_USER_OOF];
    rgn_tag_s1  <= rgn_tag_q[rgn_tag_rd_q];
  end

  // Stage 2: ODU-AIS in place of words that arrived out of frame. Its announcement byte stays 0xFF,
  // a reserved mode that never wins a vote, even when fec_follow passes the byte on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rgn_s_tvalid <= 1'b0;
      rgn_s_tuser  <= 1'b0;
      rgn_mfas     <= {CGF_FWW{1'b0}};
      rgn_rs       <= 1'b0;
    end else begin
      rgn_s_tvalid <= rgn_valid_s1;
      rgn_s_tuser  <= rgn_valid_s1 & rgn_sof_s1;
      if (rgn_valid_s1 && rgn_sof_s1) begin
        rgn_mfas <= rgn_tag_s1[CGF_FWW-1:0];
        rgn_rs   <= rgn_tag_s1[CGF_FWW];
      end
    end
  end

  always @(posedge clk) begin
    rgn_s_tdata <= rgn_oof_s1 ? {CGF_WORD{1'b1}} : rgn_data_s1;
  end

endmodule
