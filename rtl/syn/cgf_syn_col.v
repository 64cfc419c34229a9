// Partial column syndromes of the information columns. The state is kept rotated so that an info
// word always lands on positions 0 to 511: position k holds column (c0 + k) mod 993, c0 being the
// first column of the next word, and after each word the state turns by 512 positions as plain
// wiring. Every column sees its rows in order and ends with row r at degree 985-r. The 1,912 words
// of a block fill exactly 986 rows less the 154 virtual zeros, so after the last word position k
// is column k, which is when handoff A takes the state. The first row of a column loads instead of
// stepping, which starts a new block without a clear cycle.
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
  localparam [SYN_CW-1:0] SYN_COL_FIRST = CGF_VZ[SYN_CW-1:0];
  localparam [SYN_CW-1:0] SYN_COL_SECOND = SYN_COL_FIRST + CGF_WORD[SYN_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire syn_info_v_s1;
  input wire [CGF_WORD-1:0] syn_info_data_s1;
  input wire [SYN_CW-1:0] syn_info_col_s1;
  input wire [CGF_RW-1:0] syn_info_row_s1;
  output wire [SYN_VW-1:0] syn_col_info;

  // Only the first two words of a block hold first rows: word 0 loads every position and word 1
  // the 481 positions before column 154 comes round again
  wire syn_row0 = syn_info_row_s1 == 0;

  reg syn_v_s2;
  reg [CGF_WORD-1:0] syn_bits_s2;
  reg syn_first_s2;
  reg syn_second_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_v_s2 <= 1'b0;
    else syn_v_s2 <= syn_info_v_s1;
  end

  // Word in transmission order
  genvar j;
  generate
    for (j = 0; j < CGF_WORD; j = j + 1) begin : g_order
      always @(posedge clk) syn_bits_s2[j] <= syn_info_data_s1[CGF_WORD-1-j];
    end
  endgenerate

  always @(posedge clk) begin
    syn_first_s2  <= syn_row0 && syn_info_col_s1 == SYN_COL_FIRST;
    syn_second_s2 <= syn_row0 && syn_info_col_s1 == SYN_COL_SECOND;
  end

  // Horner step on positions 0 to 511, then the turn by one word. This is a loop and not a
  // generate because Verilator's code for 993 generate blocks took three times the size.
  reg [SYN_VW-1:0] syn_sc_q;
  reg [SYN_VW-1:0] syn_sc_next;
  reg [CGF_SW-1:0] syn_step;
  integer k;
  integer src;

  always @(*) begin
    syn_sc_next = syn_sc_q;
    syn_step = {CGF_SW{1'b0}};
    for (k = 0; k < CGF_INFO_COLS; k = k + 1) begin
      src = (k + CGF_WORD) % CGF_INFO_COLS;
      if (src < CGF_WORD) begin
        syn_step = (syn_first_s2 || (syn_second_s2 && src < SYN_WRAP)) ? {CGF_SW{1'b0}} :
            syn_horner(syn_sc_q[CGF_SW*src+:CGF_SW]);
        syn_sc_next[CGF_SW*k+:CGF_SW] = syn_step ^ {3{{(CGF_M - 1) {1'b0}}, syn_bits_s2[src]}};
      end else begin
        syn_sc_next[CGF_SW*k+:CGF_SW] = syn_sc_q[CGF_SW*src+:CGF_SW];
      end
    end
  end

  always @(posedge clk) begin
    if (syn_v_s2) syn_sc_q <= syn_sc_next;
  end

  assign syn_col_info = syn_sc_q;

endmodule
