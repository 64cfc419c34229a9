// Formal harness for one cgf_bch_solver lane at GF(2^5)
module cgf_bch_fv (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_free,
    input logic [14:0] in_free_syn,
    input logic [1:0] in_weight,
    input logic [4:0] in_pos0,
    input logic [4:0] in_pos1,
    input logic [4:0] in_pos2,
    input logic [4:0] in_len
);

  localparam int LAT = 8;
  localparam logic [5:0] POLY = 6'b100101;

  // Field arithmetic of our own, shift and add with x^5+x^2+1
  function automatic logic [4:0] fv_mul(input logic [4:0] a, input logic [4:0] b);
    logic [8:0] p;
    p = '0;
    for (int i = 0; i < 5; i++) if (b[i]) p = p ^ (9'(a) << i);
    for (int i = 8; i >= 5; i--) if (p[i]) p = p ^ (9'(POLY) << (i - 5));
    return p[4:0];
  endfunction

  function automatic logic [4:0] fv_alpha(input logic [4:0] e);
    logic [4:0] r;
    logic [4:0] sq;
    r  = 5'd1;
    sq = 5'd2;
    for (int i = 0; i < 5; i++) begin
      if (e[i]) r = fv_mul(r, sq);
      sq = fv_mul(sq, sq);
    end
    return r;
  endfunction

  // x^30 is the inverse of a nonzero x
  function automatic logic [4:0] fv_inv(input logic [4:0] x);
    logic [4:0] r;
    logic [4:0] sq;
    r  = 5'd1;
    sq = fv_mul(x, x);
    for (int i = 1; i < 5; i++) begin
      r  = fv_mul(r, sq);
      sq = fv_mul(sq, sq);
    end
    return r;
  endfunction

  // {S5, S3, S1} of one error at degree d
  function automatic logic [14:0] fv_syn(input logic [4:0] d);
    logic [4:0] x;
    logic [4:0] x2;
    x  = fv_alpha(d);
    x2 = fv_mul(x, x);
    return {fv_mul(fv_mul(x2, x2), x), fv_mul(x2, x), x};
  endfunction

  // Syndromes of single errors and inverses, tabulated at elaboration from the functions above
  function automatic logic [31:0][14:0] fv_syn_table();
    for (int d = 0; d < 32; d++) fv_syn_table[d] = fv_syn(5'(d));
  endfunction

  function automatic logic [31:0][4:0] fv_inv_table();
    for (int x = 0; x < 32; x++) fv_inv_table[x] = fv_inv(5'(x));
  endfunction

  localparam logic [31:0][14:0] SYN_TABLE = fv_syn_table();
  localparam logic [31:0][4:0] INV_TABLE = fv_inv_table();

  // Locator degree by Peterson's method, 4 when no locator of degree 3 or less fits
  function automatic logic [2:0] fv_locator_degree(input logic [14:0] s);
    logic [4:0] s1;
    logic [4:0] s3;
    logic [4:0] s5;
    logic [4:0] s1sq;
    logic [4:0] d;
    logic [4:0] sigma2;
    logic [4:0] sigma3;
    s1   = s[4:0];
    s3   = s[9:5];
    s5   = s[14:10];
    s1sq = fv_mul(s1, s1);
    d    = fv_mul(s1sq, s1) ^ s3;
    if (s == '0) return 3'd0;
    if (d == '0) return (s1 != '0 && s5 == fv_mul(fv_mul(s1sq, s1sq), s1)) ? 3'd1 : 3'd4;
    sigma2 = fv_mul(fv_mul(s1sq, s3) ^ s5, INV_TABLE[d]);
    sigma3 = d ^ fv_mul(s1, sigma2);
    return sigma3 != '0 ? 3'd3 : 3'd2;
  endfunction

  // Input pattern
  // Up to three distinct degrees at or below the length. The free task takes any syndrome word.
`ifdef FV_FREE
  always_comb assume (in_free);
`endif
`ifdef FV_LOCATE
  always_comb assume (!in_free);
`endif

  wire [4:0] pos_max = in_len > 5'd30 ? 5'd30 : in_len;

  // Degrees in increasing order, which loses nothing because the syndrome is symmetric
  always_comb begin
    if (in_weight > 2'd0) assume (in_pos0 <= pos_max);
    if (in_weight > 2'd1) assume (in_pos1 <= pos_max && in_pos0 < in_pos1);
    if (in_weight > 2'd2) assume (in_pos2 <= pos_max && in_pos1 < in_pos2);
  end

  wire [14:0] pattern_syn = (in_weight > 2'd0 ? SYN_TABLE[in_pos0] : 15'd0) ^
      (in_weight > 2'd1 ? SYN_TABLE[in_pos1] : 15'd0) ^ (in_weight > 2'd2 ? SYN_TABLE[in_pos2] : 15'd0);
  wire [14:0] syn = in_free ? in_free_syn : pattern_syn;

  wire [14:0] expect_deg = {
    in_weight > 2'd2 ? in_pos2 : 5'd0,
    in_weight > 2'd1 ? in_pos1 : 5'd0,
    in_weight > 2'd0 ? in_pos0 : 5'd0
  };

  // Solver lane
  wire sol_out_valid;
  wire sol_out_fail;
  wire [1:0] sol_out_nerr;
  wire [14:0] sol_out_deg;

  cgf_bch_solver u_solver (
      .clk          (clk),
      .rst_n        (rst_n),
      .sol_in_valid (in_valid),
      .sol_in_syn   (syn),
      .sol_in_len   (in_len),
      .sol_out_valid(sol_out_valid),
      .sol_out_fail (sol_out_fail),
      .sol_out_nerr (sol_out_nerr),
      .sol_out_deg  (sol_out_deg)
  );

  // Reset in the first cycle
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb if (init) assume (!rst_n);

  // Inputs delayed by the solver latency
  logic [LAT-1:0] valid_q;
  logic [LAT-1:0][37:0] info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LAT-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    info_q <= {info_q[LAT-2:0], {in_free, in_weight, expect_deg, in_len, syn}};
  end

  wire was_free = info_q[LAT-1][37];
  wire [1:0] was_weight = info_q[LAT-1][36:35];
  wire [14:0] was_deg = info_q[LAT-1][34:20];
  wire [4:0] was_len = info_q[LAT-1][19:15];
  wire [14:0] was_syn = info_q[LAT-1][14:0];

  // Result as seen from the outside
  wire [4:0] deg0 = sol_out_deg[4:0];
  wire [4:0] deg1 = sol_out_deg[9:5];
  wire [4:0] deg2 = sol_out_deg[14:10];
  wire [14:0] found_syn = (sol_out_nerr > 2'd0 ? SYN_TABLE[deg0] : 15'd0) ^
      (sol_out_nerr > 2'd1 ? SYN_TABLE[deg1] : 15'd0) ^ (sol_out_nerr > 2'd2 ? SYN_TABLE[deg2] : 15'd0);

  // Checked in the cycle of the result, so that the last step of a bounded run counts
  always_comb begin
    if (rst_n && !init) begin
`ifdef FV_CONTROL
      a_valid_delay : assert (sol_out_valid == valid_q[LAT-1]);

`endif
`ifdef FV_LOCATE
      // Every pattern of weight 3 or less within the length is found exactly
      a_located :
      assert (!(sol_out_valid && !was_free) ||
                          (!sol_out_fail && sol_out_nerr == was_weight && sol_out_deg == was_deg));

`endif
`ifdef FV_CONTROL
      // No result outside the length, and every result explains the syndrome
      a_in_length :
      assert (!(sol_out_valid && !sol_out_fail) ||
                            ((sol_out_nerr < 2'd1 || deg0 <= was_len) &&
                             (sol_out_nerr < 2'd2 || deg1 <= was_len) &&
                             (sol_out_nerr < 2'd3 || deg2 <= was_len)));
      a_increasing :
      assert (!(sol_out_valid && !sol_out_fail) ||
                             ((sol_out_nerr < 2'd2 || deg0 < deg1) &&
                              (sol_out_nerr < 2'd3 || deg1 < deg2) &&
                              (sol_out_nerr < 2'd1 || deg0 <= 5'd30) &&
                              (sol_out_nerr < 2'd2 || deg1 <= 5'd30) &&
                              (sol_out_nerr < 2'd3 || deg2 <= 5'd30)));
`endif
`ifdef FV_FREE
      a_explains : assert (!(sol_out_valid && !sol_out_fail) || found_syn == was_syn);
      a_degree :
      assert (!(sol_out_valid && !sol_out_fail) || {1'b0, sol_out_nerr} == fv_locator_degree(
          was_syn
      ));
`endif
`ifdef FV_CONTROL
      a_unused_zero :
      assert (!sol_out_valid ||
                              ((sol_out_nerr > 2'd0 || deg0 == '0) &&
                               (sol_out_nerr > 2'd1 || deg1 == '0) &&
                               (sol_out_nerr > 2'd2 || deg2 == '0)));
      a_fail_empty :
      assert (!(sol_out_valid && sol_out_fail) || (sol_out_nerr == '0 && sol_out_deg == '0));
      a_idle_zero :
      assert (sol_out_valid || (!sol_out_fail && sol_out_nerr == '0 && sol_out_deg == '0));
`endif
    end
  end

endmodule
