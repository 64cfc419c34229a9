// Row syndrome contributions of one information word. A word covers the end of one row and at
// most the start of the next, so we sum its bits with weights alpha^(s*k) for each of the two rows
// and then move each sum to its row position with one general multiply by a power that depends
// only on the word's first column. That power is looked up once, a cycle ahead from the column of
// the next word, and its cube, fifth power and the second row's powers are worked out from it.
module cgf_syn_irow (
    clk,
    rst_n,
    syn_info_start,
    syn_info_col_q,
    syn_info_v_s1,
    syn_info_data_s1,
    syn_info_col_s1,
    syn_info_row_s1,
    syn_irow_v_s2,
    syn_irow_row_s2,
    syn_irow_next_s2,
    syn_irow_load_s2,
    syn_irow_end_s2,
    syn_irow_first,
    syn_irow_second
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_syn_func.vh"

  localparam integer SYN_CW = $clog2(CGF_INFO_COLS);
  localparam integer SYN_WRAP = CGF_INFO_COLS - CGF_WORD;
  // Bit k of the first row sits at degree SYN_BASE - c0 + k, where c0 is the word's first column
  localparam integer SYN_BASE = CGF_ROW_DEG_MAX - (CGF_WORD - 1);
  localparam [CGF_M-1:0] SYN_POW_START = cgf_gf_alpha(SYN_BASE - CGF_VZ);
  localparam [CGF_SW-1:0] SYN_POW_BACK = cgf_syn_of_degree(-CGF_PAR);
  localparam [CGF_M*CGF_M-1:0] SYN_SQUARE = syn_frob_mat(1);
  localparam [CGF_M*CGF_M-1:0] SYN_FOURTH = syn_frob_mat(2);

  input wire clk;
  input wire rst_n;
  input wire syn_info_start;
  input wire [SYN_CW-1:0] syn_info_col_q;
  input wire syn_info_v_s1;
  input wire [CGF_WORD-1:0] syn_info_data_s1;
  input wire [SYN_CW-1:0] syn_info_col_s1;
  input wire [CGF_RW-1:0] syn_info_row_s1;
  output reg syn_irow_v_s2;
  output reg [CGF_RW-1:0] syn_irow_row_s2;
  output reg syn_irow_next_s2;
  output reg syn_irow_load_s2;
  output reg syn_irow_end_s2;
  output wire [CGF_SW-1:0] syn_irow_first;
  output wire [CGF_SW-1:0] syn_irow_second;

  // Bits past the row end
  wire syn_has_next = syn_info_col_s1 > SYN_WRAP[SYN_CW-1:0];
  wire [CGF_WORD-1:0] syn_next_mask = syn_has_next ? ~({CGF_WORD{1'b1}} << (syn_info_col_s1 - SYN_WRAP[SYN_CW-1:0])) : {CGF_WORD{1'b0}};

  // Weighted sums
  wire [CGF_SW-1:0] syn_sum_all;
  wire [CGF_SW-1:0] syn_sum_next;

  genvar b;
  generate
    for (b = 0; b < CGF_SW; b = b + 1) begin : g_sum
      localparam [SYN_MASK_MAX-1:0] SYN_SEL = syn_mask(b, 0, 1, CGF_WORD);
      assign syn_sum_all[b]  = ^(syn_info_data_s1 & SYN_SEL[CGF_WORD-1:0]);
      assign syn_sum_next[b] = ^(syn_info_data_s1 & syn_next_mask & SYN_SEL[CGF_WORD-1:0]);
    end
  endgenerate

  // Row position power alpha^(511-c0) of the next word, taken modulo 1023. A difference below
  // zero wraps to 1024 higher, one more than the field order.
  wire [CGF_M-1:0] syn_exp_raw = SYN_BASE[CGF_M-1:0] - syn_info_col_q;
  wire syn_exp_borrow = syn_info_col_q > SYN_BASE[SYN_CW-1:0];
  wire [CGF_M-1:0] syn_exp = syn_exp_raw - {{(CGF_M - 1) {1'b0}}, syn_exp_borrow};
  reg [CGF_M-1:0] syn_pow_s1;

  always @(posedge clk) begin
    syn_pow_s1 <= syn_info_start ? SYN_POW_START : cgf_gf_exp_tab(syn_exp);
  end

  // Cube and fifth power of the first row
  wire [ CGF_M-1:0] syn_pow3 = cgf_gf_mul(syn_lin(syn_pow_s1, SYN_SQUARE), syn_pow_s1);
  wire [ CGF_M-1:0] syn_pow5 = cgf_gf_mul(syn_lin(syn_pow_s1, SYN_FOURTH), syn_pow_s1);
  wire [CGF_SW-1:0] syn_pow_first = {syn_pow5, syn_pow3, syn_pow_s1};

  reg  [CGF_SW-1:0] syn_sum_first_s2;
  reg  [CGF_SW-1:0] syn_sum_next_s2;
  reg  [CGF_SW-1:0] syn_pow_first_s2;
  reg  [CGF_SW-1:0] syn_pow_next_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_irow_v_s2 <= 1'b0;
    else syn_irow_v_s2 <= syn_info_v_s1;
  end

  always @(posedge clk) begin
    syn_irow_row_s2 <= syn_info_row_s1;
    syn_irow_next_s2 <= syn_has_next;
    syn_irow_end_s2 <= syn_info_col_s1 >= SYN_WRAP[SYN_CW-1:0];
    syn_irow_load_s2 <= syn_info_col_s1 == 0 || (syn_info_row_s1 == 0 && syn_info_col_s1 == CGF_VZ[SYN_CW-1:0]);
    syn_sum_first_s2 <= syn_sum_all ^ syn_sum_next;
    syn_sum_next_s2 <= syn_sum_next;
    syn_pow_first_s2 <= syn_pow_first;
    // In the second row the columns restart 993 lower, and +993 is -30 modulo 1023
    syn_pow_next_s2 <= syn_wgmul(syn_pow_first, SYN_POW_BACK);
  end

  assign syn_irow_first  = syn_wgmul(syn_sum_first_s2, syn_pow_first_s2);
  assign syn_irow_second = syn_wgmul(syn_sum_next_s2, syn_pow_next_s2);

endmodule
