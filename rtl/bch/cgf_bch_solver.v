// One t=3 BCH solver lane, taking a syndrome word every cycle and answering eight cycles later.
// We solve the locator in closed form instead of searching for roots. With D = S1^3+S3 and
// P = S1^5+S5 the shifted cubic is Y^3 + aY + D with a = P/D, which the cubic root table solves
// after scaling to Z^3+Z+c (or the cube root table when P is zero), and a locator with sigma3 = 0
// goes to the quadratic table instead. The lane fails unless it finds as many distinct roots as
// the locator degree, all at or below the lane's length.
module cgf_bch_solver (
    clk,
    rst_n,
    sol_in_valid,
    sol_in_syn,
    sol_in_len,
    sol_out_valid,
    sol_out_fail,
    sol_out_nerr,
    sol_out_deg
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_gf.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire sol_in_valid;
  input wire [CGF_SW-1:0] sol_in_syn;
  input wire [CGF_M-1:0] sol_in_len;
  output reg sol_out_valid;
  output reg sol_out_fail;
  output reg [1:0] sol_out_nerr;
  output reg [3*CGF_M-1:0] sol_out_deg;

  // Solution classes
  localparam [2:0] BCH_CASE_FAIL = 3'd0;
  localparam [2:0] BCH_CASE_ZERO = 3'd1;
  localparam [2:0] BCH_CASE_ONE = 3'd2;
  localparam [2:0] BCH_CASE_QUAD = 3'd3;
  localparam [2:0] BCH_CASE_CBRT = 3'd4;
  localparam [2:0] BCH_CASE_CUBIC = 3'd5;

  // Y^3 = D has three roots only when 3 divides the group order (GF(2^10), not GF(2^5))
  localparam BCH_CBRT_SPLIT = (CGF_Q % 3) == 0;
  localparam [CGF_M-1:0] BCH_UNITY1 = cgf_gf_alpha(CGF_Q / 3);
  localparam [CGF_M-1:0] BCH_UNITY2 = cgf_gf_alpha(2 * (CGF_Q / 3));

  // GF(2)-linear maps
  function automatic [CGF_M*CGF_M-1:0] bch_basis;
    input integer step;
    integer i;
    begin
      for (i = 0; i < CGF_M; i = i + 1) bch_basis[i*CGF_M+:CGF_M] = cgf_gf_alpha(step * i);
    end
  endfunction

  function automatic [CGF_M-1:0] bch_linear;
    input [CGF_M*CGF_M-1:0] basis;
    input [CGF_M-1:0] x;
    integer i;
    begin
      bch_linear = {CGF_M{1'b0}};
      for (i = 0; i < CGF_M; i = i + 1) if (x[i]) bch_linear = bch_linear ^ basis[i*CGF_M+:CGF_M];
    end
  endfunction

  // Entry of the given rank among three keys
  function automatic [CGF_M-1:0] bch_pick;
    input [1:0] rank;
    input [1:0] rank0;
    input [1:0] rank1;
    input [1:0] rank2;
    input [CGF_M-1:0] key0;
    input [CGF_M-1:0] key1;
    input [CGF_M-1:0] key2;
    begin
      bch_pick = ({CGF_M{rank0 == rank}} & key0) | ({CGF_M{rank1 == rank}} & key1) |
          ({CGF_M{rank2 == rank}} & key2);
    end
  endfunction

  localparam [CGF_M*CGF_M-1:0] BCH_SQUARE = bch_basis(2);
  localparam [CGF_M*CGF_M-1:0] BCH_FOURTH = bch_basis(4);

  // The square root is x^(2^(m-1)), so it is a fixed XOR network rather than a table lookup.
  localparam [CGF_M*CGF_M-1:0] BCH_SQRT = bch_basis(1 << (CGF_M - 1));

  // Valid chain
  reg bch_valid_s1;
  reg bch_valid_s2;
  reg bch_valid_s3;
  reg bch_valid_s4;
  reg bch_valid_s5;
  reg bch_valid_s6;
  reg bch_valid_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bch_valid_s1 <= 1'b0;
      bch_valid_s2 <= 1'b0;
      bch_valid_s3 <= 1'b0;
      bch_valid_s4 <= 1'b0;
      bch_valid_s5 <= 1'b0;
      bch_valid_s6 <= 1'b0;
      bch_valid_s7 <= 1'b0;
    end else begin
      bch_valid_s1 <= sol_in_valid;
      bch_valid_s2 <= bch_valid_s1;
      bch_valid_s3 <= bch_valid_s2;
      bch_valid_s4 <= bch_valid_s3;
      bch_valid_s5 <= bch_valid_s4;
      bch_valid_s6 <= bch_valid_s5;
      bch_valid_s7 <= bch_valid_s6;
    end
  end

  // Stage 1: D, P and N = S1^2 S3 + S5
  wire [CGF_M-1:0] bch_s1_s0 = sol_in_syn[CGF_S1_LSB+:CGF_M];
  wire [CGF_M-1:0] bch_s3_s0 = sol_in_syn[CGF_S3_LSB+:CGF_M];
  wire [CGF_M-1:0] bch_s5_s0 = sol_in_syn[CGF_S5_LSB+:CGF_M];
  wire [CGF_M-1:0] bch_s1sq_s0 = bch_linear(BCH_SQUARE, bch_s1_s0);
  wire [CGF_M-1:0] bch_s1p4_s0 = bch_linear(BCH_FOURTH, bch_s1_s0);
  wire [CGF_M-1:0] bch_cube_s0 = cgf_gf_mul(bch_s1sq_s0, bch_s1_s0);

  reg [CGF_M-1:0] bch_s1_s1;
  reg [CGF_M-1:0] bch_cube_s1;
  reg [CGF_M-1:0] bch_d_s1;
  reg [CGF_M-1:0] bch_p_s1;
  reg [CGF_M-1:0] bch_n_s1;
  reg bch_zero_s1;
  reg [CGF_M-1:0] bch_len_s1;

  always @(posedge clk) begin
    bch_s1_s1 <= bch_s1_s0;
    bch_cube_s1 <= bch_cube_s0;
    bch_d_s1 <= bch_cube_s0 ^ bch_s3_s0;
    bch_p_s1 <= cgf_gf_mul(bch_s1p4_s0, bch_s1_s0) ^ bch_s5_s0;
    bch_n_s1 <= cgf_gf_mul(bch_s1sq_s0, bch_s3_s0) ^ bch_s5_s0;
    bch_zero_s1 <= ~|sol_in_syn;
    bch_len_s1 <= sol_in_len;
  end

  // Stage 2: inverses, cube root of D, sigma3 test
  reg [CGF_M-1:0] bch_s1_s2;
  reg [CGF_M-1:0] bch_d_s2;
  reg [CGF_M-1:0] bch_p_s2;
  reg [CGF_M-1:0] bch_inv_d_s2;
  reg [CGF_M-1:0] bch_inv_p_s2;
  reg [CGF_M-1:0] bch_inv_cube_s2;
  reg bch_cbrt_ok_s2;
  reg [CGF_M-1:0] bch_cbrt_s2;
  reg bch_sigma3_zero_s2;
  reg bch_zero_s2;
  reg [CGF_M-1:0] bch_len_s2;

  always @(posedge clk) begin
    bch_s1_s2 <= bch_s1_s1;
    bch_d_s2 <= bch_d_s1;
    bch_p_s2 <= bch_p_s1;
    bch_inv_d_s2 <= cgf_gf_inv_tab(bch_d_s1);
    bch_inv_p_s2 <= cgf_gf_inv_tab(bch_p_s1);
    bch_inv_cube_s2 <= cgf_gf_inv_tab(bch_cube_s1);
    {bch_cbrt_ok_s2, bch_cbrt_s2} <= cgf_gf_cbrt_tab(bch_d_s1);

    // sigma3 = D + S1 N / D vanishes exactly when D^2 = S1 N, as long as D is nonzero
    bch_sigma3_zero_s2 <= bch_linear(BCH_SQUARE, bch_d_s1) == cgf_gf_mul(bch_s1_s1, bch_n_s1);

    bch_zero_s2 <= bch_zero_s1;
    bch_len_s2 <= bch_len_s1;
  end

  // Stage 3: classify, a and 1/a with their square roots, d = D / S1^3
  reg [2:0] bch_case_s2;

  always @* begin
    if (bch_zero_s2) bch_case_s2 = BCH_CASE_ZERO;
    else if (~|bch_d_s2) bch_case_s2 = (|bch_s1_s2 && ~|bch_p_s2) ? BCH_CASE_ONE : BCH_CASE_FAIL;
    else if (bch_sigma3_zero_s2) bch_case_s2 = BCH_CASE_QUAD;
    else if (~|bch_p_s2)
      bch_case_s2 = (BCH_CBRT_SPLIT && bch_cbrt_ok_s2) ? BCH_CASE_CBRT : BCH_CASE_FAIL;
    else bch_case_s2 = BCH_CASE_CUBIC;
  end

  wire [CGF_M-1:0] bch_a_s2 = cgf_gf_mul(bch_p_s2, bch_inv_d_s2);
  wire [CGF_M-1:0] bch_inv_a_s2 = cgf_gf_mul(bch_d_s2, bch_inv_p_s2);

  reg [CGF_M-1:0] bch_s1_s3;
  reg [2:0] bch_case_s3;
  reg [CGF_M-1:0] bch_d_over_a_s3;
  reg [CGF_M-1:0] bch_root_inv_a_s3;
  reg [CGF_M-1:0] bch_root_a_s3;
  reg [CGF_M-1:0] bch_quad_d_s3;
  reg [CGF_M-1:0] bch_cbrt_x0_s3;
  reg [CGF_M-1:0] bch_cbrt_x1_s3;
  reg [CGF_M-1:0] bch_cbrt_x2_s3;
  reg [CGF_M-1:0] bch_len_s3;

  always @(posedge clk) begin
    bch_s1_s3 <= bch_s1_s2;
    bch_case_s3 <= bch_case_s2;
    bch_d_over_a_s3 <= cgf_gf_mul(bch_linear(BCH_SQUARE, bch_d_s2), bch_inv_p_s2);
    bch_root_inv_a_s3 <= bch_linear(BCH_SQRT, bch_inv_a_s2);
    bch_root_a_s3 <= bch_linear(BCH_SQRT, bch_a_s2);

    // With sigma3 = 0 we have sigma2 = D/S1, so d = sigma2/S1^2 = D/S1^3
    bch_quad_d_s3 <= cgf_gf_mul(bch_d_s2, bch_inv_cube_s2);

    // Cube roots of D times 1, w and w^2, shifted back by sigma1
    bch_cbrt_x0_s3 <= bch_cbrt_s2 ^ bch_s1_s2;
    bch_cbrt_x1_s3 <= cgf_gf_mul(bch_cbrt_s2, BCH_UNITY1) ^ bch_s1_s2;
    bch_cbrt_x2_s3 <= cgf_gf_mul(bch_cbrt_s2, BCH_UNITY2) ^ bch_s1_s2;

    bch_len_s3 <= bch_len_s2;
  end

  // Stage 4: c = D / a^(3/2) = (D^2/P) sqrt(D/P), quadratic table
  reg [CGF_M-1:0] bch_s1_s4;
  reg [2:0] bch_case_s4;
  reg [CGF_M-1:0] bch_c_s4;
  reg [CGF_M-1:0] bch_root_a_s4;
  reg bch_quad_ok_s4;
  reg [CGF_M-1:0] bch_w0_s4;
  reg [CGF_M-1:0] bch_cbrt_x0_s4;
  reg [CGF_M-1:0] bch_cbrt_x1_s4;
  reg [CGF_M-1:0] bch_cbrt_x2_s4;
  reg [CGF_M-1:0] bch_len_s4;

  always @(posedge clk) begin
    bch_s1_s4 <= bch_s1_s3;
    bch_case_s4 <= bch_case_s3;
    bch_c_s4 <= cgf_gf_mul(bch_d_over_a_s3, bch_root_inv_a_s3);
    bch_root_a_s4 <= bch_root_a_s3;
    {bch_quad_ok_s4, bch_w0_s4} <= cgf_gf_quad_tab(bch_quad_d_s3);
    bch_cbrt_x0_s4 <= bch_cbrt_x0_s3;
    bch_cbrt_x1_s4 <= bch_cbrt_x1_s3;
    bch_cbrt_x2_s4 <= bch_cbrt_x2_s3;
    bch_len_s4 <= bch_len_s3;
  end

  // Stage 5: cubic table, quadratic root X0 = S1 W0
  reg [CGF_M-1:0] bch_s1_s5;
  reg [2:0] bch_case_s5;
  reg [CGF_M-1:0] bch_root_a_s5;
  reg bch_cubic_ok_s5;
  reg [CGF_M-1:0] bch_z0_s5;
  reg [CGF_M-1:0] bch_z1_s5;
  reg bch_quad_ok_s5;
  reg [CGF_M-1:0] bch_quad_x0_s5;
  reg [CGF_M-1:0] bch_cbrt_x0_s5;
  reg [CGF_M-1:0] bch_cbrt_x1_s5;
  reg [CGF_M-1:0] bch_cbrt_x2_s5;
  reg [CGF_M-1:0] bch_len_s5;

  always @(posedge clk) begin
    bch_s1_s5 <= bch_s1_s4;
    bch_case_s5 <= bch_case_s4;
    bch_root_a_s5 <= bch_root_a_s4;
    {bch_cubic_ok_s5, bch_z1_s5, bch_z0_s5} <= cgf_gf_cubic_tab(bch_c_s4);
    bch_quad_ok_s5 <= bch_quad_ok_s4;
    bch_quad_x0_s5 <= cgf_gf_mul(bch_s1_s4, bch_w0_s4);
    bch_cbrt_x0_s5 <= bch_cbrt_x0_s4;
    bch_cbrt_x1_s5 <= bch_cbrt_x1_s4;
    bch_cbrt_x2_s5 <= bch_cbrt_x2_s4;
    bch_len_s5 <= bch_len_s4;
  end

  // Stage 6: X = sqrt(a) Z + S1, pick the roots of the class
  wire [CGF_M-1:0] bch_cubic_x0_s5 = cgf_gf_mul(bch_root_a_s5, bch_z0_s5) ^ bch_s1_s5;
  wire [CGF_M-1:0] bch_cubic_x1_s5 = cgf_gf_mul(bch_root_a_s5, bch_z1_s5) ^ bch_s1_s5;

  // Z2 = Z0 + Z1, so X2 = X0 + X1 + S1
  wire [CGF_M-1:0] bch_cubic_x2_s5 = bch_cubic_x0_s5 ^ bch_cubic_x1_s5 ^ bch_s1_s5;

  reg bch_ok_s5;
  reg [1:0] bch_nerr_s5;
  reg [CGF_M-1:0] bch_x0_s5;
  reg [CGF_M-1:0] bch_x1_s5;
  reg [CGF_M-1:0] bch_x2_s5;

  always @* begin
    bch_ok_s5   = 1'b0;
    bch_nerr_s5 = 2'd0;
    bch_x0_s5   = {CGF_M{1'b0}};
    bch_x1_s5   = {CGF_M{1'b0}};
    bch_x2_s5   = {CGF_M{1'b0}};
    case (bch_case_s5)
      BCH_CASE_ZERO: bch_ok_s5 = 1'b1;
      BCH_CASE_ONE: begin
        bch_ok_s5   = 1'b1;
        bch_nerr_s5 = 2'd1;
        bch_x0_s5   = bch_s1_s5;
      end
      BCH_CASE_QUAD: begin
        bch_ok_s5   = bch_quad_ok_s5;
        bch_nerr_s5 = 2'd2;
        bch_x0_s5   = bch_quad_x0_s5;
        bch_x1_s5   = bch_quad_x0_s5 ^ bch_s1_s5;
      end
      BCH_CASE_CBRT: begin
        bch_ok_s5   = 1'b1;
        bch_nerr_s5 = 2'd3;
        bch_x0_s5   = bch_cbrt_x0_s5;
        bch_x1_s5   = bch_cbrt_x1_s5;
        bch_x2_s5   = bch_cbrt_x2_s5;
      end
      BCH_CASE_CUBIC: begin
        bch_ok_s5   = bch_cubic_ok_s5;
        bch_nerr_s5 = 2'd3;
        bch_x0_s5   = bch_cubic_x0_s5;
        bch_x1_s5   = bch_cubic_x1_s5;
        bch_x2_s5   = bch_cubic_x2_s5;
      end
      default: bch_ok_s5 = 1'b0;
    endcase
  end

  reg bch_ok_s6;
  reg [1:0] bch_nerr_s6;
  reg [CGF_M-1:0] bch_x0_s6;
  reg [CGF_M-1:0] bch_x1_s6;
  reg [CGF_M-1:0] bch_x2_s6;
  reg [CGF_M-1:0] bch_len_s6;

  always @(posedge clk) begin
    bch_ok_s6   <= bch_ok_s5;
    bch_nerr_s6 <= bch_nerr_s5;
    bch_x0_s6   <= bch_x0_s5;
    bch_x1_s6   <= bch_x1_s5;
    bch_x2_s6   <= bch_x2_s5;
    bch_len_s6  <= bch_len_s5;
  end

  // Stage 7: root degrees
  reg bch_ok_s7;
  reg [1:0] bch_nerr_s7;
  reg [CGF_M-1:0] bch_deg0_s7;
  reg [CGF_M-1:0] bch_deg1_s7;
  reg [CGF_M-1:0] bch_deg2_s7;
  reg [CGF_M-1:0] bch_len_s7;

  always @(posedge clk) begin
    bch_ok_s7   <= bch_ok_s6;
    bch_nerr_s7 <= bch_nerr_s6;
    bch_deg0_s7 <= cgf_gf_log_tab(bch_x0_s6);
    bch_deg1_s7 <= cgf_gf_log_tab(bch_x1_s6);
    bch_deg2_s7 <= cgf_gf_log_tab(bch_x2_s6);
    bch_len_s7  <= bch_len_s6;
  end

  // Stage 8: length check and sort
  // Unused entries get the all-ones key, which is above every log value, so they sort last.
  wire bch_used0_s7 = bch_nerr_s7 != 2'd0;
  wire bch_used1_s7 = bch_nerr_s7 > 2'd1;
  wire bch_used2_s7 = bch_nerr_s7 > 2'd2;
  wire [CGF_M-1:0] bch_key0_s7 = bch_deg0_s7;
  wire [CGF_M-1:0] bch_key1_s7 = bch_used1_s7 ? bch_deg1_s7 : {CGF_M{1'b1}};
  wire [CGF_M-1:0] bch_key2_s7 = bch_used2_s7 ? bch_deg2_s7 : {CGF_M{1'b1}};

  wire bch_in_range_s7 = (!bch_used0_s7 || bch_deg0_s7 <= bch_len_s7) &&
      (!bch_used1_s7 || bch_deg1_s7 <= bch_len_s7) && (!bch_used2_s7 || bch_deg2_s7 <= bch_len_s7);
  wire bch_success_s7 = bch_valid_s7 && bch_ok_s7 && bch_in_range_s7;

  // Ties go to the lower index, so the ranks are always a permutation
  wire bch_after01_s7 = bch_key1_s7 < bch_key0_s7;
  wire bch_after02_s7 = bch_key2_s7 < bch_key0_s7;
  wire bch_after12_s7 = bch_key2_s7 < bch_key1_s7;
  wire [1:0] bch_rank0_s7 = {1'b0, bch_after01_s7} + {1'b0, bch_after02_s7};
  wire [1:0] bch_rank1_s7 = {1'b0, !bch_after01_s7} + {1'b0, bch_after12_s7};
  wire [1:0] bch_rank2_s7 = {1'b0, !bch_after02_s7} + {1'b0, !bch_after12_s7};

  wire [CGF_M-1:0] bch_first_s7 = bch_pick(
      2'd0, bch_rank0_s7, bch_rank1_s7, bch_rank2_s7, bch_key0_s7, bch_key1_s7, bch_key2_s7
  );
  wire [CGF_M-1:0] bch_second_s7 = bch_pick(
      2'd1, bch_rank0_s7, bch_rank1_s7, bch_rank2_s7, bch_key0_s7, bch_key1_s7, bch_key2_s7
  );
  wire [CGF_M-1:0] bch_third_s7 = bch_pick(
      2'd2, bch_rank0_s7, bch_rank1_s7, bch_rank2_s7, bch_key0_s7, bch_key1_s7, bch_key2_s7
  );
  wire [3*CGF_M-1:0] bch_sorted_s7 = {
    bch_used2_s7 ? bch_third_s7 : {CGF_M{1'b0}},
    bch_used1_s7 ? bch_second_s7 : {CGF_M{1'b0}},
    bch_used0_s7 ? bch_first_s7 : {CGF_M{1'b0}}
  };

  // Outputs are zero whenever the lane is not valid, so stale stage data never shows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_out_valid <= 1'b0;
      sol_out_fail  <= 1'b0;
      sol_out_nerr  <= 2'd0;
      sol_out_deg   <= {3 * CGF_M{1'b0}};
    end else begin
      sol_out_valid <= bch_valid_s7;
      sol_out_fail  <= bch_valid_s7 && !bch_success_s7;
      sol_out_nerr  <= bch_success_s7 ? bch_nerr_s7 : 2'd0;
      sol_out_deg   <= bch_success_s7 ? bch_sorted_s7 : {3 * CGF_M{1'b0}};
    end
  end

endmodule
