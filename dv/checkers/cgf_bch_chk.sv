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

  // Locator degree by Peterson's method, 4 when no locator of degree 3 or less fits
  function automatic int chk_locator_degree(logic [CGF_SW-1:0] s);
    logic [CGF_M-1:0] s1, s3, s5, s1sq, d, sigma2, sigma3;
    s1 = s[CGF_S1_LSB+:CGF_M];
    s3 = s[CGF_S3_LSB+:CGF_M];
    s5 = s[CGF_S5_LSB+:CGF_M];
    s1sq = cgf_gf_mul(s1, s1);
    d = cgf_gf_mul(s1sq, s1) ^ s3;
    if (s == '0) return 0;
    if (d == '0) return (s1 != '0 && s5 == cgf_gf_mul(cgf_gf_mul(s1sq, s1sq), s1)) ? 1 : 4;
    sigma2 = cgf_gf_mul(cgf_gf_mul(s1sq, s3) ^ s5, cgf_gf_inv_tab(d));
    sigma3 = d ^ cgf_gf_mul(s1, sigma2);
    return sigma3 != '0 ? 3 : 2;
  endfunction

`ifdef CGF_SMALL
  // Every pattern of weight 3 or less, by syndrome. The code corrects three errors, so no two
  // of them share a syndrome. Weight 7 marks a syndrome that no such pattern has.
  logic [2:0] chk_weight[2**CGF_SW];
  logic [3*CGF_M-1:0] chk_pattern[2**CGF_SW];

  initial begin
    for (int i = 0; i < 2 ** CGF_SW; i++) chk_weight[i] = 3'd7;
    chk_weight[0] = 3'd0;
    chk_pattern[0] = '0;
    for (int d0 = 0; d0 < CGF_Q; d0++) begin
      chk_weight[chk_syn_of(d0)] = 3'd1;
      chk_pattern[chk_syn_of(d0)] = {{2 * CGF_M{1'b0}}, CGF_M'(d0)};
      for (int d1 = d0 + 1; d1 < CGF_Q; d1++) begin
        chk_weight[chk_syn_of(d0)^chk_syn_of(d1)] = 3'd2;
        chk_pattern[chk_syn_of(d0)^chk_syn_of(d1)] = {{CGF_M{1'b0}}, CGF_M'(d1), CGF_M'(d0)};
        for (int d2 = d1 + 1; d2 < CGF_Q; d2++) begin
          chk_weight[chk_syn_of(d0)^chk_syn_of(d1)^chk_syn_of(d2)] = 3'd3;
          chk_pattern[chk_syn_of(d0)^chk_syn_of(d1)^chk_syn_of(d2)] = {
            CGF_M'(d2), CGF_M'(d1), CGF_M'(d0)
          };
        end
      end
    end
  end
`endif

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

    // The number of errors is the locator degree
    a_degree :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid && !fail |-> int'(nerr) == chk_locator_degree(syn))
    else $error("cgf_bch lane %0d: %0d errors for a locator of degree %0d", lane, nerr,
                chk_locator_degree(syn));

`ifdef CGF_SMALL
    // Every pattern of weight 3 or less within the length is located exactly
    wire [2:0] known_weight = chk_weight[syn];
    wire [3*CGF_M-1:0] known_pattern = chk_pattern[syn];
    wire [CGF_M-1:0] known_top = known_weight == 3'd3 ? known_pattern[2*CGF_M+:CGF_M] :
        known_weight == 3'd2 ? known_pattern[CGF_M+:CGF_M] : known_pattern[0+:CGF_M];

    a_located :
    assert property (@(posedge clk) disable iff (!rst_n)
        bch_out_valid && known_weight != 3'd7 && known_top <= len |->
            !fail && nerr == known_weight[1:0] && {deg2, deg1, deg0} == known_pattern)
    else $error("cgf_bch lane %0d: pattern of weight %0d not located", lane, known_weight);
`endif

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
