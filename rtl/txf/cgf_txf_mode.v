// Transmit FEC mode. A committed change waits for the next block start, which announces it with
// the full lead, and every later block start counts the distance down by one. The block after
// distance 1 is the switch block, and from it on the frames announce the active mode with 63.
module cgf_txf_mode (
    clk,
    rst_n,
    mode_rst_n,
    mode_blk_start,
    cfg_fec_mode,
    cfg_fec_lead,
    cfg_fec_commit,
    mode_ann,
    mode_rs_q,
    mode_prev_sf_q,
    sts_fec_mode_tx,
    sts_fec_pending
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DIST_W = CGF_ANN_DIST_W;
  localparam [DIST_W-1:0] LEAD_MIN = CGF_LEAD_MIN[DIST_W-1:0];
  localparam [DIST_W-1:0] DIST_NONE = {DIST_W{1'b1}};
  localparam [DIST_W-1:0] DIST_LAST = 6'd1;

  input wire clk;
  input wire rst_n;
  input wire mode_rst_n;
  input wire mode_blk_start;
  input wire cfg_fec_mode;
  input wire [DIST_W-1:0] cfg_fec_lead;
  input wire cfg_fec_commit;
  output wire [7:0] mode_ann;
  output reg mode_rs_q;
  output reg mode_prev_sf_q;
  output wire sts_fec_mode_tx;
  output wire sts_fec_pending;

  // Request taken from a commit
  reg mode_req_q;
  reg mode_req_rs_q;
  reg [DIST_W-1:0] mode_req_lead_q;
  reg mode_pend_q;
  reg mode_pend_rs_q;
  reg [DIST_W-1:0] mode_dist_q;
  reg mode_had_blk_q;

  wire lead_ok = cfg_fec_lead >= LEAD_MIN && cfg_fec_lead != DIST_NONE;
  wire accept = cfg_fec_commit && !mode_req_q && !mode_pend_q && lead_ok;

  // Block start: take the request, count down or switch
  wire take = mode_blk_start && mode_req_q;
  wire switch_now = mode_blk_start && mode_pend_q && mode_dist_q == DIST_LAST;
  wire pend_d = take || (mode_pend_q && !switch_now);
  wire pend_rs_d = take ? mode_req_rs_q : mode_pend_rs_q;
  wire [DIST_W-1:0] dist_d = take ? mode_req_lead_q :
                              (mode_blk_start && mode_pend_q) ? mode_dist_q - 1'b1 : mode_dist_q;
  wire rs_d = switch_now ? mode_pend_rs_q : mode_rs_q;

  // The byte of the frame whose word 0 is requested now, so a block start shows its new state
  assign mode_ann = pend_d ? {1'b0, pend_rs_d, dist_d} : {1'b0, rs_d, DIST_NONE};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_req_q      <= 1'b0;
      mode_req_rs_q   <= 1'b0;
      mode_req_lead_q <= DIST_NONE;
      mode_pend_q     <= 1'b0;
      mode_pend_rs_q  <= 1'b0;
      mode_dist_q     <= DIST_NONE;
      mode_had_blk_q  <= 1'b0;
      mode_prev_sf_q  <= 1'b0;
    end else begin
      if (accept) begin
        mode_req_q      <= 1'b1;
        mode_req_rs_q   <= cfg_fec_mode;
        mode_req_lead_q <= cfg_fec_lead;
      end else if (take) begin
        mode_req_q <= 1'b0;
      end

      if (mode_blk_start) begin
        mode_pend_q    <= pend_d;
        mode_pend_rs_q <= pend_rs_d;
        mode_dist_q    <= dist_d;
        mode_had_blk_q <= 1'b1;
        mode_prev_sf_q <= mode_had_blk_q && !mode_rs_q;
      end
    end
  end

  // Active mode, kept through a datapath reset alone
  always @(posedge clk or negedge mode_rst_n) begin
    if (!mode_rst_n) mode_rs_q <= 1'b0;
    else if (switch_now) mode_rs_q <= mode_pend_rs_q;
  end

  assign sts_fec_mode_tx = mode_rs_q;
  assign sts_fec_pending = mode_req_q || mode_pend_q;

endmodule
