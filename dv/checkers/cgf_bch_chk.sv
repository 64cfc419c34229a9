// Assertions for cgf_bch, bound to every instance
module cgf_bch_chk (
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

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  input logic clk;
  input logic rst_n;
  input logic bch_in_valid;
  input logic [CGF_NSOLV*CGF_SW-1:0] bch_in_syn;
  input logic [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  input logic bch_out_valid;
  input logic [CGF_NSOLV-1:0] bch_out_fail;
  input logic [CGF_NSOLV*2-1:0] bch_out_nerr;
  input logic [CGF_NSOLV*3*CGF_M-1:0] bch_out_deg;

  // Inputs delayed by the solver latency
  logic [CGF_BCH_LAT-1:0] chk_valid_q;
  logic [CGF_NSOLV*CGF_SW-1:0] chk_syn_q[CGF_BCH_LAT];
  logic [CGF_NSOLV*CGF_M-1:0] chk_len_q[CGF_BCH_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_valid_q <= '0;
    else chk_valid_q <= {chk_valid_q[CGF_BCH_LAT-2:0], bch_in_valid};
  end

  always_ff @(posedge clk) begin
    chk_syn_q[0] <= bch_in_syn;
    chk_len_q[0] <= bch_in_len;
    for (int i = 1; i < CGF_BCH_LAT; i++) begin
      chk_syn_q[i] <= chk_syn_q[i-1];
      chk_len_q[i] <= chk_len_q[i-1];
    end
  end

  function automatic logic [CGF_SW-1:0] chk_syn_of(int d);
    return {
      cgf_gf_exp_tab(CGF_M'((5 * d) % CGF_Q)),
      cgf_gf_exp_tab(CGF_M'((3 * d) % CGF_Q)),
      cgf_gf_exp_tab(CGF_M'(d % CGF_Q))
    };
  endfunction

  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) bch_out_valid == chk_valid_q[CGF_BCH_LAT-1])
  else $error("cgf_bch: bch_out_valid is not bch_in_valid delayed by %0d", CGF_BCH_LAT);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bch_out_valid, bch_out_fail, bch_out_nerr, bch_out_deg}
  ))
  else $error("cgf_bch: unknown output");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bch_out_valid |-> bch_out_fail == '0 && bch_out_nerr == '0 && bch_out_deg == '0)
  else $error("cgf_bch: outputs not zero while bch_out_valid is low");

  for (genvar lane = 0; lane < CGF_NSOLV; lane++) begin : g_lane
    wire fail = bch_out_fail[lane];
    wire [1:0] nerr = bch_out_nerr[lane*2+:2];
    wire [CGF_M-1:0] deg0 = bch_out_deg[lane*3*CGF_M+:CGF_M];
    wire [CGF_M-1:0] deg1 = bch_out_deg[lane*3*CGF_M+CGF_M+:CGF_M];
    wire [CGF_M-1:0] deg2 = bch_out_deg[lane*3*CGF_M+2*CGF_M+:CGF_M];
    wire [CGF_SW-1:0] syn = chk_syn_q[CGF_BCH_LAT-1][lane*CGF_SW+:CGF_SW];
    wire [CGF_M-1:0] len = chk_len_q[CGF_BCH_LAT-1][lane*CGF_M+:CGF_M];

    // Syndrome of the reported pattern
    wire [CGF_SW-1:0] found = (nerr > 0 ? chk_syn_of(
        int'(deg0)
    ) : '0) ^ (nerr > 1 ? chk_syn_of(
        int'(deg1)
    ) : '0) ^ (nerr > 2 ? chk_syn_of(
        int'(deg2)
    ) : '0);

    a_fail_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid && fail |-> nerr == 2'd0 && {deg2, deg1, deg0} == '0)
    else $error("cgf_bch lane %0d: failing lane reports errors", lane);

    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid |-> (nerr > 0 || deg0 == '0) && (nerr > 1 || deg1 == '0) &&
            (nerr > 2 || deg2 == '0))
    else $error("cgf_bch lane %0d: degree beyond nerr is not zero", lane);

    a_increasing :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid && !fail |-> (nerr < 2 || deg0 < deg1) && (nerr < 3 || deg1 < deg2))
    else $error("cgf_bch lane %0d: degrees not strictly increasing", lane);

    a_in_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid && !fail |-> (nerr < 1 || deg0 <= len) && (nerr < 2 || deg1 <= len) &&
            (nerr < 3 || deg2 <= len))
    else $error("cgf_bch lane %0d: degree above the component length", lane);

    // A success must explain the whole syndrome, so the owning syndrome clears after the flips
    a_explains_syndrome :
    assert property (@(posedge clk) disable iff (!rst_n) bch_out_valid && !fail |-> found == syn)
    else $error("cgf_bch lane %0d: reported pattern does not give the syndrome", lane);

    a_zero_succeeds :
    assert property (@(posedge clk) disable iff (!rst_n) bch_out_valid && syn == '0 |-> !fail)
    else $error("cgf_bch lane %0d: zero syndrome failed", lane);
  end

endmodule

bind cgf_bch cgf_bch_chk u_cgf_bch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bch_in_valid (bch_in_valid),
    .bch_in_syn   (bch_in_syn),
    .bch_in_len   (bch_in_len),
    .bch_out_valid(bch_out_valid),
    .bch_out_fail (bch_out_fail),
    .bch_out_nerr (bch_out_nerr),
    .bch_out_deg  (bch_out_deg)
);
