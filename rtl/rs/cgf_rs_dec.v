// RS(255,239) decoder of the 16 interleaved codewords of every received frame row. cgf_rs_syn
// hands over the syndromes of a frame row when its last FEC word arrives. Sixteen solvers then
// run the key equation for 40 cycles, and sixteen Chien and Forney units take the result for
// another 40 cycles while the solvers are free for the next frame row, which comes at least 63
// cycles later. The correction record of the frame row follows with a fixed latency.
module cgf_rs_dec (
    clk,
    rst_n,
    rxa_info_valid,
    rxa_info_data,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_sync,
    rxa_par_valid,
    rxa_par_data,
    rxa_par_index,
    rxa_par_slot,
    rxa_par_sync,
    rs_rec_valid,
    rs_rec_slot,
    rs_rec_frow,
    rs_rec_dec,
    rs_rec_uncorr,
    rs_rec_ent_valid,
    rs_rec_ent_lane,
    rs_rec_ent_value,
    rs_rec_symbols,
    rs_rec_corr_cws,
    rs_rec_uncorr_cws,
    rs_rec_fec_ones,
    rs_rec_fec_zeros
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"

  localparam integer DEC_RW = 5;
  localparam integer DEC_CW = 6;
  localparam integer DEC_LW = 5;
  localparam integer DEC_TAPS = CGF_RS_T + 1;
  localparam integer DEC_ENT = CGF_RS_WAYS * CGF_RS_T;
  localparam integer DEC_SW = 8;
  localparam integer DEC_BW = CGF_RS_BW;
  localparam integer DEC_BM_CYCLES = 2 * CGF_RS_NSYM;
  localparam integer DEC_KES_END = CGF_RS_KES_CYCLES - 1;
  localparam integer DEC_CW_END = CGF_RS_CW_CYCLES - 1;
  localparam [DEC_CW-1:0] DEC_BM_END = DEC_BM_CYCLES[DEC_CW-1:0];
  localparam [DEC_CW-1:0] DEC_KES_LAST = DEC_KES_END[DEC_CW-1:0];
  localparam [DEC_CW-1:0] DEC_CHIEN_END = CGF_RS_CHIEN_CYCLES[DEC_CW-1:0];
  localparam [DEC_CW-1:0] DEC_CW_LAST = DEC_CW_END[DEC_CW-1:0];

  input wire clk;
  input wire rst_n;
  input wire rxa_info_valid;
  input wire [CGF_WORD-1:0] rxa_info_data;
  input wire [CGF_IWW-1:0] rxa_info_index;
  input wire [1:0] rxa_info_slot;
  input wire rxa_info_sync;
  input wire rxa_par_valid;
  input wire [CGF_WORD-1:0] rxa_par_data;
  input wire [CGF_PWW-1:0] rxa_par_index;
  input wire [1:0] rxa_par_slot;
  input wire rxa_par_sync;
  output reg rs_rec_valid;
  output reg [1:0] rs_rec_slot;
  output reg [DEC_RW-1:0] rs_rec_frow;
  output reg rs_rec_dec;
  output wire [CGF_RS_WAYS-1:0] rs_rec_uncorr;
  output wire [DEC_ENT-1:0] rs_rec_ent_valid;
  output wire [DEC_ENT*CGF_RS_LW-1:0] rs_rec_ent_lane;
  output wire [DEC_ENT*CGF_RS_M-1:0] rs_rec_ent_value;
  output reg [DEC_SW-1:0] rs_rec_symbols;
  output reg [CGF_RS_RCW-1:0] rs_rec_corr_cws;
  output reg [CGF_RS_RCW-1:0] rs_rec_uncorr_cws;
  output reg [CGF_RS_FBW-1:0] rs_rec_fec_ones;
  output reg [CGF_RS_FBW-1:0] rs_rec_fec_zeros;

  // Syndromes
  wire syn_valid;
  wire [1:0] syn_slot;
  wire [DEC_RW-1:0] syn_frow;
  wire syn_dec;
  wire [CGF_RS_STATE-1:0] syn_data;
  wire [CGF_WLANES*CGF_WORD-1:0] syn_fec;

  cgf_rs_syn u_syn (
      .clk(clk),
      .rst_n(rst_n),
      .rxa_info_valid(rxa_info_valid),
      .rxa_info_data(rxa_info_data),
      .rxa_info_index(rxa_info_index),
      .rxa_info_slot(rxa_info_slot),
      .rxa_info_sync(rxa_info_sync),
      .rxa_par_valid(rxa_par_valid),
      .rxa_par_data(rxa_par_data),
      .rxa_par_index(rxa_par_index),
      .rxa_par_slot(rxa_par_slot),
      .rxa_par_sync(rxa_par_sync),
      .rs_syn_valid(syn_valid),
      .rs_syn_slot(syn_slot),
      .rs_syn_frow(syn_frow),
      .rs_syn_dec(syn_dec),
      .rs_syn_data(syn_data),
      .rs_syn_fec(syn_fec)
  );

  // Solver schedule: 16 iterations of two cycles, then 8 evaluator cycles
  reg dec_kes_busy;
  reg [DEC_CW-1:0] dec_kes_cnt;
  reg [1:0] dec_kes_slot;
  reg [DEC_RW-1:0] dec_kes_frow;
  reg dec_kes_dec;
  reg dec_chien_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_kes_busy <= 1'b0;
      dec_kes_cnt <= {DEC_CW{1'b0}};
      dec_kes_slot <= 2'd0;
      dec_kes_frow <= {DEC_RW{1'b0}};
      dec_kes_dec <= 1'b0;
      dec_chien_load <= 1'b0;
    end else begin
      dec_chien_load <= dec_kes_busy && dec_kes_cnt == DEC_KES_LAST;
      if (syn_valid) begin
        dec_kes_busy <= 1'b1;
        dec_kes_cnt  <= {DEC_CW{1'b0}};
        dec_kes_slot <= syn_slot;
        dec_kes_frow <= syn_frow;
        dec_kes_dec  <= syn_dec;
      end else if (dec_kes_busy) begin
        dec_kes_busy <= dec_kes_cnt != DEC_KES_LAST;
        dec_kes_cnt  <= dec_kes_cnt + 1'b1;
      end
    end
  end

  wire dec_bm = dec_kes_busy && dec_kes_cnt < DEC_BM_END;
  wire dec_calc = dec_bm && !dec_kes_cnt[0];
  wire dec_update = dec_bm && dec_kes_cnt[0];
  wire dec_omega = dec_kes_busy && dec_kes_cnt >= DEC_BM_END;

  // Chien search over 32 cycles, then 8 Forney cycles
  reg dec_chien_busy;
  reg [DEC_CW-1:0] dec_chien_cnt;
  reg [1:0] dec_chien_slot;
  reg [DEC_RW-1:0] dec_chien_frow;
  reg dec_chien_dec;
  wire dec_chien_end = dec_chien_busy && dec_chien_cnt == DEC_CW_LAST;
  wire dec_chien_busy_d = dec_chien_load || (dec_chien_busy && !dec_chien_end);
  wire [DEC_CW-1:0] dec_chien_cnt_d = dec_chien_load ? {DEC_CW{1'b0}} :
      dec_chien_busy ? dec_chien_cnt + 1'b1 : dec_chien_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_chien_busy <= 1'b0;
      dec_chien_cnt <= {DEC_CW{1'b0}};
      dec_chien_slot <= 2'd0;
      dec_chien_frow <= {DEC_RW{1'b0}};
      dec_chien_dec <= 1'b0;
      rs_rec_valid <= 1'b0;
      rs_rec_slot <= 2'd0;
      rs_rec_frow <= {DEC_RW{1'b0}};
      rs_rec_dec <= 1'b0;
    end else begin
      rs_rec_valid   <= dec_chien_end;
      dec_chien_busy <= dec_chien_busy_d;
      dec_chien_cnt  <= dec_chien_cnt_d;
      if (dec_chien_load) begin
        dec_chien_slot <= dec_kes_slot;
        dec_chien_frow <= dec_kes_frow;
        dec_chien_dec  <= dec_kes_dec;
      end
      if (dec_chien_end) begin
        rs_rec_slot <= dec_chien_slot;
        rs_rec_frow <= dec_chien_frow;
        rs_rec_dec  <= dec_chien_dec;
      end
    end
  end

  // Step flags and the Forney entry as a one-hot, taken from the counter's next value so that
  // the Chien ways get them straight from flops
  reg dec_chien_step;
  reg [CGF_RS_T-1:0] dec_forney_hot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_chien_step <= 1'b0;
      dec_forney_hot <= {CGF_RS_T{1'b0}};
    end else begin
      dec_chien_step <= dec_chien_busy_d && dec_chien_cnt_d < DEC_CHIEN_END;
      dec_forney_hot <= {{(CGF_RS_T - 1) {1'b0}}, dec_chien_busy_d && dec_chien_cnt_d >= DEC_CHIEN_END}
          << dec_chien_cnt_d[2:0];
    end
  end

  // Sixteen ways
  wire [CGF_RS_WAYS-1:0] dec_cw_uncorr;
  wire [CGF_RS_WAYS*CGF_RS_NW-1:0] dec_cw_symbols;
  wire [CGF_RS_WAYS*DEC_BW-1:0] dec_cw_ones;
  wire [CGF_RS_WAYS*DEC_BW-1:0] dec_cw_zeros;
  wire [DEC_ENT-1:0] dec_ent_valid;

  genvar b;
  genvar f;
  generate
    for (b = 0; b < CGF_RS_WAYS; b = b + 1) begin : g_way
      wire [DEC_TAPS*CGF_RS_M-1:0] lambda;
      wire [CGF_RS_T*CGF_RS_M-1:0] eval;
      wire [DEC_LW-1:0] len;
      wire [CGF_RS_CW-1:0] fec;

      // Received FEC symbols of this way, FEC lane f in bits 8f +: 8
      for (f = 0; f < CGF_RS_NSYM; f = f + 1) begin : g_fec
        assign fec[CGF_RS_M*f+:CGF_RS_M] = syn_fec[CGF_WLANES*CGF_WORD-CGF_RS_M-CGF_LANE*f-CGF_RS_M*b+:CGF_RS_M];
      end

      cgf_rs_kes u_kes (
          .clk(clk),
          .rs_kes_syn(syn_data[CGF_RS_CW*b+:CGF_RS_CW]),
          .rs_kes_load(syn_valid),
          .rs_kes_calc(dec_calc),
          .rs_kes_update(dec_update),
          .rs_kes_omega(dec_omega),
          .rs_kes_round(dec_kes_cnt[4:1]),
          .rs_kes_lambda(lambda),
          .rs_kes_eval(eval),
          .rs_kes_len(len)
      );

      cgf_rs_chien u_chien (
          .clk(clk),
          .rs_chien_load(dec_chien_load),
          .rs_chien_step(dec_chien_step),
          .rs_chien_cycle(dec_chien_cnt[4:0]),
          .rs_forney_hot(dec_forney_hot),
          .rs_chien_lambda(lambda),
          .rs_chien_eval(eval),
          .rs_chien_len(len),
          .rs_chien_fec(fec),
          .rs_cw_valid(dec_ent_valid[CGF_RS_T*b+:CGF_RS_T]),
          .rs_cw_lane(rs_rec_ent_lane[CGF_RS_T*CGF_RS_LW*b+:CGF_RS_T*CGF_RS_LW]),
          .rs_cw_value(rs_rec_ent_value[CGF_RS_T*CGF_RS_M*b+:CGF_RS_T*CGF_RS_M]),
          .rs_cw_uncorr(dec_cw_uncorr[b]),
          .rs_cw_symbols(dec_cw_symbols[CGF_RS_NW*b+:CGF_RS_NW]),
          .rs_cw_ones(dec_cw_ones[DEC_BW*b+:DEC_BW]),
          .rs_cw_zeros(dec_cw_zeros[DEC_BW*b+:DEC_BW])
      );
    end
  endgenerate

  // A frame row that was not decodable reports nothing
  assign rs_rec_uncorr = rs_rec_dec ? dec_cw_uncorr : {CGF_RS_WAYS{1'b0}};
  assign rs_rec_ent_valid = rs_rec_dec ? dec_ent_valid : {DEC_ENT{1'b0}};

  integer w;

  always @* begin
    rs_rec_symbols = {DEC_SW{1'b0}};
    rs_rec_corr_cws = {CGF_RS_RCW{1'b0}};
    rs_rec_uncorr_cws = {CGF_RS_RCW{1'b0}};
    rs_rec_fec_ones = {CGF_RS_FBW{1'b0}};
    rs_rec_fec_zeros = {CGF_RS_FBW{1'b0}};
    if (rs_rec_dec) begin
      for (w = 0; w < CGF_RS_WAYS; w = w + 1) begin
        rs_rec_symbols = rs_rec_symbols + {{(DEC_SW - CGF_RS_NW) {1'b0}}, dec_cw_symbols[CGF_RS_NW*w+:CGF_RS_NW]};
        rs_rec_corr_cws = rs_rec_corr_cws + {{(CGF_RS_RCW - 1) {1'b0}}, dec_cw_symbols[CGF_RS_NW*w+:CGF_RS_NW] != 0};
        rs_rec_uncorr_cws = rs_rec_uncorr_cws + {{(CGF_RS_RCW - 1) {1'b0}}, dec_cw_uncorr[w]};
        rs_rec_fec_ones = rs_rec_fec_ones + {{(CGF_RS_FBW - DEC_BW) {1'b0}}, dec_cw_ones[DEC_BW*w+:DEC_BW]};
        rs_rec_fec_zeros = rs_rec_fec_zeros + {{(CGF_RS_FBW - DEC_BW) {1'b0}}, dec_cw_zeros[DEC_BW*w+:DEC_BW]};
      end
    end
  end

endmodule
