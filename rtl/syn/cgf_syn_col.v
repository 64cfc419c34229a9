// Partial column syndromes of the information columns. The word is rotated onto its columns and
// every column it touches takes one Horner step, so a column sees its rows in order and ends with
// row r at degree 985-r. The first row of a column loads instead of stepping, which starts a new
// block without a clear cycle.
module cgf_syn_col (
    clk,
    rst_n,
    syn_info_v_s1,
    syn_info_data_s1,
    syn_info_col_s1,
    syn_info_row_s1,
    syn_col_info
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_syn_func.vh"

  localparam integer SYN_CW = $clog2(CGF_INFO_COLS);
  localparam integer SYN_WRAP = CGF_INFO_COLS - CGF_WORD;
  localparam integer SYN_VW = CGF_INFO_COLS * CGF_SW;
  localparam [CGF_INFO_COLS-1:0] SYN_ONES = {CGF_INFO_COLS{1'b1}};
  localparam [CGF_INFO_COLS-1:0] SYN_LONG = SYN_ONES << CGF_VZ;

  input wire clk;
  input wire rst_n;
  input wire syn_info_v_s1;
  input wire [CGF_WORD-1:0] syn_info_data_s1;
  input wire [SYN_CW-1:0] syn_info_col_s1;
  input wire [CGF_RW-1:0] syn_info_row_s1;
  output wire [SYN_VW-1:0] syn_col_info;

  // Word in transmission order, rotated onto its columns
  wire [CGF_INFO_COLS-1:0] syn_order;
  reg [CGF_INFO_COLS-1:0] syn_bits;
  integer t;

  genvar j;
  generate
    for (j = 0; j < CGF_WORD; j = j + 1) begin : g_order
      assign syn_order[j] = syn_info_data_s1[CGF_WORD-1-j];
    end
  endgenerate
  assign syn_order[CGF_INFO_COLS-1:CGF_WORD] = {SYN_WRAP{1'b0}};

  always @(*) begin
    syn_bits = syn_order;
    for (t = 0; t < SYN_CW; t = t + 1) begin
      if (syn_info_col_s1[t])
        syn_bits = (syn_bits << (1 << t)) | (syn_bits >> (CGF_INFO_COLS - (1 << t)));
    end
  end

  // Touched columns and first rows
  wire [SYN_CW:0] syn_span_end = {1'b0, syn_info_col_s1} + CGF_WORD[SYN_CW:0];
  wire syn_reaches_end = syn_span_end >= CGF_INFO_COLS[SYN_CW:0];
  wire syn_wraps = syn_info_col_s1 > SYN_WRAP[SYN_CW-1:0];
  wire [CGF_INFO_COLS-1:0] syn_same_row = SYN_ONES << syn_info_col_s1;
  wire [CGF_INFO_COLS-1:0] syn_before_end = syn_reaches_end ? SYN_ONES : ~(SYN_ONES << syn_span_end);
  wire [CGF_INFO_COLS-1:0] syn_next_row = syn_wraps ? ~(SYN_ONES << (syn_info_col_s1 - SYN_WRAP[SYN_CW-1:0])) : {CGF_INFO_COLS{1'b0}};
  wire [CGF_INFO_COLS-1:0] syn_touch = (syn_same_row & syn_before_end) | syn_next_row;
  wire syn_row0 = syn_info_row_s1 == 0;
  wire syn_row1 = syn_info_row_s1 == 1;

  // Columns below the virtual zeros start in row 1
  wire [CGF_INFO_COLS-1:0] syn_load = ({CGF_INFO_COLS{syn_row0}} & ~(syn_same_row ^ SYN_LONG))
      | ({CGF_INFO_COLS{syn_row1}} & syn_same_row & ~SYN_LONG);

  reg syn_v_s2;
  reg [CGF_INFO_COLS-1:0] syn_bits_s2;
  reg [CGF_INFO_COLS-1:0] syn_touch_s2;
  reg [CGF_INFO_COLS-1:0] syn_load_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_v_s2 <= 1'b0;
    else syn_v_s2 <= syn_info_v_s1;
  end

  always @(posedge clk) begin
    syn_bits_s2  <= syn_bits;
    syn_touch_s2 <= syn_touch;
    syn_load_s2  <= syn_load;
  end

  // Horner step per column, column c in bits 30c+29:30c
  reg [SYN_VW-1:0] syn_sc_q;
  reg [SYN_VW-1:0] syn_sc_next;
  integer c;

  always @(*) begin
    syn_sc_next = syn_sc_q;
    for (c = 0; c < CGF_INFO_COLS; c = c + 1) begin
      if (syn_touch_s2[c])
        syn_sc_next[CGF_SW*c+:CGF_SW] = (syn_load_s2[c] ? {CGF_SW{1'b0}} : syn_horner(
          syn_sc_q[CGF_SW*c+:CGF_SW]
        )) ^ {3{{(CGF_M - 1) {1'b0}}, syn_bits_s2[c]}};
    end
  end

  always @(posedge clk) begin
    if (syn_v_s2) syn_sc_q <= syn_sc_next;
  end

  assign syn_col_info = syn_sc_q;

endmodule
