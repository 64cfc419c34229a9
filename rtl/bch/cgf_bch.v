// Solver bank: CGF_NSOLV lanes that move together
module cgf_bch (
    clk,
    rst_n,
    bch_in_valid,
    bch_in_syn,
    bch_in_len,
    bch_out_valid,
    bch_out_fail,
    bch_out_nerr,
    bch_out_deg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire bch_in_valid;
  input wire [CGF_NSOLV*CGF_SW-1:0] bch_in_syn;
  input wire [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  output wire bch_out_valid;
  output wire [CGF_NSOLV-1:0] bch_out_fail;
  output wire [CGF_NSOLV*2-1:0] bch_out_nerr;
  output wire [CGF_NSOLV*3*CGF_M-1:0] bch_out_deg;

  // Every lane carries the same valid chain, and synthesis merges the copies. Lane 0 drives the
  // output valid.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CGF_NSOLV-1:0] bch_lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < CGF_NSOLV; lane = lane + 1) begin : g_lane
      cgf_bch_solver u_solver (
          .clk          (clk),
          .rst_n        (rst_n),
          .sol_in_valid (bch_in_valid),
          .sol_in_syn   (bch_in_syn[lane*CGF_SW+:CGF_SW]),
          .sol_in_len   (bch_in_len[lane*CGF_M+:CGF_M]),
          .sol_out_valid(bch_lane_valid[lane]),
          .sol_out_fail (bch_out_fail[lane]),
          .sol_out_nerr (bch_out_nerr[lane*2+:2]),
          .sol_out_deg  (bch_out_deg[lane*3*CGF_M+:3*CGF_M])
      );
    end
  endgenerate

  assign bch_out_valid = bch_lane_valid[0];

endmodule
