// Parity stream side of the syndrome generator. Each word is shifted so that its 30-bit records
// (a row's parity or a column's parity) sit on fixed slots, which turns every sum into a constant
// XOR matrix. Per record we form its 30-bit syndrome (row parity for the row syndromes, column
// parity updates), and per bit position within a record we run a Horner accumulator over records
// (parity columns 993 to 1022, then the parity rows 986 to 1015).
module cgf_syn_par (
    clk,
    rst_n,
    syn_par_v_s1,
    syn_par_data_s1,
    syn_par_word_s1,
    syn_par_shift_s1,
    syn_prec_v_s2,
    syn_prec_word_s2,
    syn_prec_rec,
    syn_pcol_v_s3,
    syn_pcol_first_s3,
    syn_pcol_last_s3,
    syn_pcol_count_s3,
    syn_pcol_rec_s3,
    syn_col_par,
    syn_prow
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_syn_func.vh"

  localparam integer SYN_STEP = CGF_WORD % CGF_PAR;
  localparam integer SYN_SPAN = CGF_WORD + CGF_PAR - SYN_STEP;
  localparam integer SYN_RECS = SYN_SPAN / CGF_PAR;
  localparam integer SYN_EW = $clog2(CGF_PAR);
  localparam integer SYN_NW = $clog2(SYN_RECS + 1);
  localparam integer SYN_LAST_SLOT = SYN_RECS - 1;
  // Word B holds the last row parity records and the first column parity records
  localparam integer SYN_B_BASE = CGF_WORD * CGF_PAR_WORD_HAND_B / CGF_PAR;
  localparam integer SYN_B_SPLIT = CGF_INFO_ROWS - SYN_B_BASE;
  // Last slot of the code in the block's last input word, the rest is reserved
  localparam integer SYN_C_BASE = CGF_WORD * CGF_PAR_WORD_LAST / CGF_PAR;
  localparam integer SYN_C_END = CGF_INFO_ROWS + CGF_COLS - 1 - SYN_C_BASE;
  localparam [SYN_SPAN-1:0] SYN_C_KEEP = {
    {(SYN_SPAN - CGF_PAR * (SYN_C_END + 1)) {1'b0}}, {(CGF_PAR * (SYN_C_END + 1)) {1'b1}}
  };
  // Horner steps between word bases and the final degree offsets
  localparam [3*CGF_M*CGF_M-1:0] SYN_ADV = syn_wmat(CGF_WORD / CGF_PAR);
  localparam [3*CGF_M*CGF_M-1:0] SYN_ADV_LONG = syn_wmat(CGF_WORD / CGF_PAR + 1);
  localparam [3*CGF_M*CGF_M-1:0] SYN_ROW_FIX = syn_wmat(CGF_INFO_ROWS - 1 - SYN_B_BASE);
  localparam [3*CGF_M*CGF_M-1:0] SYN_COL_FIX = syn_wmat(SYN_C_END);
  // Record syndrome (bit f at degree 29-f) and accumulator input (slot o at alpha^(-s*o)) masks
  localparam [CGF_SW*32-1:0] SYN_REC_SEL = syn_mask_all(CGF_PAR - 1, -1, CGF_PAR);
  localparam [CGF_SW*32-1:0] SYN_ACC_SEL = syn_mask_all(0, -1, SYN_RECS);
  localparam [CGF_PWW-1:0] SYN_WORD_B = CGF_PAR_WORD_HAND_B[CGF_PWW-1:0];
  localparam [CGF_PWW-1:0] SYN_WORD_C = CGF_PAR_WORD_LAST[CGF_PWW-1:0];
  localparam integer SYN_PW = CGF_SW * CGF_PAR;
  localparam [SYN_EW-1:0] SYN_SHIFT_WHOLE = CGF_PAR[SYN_EW-1:0] - SYN_STEP[SYN_EW-1:0];

  // Constant multiply of every position at once, plane b holds syndrome bit b of all positions
  function automatic [CGF_SW*CGF_PAR-1:0] syn_plane_mul;
    input [CGF_SW*CGF_PAR-1:0] p;
    input [3*CGF_M*CGF_M-1:0] mat;
    integer i;
    integer k;
    integer m;
    begin
      syn_plane_mul = {(CGF_SW * CGF_PAR) {1'b0}};
      for (i = 0; i < 3; i = i + 1) begin
        for (k = 0; k < CGF_M; k = k + 1) begin
          for (m = 0; m < CGF_M; m = m + 1) begin
            if (mat[CGF_M*CGF_M*i+CGF_M*k+m])
              syn_plane_mul[CGF_PAR*(CGF_M*i+k)+:CGF_PAR] = syn_plane_mul[CGF_PAR*(CGF_M*i+k)+:CGF_PAR]
                  ^ p[CGF_PAR*(CGF_M*i+m)+:CGF_PAR];
          end
        end
      end
    end
  endfunction

  // One flat loop, so that simulators keep it rolled
  function automatic [CGF_SW*CGF_PAR-1:0] syn_transpose;
    input [CGF_SW*CGF_PAR-1:0] p;
    integer i;
    begin
      for (i = 0; i < CGF_SW * CGF_PAR; i = i + 1)
      syn_transpose[i] = p[CGF_PAR*(i%CGF_SW)+i/CGF_SW];
    end
  endfunction

  input wire clk;
  input wire rst_n;
  input wire syn_par_v_s1;
  input wire [CGF_WORD-1:0] syn_par_data_s1;
  input wire [CGF_PWW-1:0] syn_par_word_s1;
  input wire [SYN_EW-1:0] syn_par_shift_s1;
  output wire syn_prec_v_s2;
  output wire [CGF_PWW-1:0] syn_prec_word_s2;
  output wire [SYN_RECS*CGF_SW-1:0] syn_prec_rec;
  output reg syn_pcol_v_s3;
  output reg syn_pcol_first_s3;
  output reg syn_pcol_last_s3;
  output reg [SYN_NW-1:0] syn_pcol_count_s3;
  output reg [SYN_RECS*CGF_SW-1:0] syn_pcol_rec_s3;
  output wire [CGF_PAR*CGF_SW-1:0] syn_col_par;
  output wire [CGF_PAR*CGF_SW-1:0] syn_prow;

  // Record alignment
  wire [CGF_WORD-1:0] syn_order;
  wire [SYN_SPAN-1:0] syn_span;

  genvar j;
  generate
    for (j = 0; j < CGF_WORD; j = j + 1) begin : g_order
      assign syn_order[j] = syn_par_data_s1[CGF_WORD-1-j];
    end
  endgenerate

  assign syn_span = {{(SYN_SPAN - CGF_WORD) {1'b0}}, syn_order} << syn_par_shift_s1;

  reg syn_v_s2;
  reg [SYN_SPAN-1:0] syn_span_s2;
  reg [CGF_PWW-1:0] syn_word_s2;
  reg [SYN_EW-1:0] syn_shift_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_v_s2 <= 1'b0;
    else syn_v_s2 <= syn_par_v_s1;
  end

  always @(posedge clk) begin
    syn_span_s2  <= syn_par_word_s1 == SYN_WORD_C ? syn_span & SYN_C_KEEP : syn_span;
    syn_word_s2  <= syn_par_word_s1;
    syn_shift_s2 <= syn_par_shift_s1;
  end

  wire syn_row_phase = syn_word_s2 <= SYN_WORD_B;
  wire syn_col_phase = syn_word_s2 >= SYN_WORD_B && syn_word_s2 <= SYN_WORD_C;
  wire syn_word_b = syn_word_s2 == SYN_WORD_B;
  wire syn_word_c = syn_word_s2 == SYN_WORD_C;
  wire syn_word_first = syn_word_s2 == 0;
  wire syn_straddle = syn_shift_s2 != 0;
  wire syn_last_whole = syn_shift_s2 == SYN_SHIFT_WHOLE;

  // Record syndromes, bit f at degree 29-f
  wire [SYN_RECS*CGF_SW-1:0] syn_rec_part;
  reg [CGF_SW-1:0] syn_carry_q;

  genvar o;
  genvar b;
  generate
    for (o = 0; o < SYN_RECS; o = o + 1) begin : g_rec
      for (b = 0; b < CGF_SW; b = b + 1) begin : g_bit
        assign syn_rec_part[CGF_SW*o+b] = ^(syn_span_s2[CGF_PAR*o+:CGF_PAR] & SYN_REC_SEL[32*b+:CGF_PAR]);
      end
    end
  endgenerate

  // A record that straddles two words is finished by the previous word's last slot
  assign syn_prec_rec = syn_rec_part ^ {{((SYN_RECS - 1) * CGF_SW) {1'b0}}, syn_straddle ? syn_carry_q : {CGF_SW{1'b0}}};
  assign syn_prec_v_s2 = syn_v_s2 && syn_row_phase;
  assign syn_prec_word_s2 = syn_word_s2;

  always @(posedge clk) begin
    if (syn_v_s2) syn_carry_q <= syn_rec_part[CGF_SW*(SYN_RECS-1)+:CGF_SW];
  end

  // Column parity records of this word, packed from slot 0
  wire [SYN_NW-1:0] syn_col_lo = syn_word_b ? SYN_B_SPLIT[SYN_NW-1:0] : {SYN_NW{1'b0}};
  wire [SYN_NW-1:0] syn_col_hi = syn_word_c ? SYN_C_END[SYN_NW-1:0] : (syn_last_whole ? SYN_LAST_SLOT[SYN_NW-1:0] : SYN_LAST_SLOT[SYN_NW-1:0] - 1'b1);
  wire [SYN_NW-1:0] syn_col_count = syn_col_hi - syn_col_lo + 1;
  wire [SYN_RECS*CGF_SW-1:0] syn_col_shifted = syn_word_b ? syn_prec_rec >> (CGF_SW * SYN_B_SPLIT) : syn_prec_rec;
  wire [SYN_RECS*CGF_SW-1:0] syn_col_keep;

  generate
    for (o = 0; o < SYN_RECS; o = o + 1) begin : g_keep
      localparam [SYN_NW-1:0] SYN_O = o[SYN_NW-1:0];
      assign syn_col_keep[CGF_SW*o+:CGF_SW] = {CGF_SW{SYN_O < syn_col_count}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_pcol_v_s3 <= 1'b0;
      syn_pcol_first_s3 <= 1'b0;
      syn_pcol_last_s3 <= 1'b0;
      syn_pcol_count_s3 <= {SYN_NW{1'b0}};
    end else begin
      syn_pcol_v_s3 <= syn_v_s2 && syn_col_phase;
      syn_pcol_first_s3 <= syn_word_b;
      syn_pcol_last_s3 <= syn_word_c;
      syn_pcol_count_s3 <= syn_col_count;
    end
  end

  always @(posedge clk) begin
    syn_pcol_rec_s3 <= syn_col_shifted & syn_col_keep;
  end

  // Sums over slots, bit b of every position's syndrome word in plane b
  reg [SYN_PW-1:0] syn_sum_low;
  reg [SYN_PW-1:0] syn_sum_high;
  integer sn;

  always @(*) begin
    syn_sum_low  = {SYN_PW{1'b0}};
    syn_sum_high = {SYN_PW{1'b0}};
    for (sn = 0; sn < CGF_SW * SYN_RECS; sn = sn + 1) begin
      if (SYN_ACC_SEL[32*(sn/SYN_RECS)+sn%SYN_RECS]) begin
        if (sn % SYN_RECS < SYN_B_SPLIT)
          syn_sum_low[CGF_PAR*(sn/SYN_RECS)+:CGF_PAR] = syn_sum_low[CGF_PAR*(sn/SYN_RECS)+:CGF_PAR] ^ syn_span_s2[CGF_PAR*(sn%SYN_RECS)+:CGF_PAR];
        else
          syn_sum_high[CGF_PAR*(sn/SYN_RECS)+:CGF_PAR] = syn_sum_high[CGF_PAR*(sn/SYN_RECS)+:CGF_PAR] ^ syn_span_s2[CGF_PAR*(sn%SYN_RECS)+:CGF_PAR];
      end
    end
  end

  wire [SYN_PW-1:0] syn_sum_all = syn_sum_low ^ syn_sum_high;
  wire [SYN_PW-1:0] syn_row_in = syn_word_b ? syn_sum_low : syn_sum_all;
  wire [SYN_PW-1:0] syn_col_in = syn_word_b ? syn_sum_high : syn_sum_all;

  // Accumulators, relative to the word's first record
  reg [SYN_PW-1:0] syn_row_acc_q;
  reg [SYN_PW-1:0] syn_col_acc_q;
  wire [SYN_PW-1:0] syn_row_adv = syn_straddle ? syn_plane_mul(
      syn_row_acc_q, SYN_ADV
  ) : syn_plane_mul(
      syn_row_acc_q, SYN_ADV_LONG
  );
  wire [SYN_PW-1:0] syn_col_adv = syn_straddle ? syn_plane_mul(
      syn_col_acc_q, SYN_ADV
  ) : syn_plane_mul(
      syn_col_acc_q, SYN_ADV_LONG
  );

  always @(posedge clk) begin
    if (syn_v_s2 && syn_row_phase)
      syn_row_acc_q <= (syn_word_first ? {SYN_PW{1'b0}} : syn_row_adv) ^ syn_row_in;
    if (syn_v_s2 && syn_col_phase)
      syn_col_acc_q <= (syn_word_b ? {SYN_PW{1'b0}} : syn_col_adv) ^ syn_col_in;
  end

  // Final degree offsets, back to one syndrome word per position
  reg syn_row_done_s3;
  reg syn_col_done_s3;
  reg [SYN_PW-1:0] syn_col_par_q;
  reg [SYN_PW-1:0] syn_prow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_row_done_s3 <= 1'b0;
      syn_col_done_s3 <= 1'b0;
    end else begin
      syn_row_done_s3 <= syn_v_s2 && syn_word_b;
      syn_col_done_s3 <= syn_v_s2 && syn_word_c;
    end
  end

  always @(posedge clk) begin
    if (syn_row_done_s3) syn_col_par_q <= syn_transpose(syn_plane_mul(syn_row_acc_q, SYN_ROW_FIX));
    if (syn_col_done_s3) syn_prow_q <= syn_transpose(syn_plane_mul(syn_col_acc_q, SYN_COL_FIX));
  end

  assign syn_col_par = syn_col_par_q;
  assign syn_prow = syn_prow_q;

endmodule
