// Row syndromes of the information rows 0 to 985. Information words write the one or two rows they
// touch, and each row's 30 parity bits are added from the parity word that completes them.
module cgf_syn_rows (
    clk,
    syn_irow_v_s2,
    syn_irow_row_s2,
    syn_irow_next_s2,
    syn_irow_load_s2,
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

  input wire clk;
  input wire syn_irow_v_s2;
  input wire [CGF_RW-1:0] syn_irow_row_s2;
  input wire syn_irow_next_s2;
  input wire syn_irow_load_s2;
  input wire [CGF_SW-1:0] syn_irow_first;
  input wire [CGF_SW-1:0] syn_irow_second;
  input wire syn_prec_v_s2;
  input wire [CGF_PWW-1:0] syn_prec_word_s2;
  input wire [SYN_RECS*CGF_SW-1:0] syn_prec_rec;
  output wire [SYN_VW-1:0] syn_row;

  reg [SYN_VW-1:0] syn_sr_q;
  reg [SYN_VW-1:0] syn_sr_next;
  reg syn_hit_first;
  reg syn_hit_second;
  reg syn_hit_par;
  integer r;
  integer pword;
  integer pslot;

  always @(*) begin
    syn_sr_next = syn_sr_q;
    for (r = 0; r < CGF_INFO_ROWS; r = r + 1) begin
      // Parity word and record slot that complete this row's parity
      pword = (CGF_PAR * r + CGF_PAR - 1) / CGF_WORD;
      pslot = r - CGF_WORD * pword / CGF_PAR;
      syn_hit_first = syn_irow_v_s2 && syn_irow_row_s2 == r[CGF_RW-1:0];
      syn_hit_second = syn_irow_v_s2 && syn_irow_next_s2 && syn_irow_row_s2 + 1'b1 == r[CGF_RW-1:0];
      syn_hit_par = syn_prec_v_s2 && syn_prec_word_s2 == pword[CGF_PWW-1:0];
      if ((syn_hit_first && syn_irow_load_s2) || syn_hit_second)
        syn_sr_next[CGF_SW*r+:CGF_SW] = {CGF_SW{1'b0}};
      if (syn_hit_first)
        syn_sr_next[CGF_SW*r+:CGF_SW] = syn_sr_next[CGF_SW*r+:CGF_SW] ^ syn_irow_first;
      if (syn_hit_second)
        syn_sr_next[CGF_SW*r+:CGF_SW] = syn_sr_next[CGF_SW*r+:CGF_SW] ^ syn_irow_second;
      if (syn_hit_par)
        syn_sr_next[CGF_SW*r+:CGF_SW] = syn_sr_next[CGF_SW*r+:CGF_SW] ^ syn_prec_rec[CGF_SW*pslot+:CGF_SW];
    end
  end

  always @(posedge clk) begin
    if (syn_irow_v_s2 || syn_prec_v_s2) syn_sr_q <= syn_sr_next;
  end

  assign syn_row = syn_sr_q;

endmodule
