// Row syndromes of the information rows 0 to 985. The row in progress is summed in one running
// register, and a row is written once, by the word that holds its last column. Each row's 30
// parity bits are added later from the parity word that completes them, which always comes at
// least 62 line words after the row's last information bit.
module cgf_syn_rows (
    clk,
    syn_irow_v_s2,
    syn_irow_row_s2,
    syn_irow_next_s2,
    syn_irow_load_s2,
    syn_irow_end_s2,
    syn_irow_first,
    syn_irow_second,
    syn_prec_v_s2,
    syn_prec_word_s2,
    syn_prec_rec,
    syn_row
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"

  localparam integer SYN_RECS = (CGF_WORD + CGF_PAR - 2) / CGF_PAR;
  localparam integer SYN_VW = CGF_INFO_ROWS * CGF_SW;
  localparam integer SYN_HW = CGF_RW / 2;
  localparam integer SYN_LW = CGF_RW - SYN_HW;
  localparam integer SYN_WORDS = 1 << CGF_PWW;

  input wire clk;
  input wire syn_irow_v_s2;
  input wire [CGF_RW-1:0] syn_irow_row_s2;
  input wire syn_irow_next_s2;
  input wire syn_irow_load_s2;
  input wire syn_irow_end_s2;
  input wire [CGF_SW-1:0] syn_irow_first;
  input wire [CGF_SW-1:0] syn_irow_second;
  input wire syn_prec_v_s2;
  input wire [CGF_PWW-1:0] syn_prec_word_s2;
  input wire [SYN_RECS*CGF_SW-1:0] syn_prec_rec;
  output wire [SYN_VW-1:0] syn_row;

  // Row in progress
  reg  [CGF_SW-1:0] syn_acc_q;

  wire [CGF_SW-1:0] syn_row_sum = (syn_irow_load_s2 ? {CGF_SW{1'b0}} : syn_acc_q) ^ syn_irow_first;

  always @(posedge clk) begin
    if (syn_irow_v_s2) syn_acc_q <= syn_irow_next_s2 ? syn_irow_second : syn_row_sum;
  end

  // Row and parity word decoders
  wire [(1<<SYN_HW)-1:0] syn_row_high = {{((1 << SYN_HW) - 1) {1'b0}}, syn_irow_v_s2 && syn_irow_end_s2}
      << syn_irow_row_s2[CGF_RW-1:SYN_LW];
  wire [(1<<SYN_LW)-1:0] syn_row_low = {{((1 << SYN_LW) - 1) {1'b0}}, 1'b1} << syn_irow_row_s2[SYN_LW-1:0];
  wire [SYN_WORDS-1:0] syn_word_hit = {{(SYN_WORDS - 1) {1'b0}}, syn_prec_v_s2} << syn_prec_word_s2;

  // Finished rows load, parity records add
  reg [SYN_VW-1:0] syn_sr_q;
  reg [SYN_VW-1:0] syn_sr_next;
  reg [CGF_SW-1:0] syn_par_add;
  integer r;
  integer pword;
  integer pslot;

  always @(*) begin
    for (r = 0; r < CGF_INFO_ROWS; r = r + 1) begin
      // Parity word and record slot that complete this row's parity
      pword = (CGF_PAR * r + CGF_PAR - 1) / CGF_WORD;
      pslot = r - CGF_WORD * pword / CGF_PAR;
      syn_par_add = syn_word_hit[pword] ? syn_prec_rec[CGF_SW*pslot+:CGF_SW] : {CGF_SW{1'b0}};
      syn_sr_next[CGF_SW*r+:CGF_SW] = ((syn_row_high[r>>SYN_LW] && syn_row_low[r%(1<<SYN_LW)]) ?
          syn_row_sum : syn_sr_q[CGF_SW*r+:CGF_SW]) ^ syn_par_add;
    end
  end

  always @(posedge clk) begin
    syn_sr_q <= syn_sr_next;
  end

  assign syn_row = syn_sr_q;

endmodule
