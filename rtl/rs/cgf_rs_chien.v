// Chien search and Forney step of one codeword. Eight lanes are tried a cycle in lane order,
// lane n at x = alpha^(n+1), and the roots go into an eight-entry list with the evaluator and
// the odd part of Lambda at x. The error value is then Omega(x) / Lambda_odd(x), one entry a
// cycle. The codeword is uncorrectable when the length passed 8 or the roots do not number
// exactly the length.
module cgf_rs_chien (
    clk,
    rs_chien_load,
    rs_chien_step,
    rs_chien_cycle,
    rs_forney_hot,
    rs_chien_lambda,
    rs_chien_eval,
    rs_chien_len,
    rs_chien_fec,
    rs_cw_valid,
    rs_cw_lane,
    rs_cw_value,
    rs_cw_uncorr,
    rs_cw_symbols,
    rs_cw_ones,
    rs_cw_zeros
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"
  `include "cgf_rs_func.vh"
  `include "cgf_gf8_tables.vh"

  localparam integer CH_TAPS = CGF_RS_T + 1;
  localparam integer CH_PW = CH_TAPS * CGF_RS_M;
  localparam integer CH_EW = CGF_RS_T * CGF_RS_M;
  localparam integer CH_P = CGF_RS_CHIEN_LANES;
  localparam integer CH_LW = 5;
  localparam integer CH_CW = 5;
  localparam integer CH_XW = 3;
  localparam integer CH_BW = CGF_RS_BW;
  localparam [CGF_RS_LW-1:0] CH_FIRST_FEC = CGF_RS_K[CGF_RS_LW-1:0];
  localparam [CGF_RS_LW:0] CH_LANES = CGF_RS_N[CGF_RS_LW:0];
  localparam [CH_LW-1:0] CH_T = CGF_RS_T[CH_LW-1:0];

  input wire clk;
  input wire rs_chien_load;
  input wire rs_chien_step;
  input wire [CH_CW-1:0] rs_chien_cycle;
  input wire [CGF_RS_T-1:0] rs_forney_hot;
  input wire [CH_PW-1:0] rs_chien_lambda;
  input wire [CH_EW-1:0] rs_chien_eval;
  input wire [CH_LW-1:0] rs_chien_len;
  input wire [CGF_RS_CW-1:0] rs_chien_fec;
  output wire [CGF_RS_T-1:0] rs_cw_valid;
  output wire [CGF_RS_T*CGF_RS_LW-1:0] rs_cw_lane;
  output wire [CGF_RS_T*CGF_RS_M-1:0] rs_cw_value;
  output wire rs_cw_uncorr;
  output wire [CGF_RS_NW-1:0] rs_cw_symbols;
  output wire [CH_BW-1:0] rs_cw_ones;
  output wire [CH_BW-1:0] rs_cw_zeros;

  // Powers of the terms, Lambda_i and Omega_i times alpha^(i(8c+1)) in cycle c
  reg [CH_PW-1:0] ch_lam;
  reg [CH_EW-1:0] ch_om;
  reg [CH_LW-1:0] ch_len;
  reg [CGF_RS_CW-1:0] ch_fec;

  // Matrices alpha^i (start), alpha^(8i) (next cycle) and alpha^(p*i) (lane p of the cycle)
  localparam [RS_TABLE_MAX*RS_MAT-1:0] CH_START = rs_cmat_table(1, CH_TAPS);
  localparam [RS_TABLE_MAX*RS_MAT-1:0] CH_ADV = rs_cmat_table(CH_P, CH_TAPS);

  function automatic [RS_TABLE_MAX*RS_MAT-1:0] ch_point_table;
    input integer count;
    integer n;
    begin
      ch_point_table = {RS_TABLE_MAX{{RS_MAT{1'b0}}}};
      for (n = 0; n < count; n = n + 1)
      ch_point_table[RS_MAT*n+:RS_MAT] = rs_cmat((n / CH_TAPS) * (n % CH_TAPS));
    end
  endfunction

  localparam [RS_TABLE_MAX*RS_MAT-1:0] CH_AT = ch_point_table(CH_P * CH_TAPS);

  reg [CGF_RS_M-1:0] ch_term;
  reg [CGF_RS_M-1:0] ch_lam_sum;
  reg [CGF_RS_M-1:0] ch_odd_sum;
  reg [CGF_RS_M-1:0] ch_om_sum;
  reg [CH_PW-1:0] ch_lam_start;
  reg [CH_EW-1:0] ch_om_start;
  reg [CH_PW-1:0] ch_lam_adv;
  reg [CH_EW-1:0] ch_om_adv;
  reg [CH_P*CGF_RS_M-1:0] ch_at_lam;
  reg [CH_P*CGF_RS_M-1:0] ch_at_odd;
  reg [CH_P*CGF_RS_M-1:0] ch_at_om;
  integer i;
  integer p;

  always @* begin
    for (i = 0; i < CH_TAPS; i = i + 1) begin
      ch_lam_start[CGF_RS_M*i+:CGF_RS_M] =
          rs_cmul(rs_chien_lambda[CGF_RS_M*i+:CGF_RS_M], CH_START[RS_MAT*i+:RS_MAT]);
      ch_lam_adv[CGF_RS_M*i+:CGF_RS_M] =
          rs_cmul(ch_lam[CGF_RS_M*i+:CGF_RS_M], CH_ADV[RS_MAT*i+:RS_MAT]);
    end
    for (i = 0; i < CGF_RS_T; i = i + 1) begin
      ch_om_start[CGF_RS_M*i+:CGF_RS_M] =
          rs_cmul(rs_chien_eval[CGF_RS_M*i+:CGF_RS_M], CH_START[RS_MAT*i+:RS_MAT]);
      ch_om_adv[CGF_RS_M*i+:CGF_RS_M] =
          rs_cmul(ch_om[CGF_RS_M*i+:CGF_RS_M], CH_ADV[RS_MAT*i+:RS_MAT]);
    end

    // Lambda, its odd part and Omega at the eight lanes of the cycle
    for (p = 0; p < CH_P; p = p + 1) begin
      ch_lam_sum = {CGF_RS_M{1'b0}};
      ch_odd_sum = {CGF_RS_M{1'b0}};
      ch_om_sum  = {CGF_RS_M{1'b0}};
      for (i = 0; i < CH_TAPS; i = i + 1) begin
        ch_term = rs_cmul(ch_lam[CGF_RS_M*i+:CGF_RS_M], CH_AT[RS_MAT*(CH_TAPS*p+i)+:RS_MAT]);
        ch_lam_sum = ch_lam_sum ^ ch_term;
        if (i % 2 == 1) ch_odd_sum = ch_odd_sum ^ ch_term;
        if (i < CGF_RS_T)
          ch_om_sum = ch_om_sum ^ rs_cmul(
            ch_om[CGF_RS_M*i+:CGF_RS_M], CH_AT[RS_MAT*(CH_TAPS*p+i)+:RS_MAT]
          );
      end
      ch_at_lam[CGF_RS_M*p+:CGF_RS_M] = ch_lam_sum;
      ch_at_odd[CGF_RS_M*p+:CGF_RS_M] = ch_odd_sum;
      ch_at_om[CGF_RS_M*p+:CGF_RS_M]  = ch_om_sum;
    end
  end

  // Roots of this cycle, lane 255 does not exist
  wire [CGF_RS_LW-1:0] ch_base = {rs_chien_cycle, {CH_XW{1'b0}}};
  reg [CH_P-1:0] ch_root;
  integer k;

  always @* begin
    for (k = 0; k < CH_P; k = k + 1)
    ch_root[k] = ch_at_lam[CGF_RS_M*k+:CGF_RS_M] == {CGF_RS_M{1'b0}} && {1'b0, ch_base} + k[CGF_RS_LW:0] < CH_LANES;
  end

  // Root list in lane order, each root at the count so far plus the roots below it
  reg [CGF_RS_NW-1:0] ch_count;
  reg [CGF_RS_T*CGF_RS_LW-1:0] ch_lane;
  reg [CGF_RS_T*CGF_RS_M-1:0] ch_num;
  reg [CGF_RS_T*CGF_RS_M-1:0] ch_den;
  reg [CGF_RS_T*CGF_RS_M-1:0] ch_value;
  reg [CH_BW-1:0] ch_ones;
  reg [CH_BW-1:0] ch_zeros;
  reg [CH_P*CGF_RS_NW-1:0] ch_slot;
  reg [CGF_RS_NW-1:0] ch_count_next;

  always @* begin
    ch_count_next = ch_count;
    for (k = 0; k < CH_P; k = k + 1) begin
      ch_slot[CGF_RS_NW*k+:CGF_RS_NW] = ch_count_next;
      if (ch_root[k]) ch_count_next = ch_count_next + 1'b1;
    end
  end

  // Entry of this Forney cycle, selected by the one-hot
  reg [CGF_RS_LW-1:0] ch_mag_lane;
  reg [CGF_RS_M-1:0] ch_mag_num;
  reg [CGF_RS_M-1:0] ch_mag_den;
  reg ch_mag_take;
  integer x;

  always @* begin
    ch_mag_lane = {CGF_RS_LW{1'b0}};
    ch_mag_num  = {CGF_RS_M{1'b0}};
    ch_mag_den  = {CGF_RS_M{1'b0}};
    ch_mag_take = 1'b0;
    for (x = 0; x < CGF_RS_T; x = x + 1) begin
      ch_mag_lane = ch_mag_lane | (ch_lane[CGF_RS_LW*x+:CGF_RS_LW] & {CGF_RS_LW{rs_forney_hot[x]}});
      ch_mag_num = ch_mag_num | (ch_num[CGF_RS_M*x+:CGF_RS_M] & {CGF_RS_M{rs_forney_hot[x]}});
      ch_mag_den = ch_mag_den | (ch_den[CGF_RS_M*x+:CGF_RS_M] & {CGF_RS_M{rs_forney_hot[x]}});
      ch_mag_take = ch_mag_take | (rs_forney_hot[x] && x[CGF_RS_NW-1:0] < ch_count);
    end
  end

  // Error value of the entry, and its bits against the received symbol in the FEC area
  wire [CGF_RS_M-1:0] ch_mag = rs_mul(ch_mag_num, cgf_gf8_inv_tab(ch_mag_den));
  wire ch_in_fec = ch_mag_lane >= CH_FIRST_FEC;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CGF_RS_LW-1:0] ch_fec_lane = ch_mag_lane - CH_FIRST_FEC;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CGF_RS_M-1:0] ch_rx = ch_in_fec ? ch_fec[CGF_RS_M*ch_fec_lane[CGF_RS_NW-1:0]+:CGF_RS_M] : {CGF_RS_M{1'b0}};
  wire [CGF_RS_M-1:0] ch_fec_mag = ch_in_fec ? ch_mag : {CGF_RS_M{1'b0}};
  reg [CH_BW-1:0] ch_mag_ones;
  reg [CH_BW-1:0] ch_mag_zeros;
  integer n;

  always @* begin
    ch_mag_ones  = {CH_BW{1'b0}};
    ch_mag_zeros = {CH_BW{1'b0}};
    for (n = 0; n < CGF_RS_M; n = n + 1) begin
      ch_mag_ones  = ch_mag_ones + {{(CH_BW - 1) {1'b0}}, ch_fec_mag[n] & ch_rx[n]};
      ch_mag_zeros = ch_mag_zeros + {{(CH_BW - 1) {1'b0}}, ch_fec_mag[n] & !ch_rx[n]};
    end
  end

  always @(posedge clk) begin
    if (rs_chien_load) begin
      ch_lam <= ch_lam_start;
      ch_om <= ch_om_start;
      ch_len <= rs_chien_len;
      ch_fec <= rs_chien_fec;
      ch_count <= {CGF_RS_NW{1'b0}};
      ch_value <= {(CGF_RS_T * CGF_RS_M) {1'b0}};
      ch_ones <= {CH_BW{1'b0}};
      ch_zeros <= {CH_BW{1'b0}};
    end

    // A ninth root cannot occur, because Lambda_0 is nonzero and the degree at most 8
    if (rs_chien_step) begin
      ch_lam <= ch_lam_adv;
      ch_om <= ch_om_adv;
      ch_count <= ch_count_next;
      for (k = 0; k < CH_P; k = k + 1) begin
        if (ch_root[k] && !ch_slot[CGF_RS_NW*k+CH_XW]) begin
          ch_lane[CGF_RS_LW*ch_slot[CGF_RS_NW*k+:CH_XW]+:CGF_RS_LW] <= ch_base + k[CGF_RS_LW-1:0];
          ch_num[CGF_RS_M*ch_slot[CGF_RS_NW*k+:CH_XW]+:CGF_RS_M] <= ch_at_om[CGF_RS_M*k+:CGF_RS_M];
          ch_den[CGF_RS_M*ch_slot[CGF_RS_NW*k+:CH_XW]+:CGF_RS_M] <= ch_at_odd[CGF_RS_M*k+:CGF_RS_M];
        end
      end
    end

    if (ch_mag_take) begin
      for (x = 0; x < CGF_RS_T; x = x + 1)
      if (rs_forney_hot[x]) ch_value[CGF_RS_M*x+:CGF_RS_M] <= ch_mag;
      ch_ones  <= ch_ones + ch_mag_ones;
      ch_zeros <= ch_zeros + ch_mag_zeros;
    end
  end

  // Verdict, no entries for an uncorrectable codeword
  assign rs_cw_uncorr = ch_len > CH_T || {1'b0, ch_count} != ch_len;

  genvar e;
  generate
    for (e = 0; e < CGF_RS_T; e = e + 1) begin : g_entry
      localparam [CGF_RS_NW-1:0] CH_E = e;
      assign rs_cw_valid[e] = !rs_cw_uncorr && CH_E < ch_count;
    end
  endgenerate

  assign rs_cw_lane = ch_lane;
  assign rs_cw_value = ch_value;
  assign rs_cw_symbols = rs_cw_uncorr ? {CGF_RS_NW{1'b0}} : ch_count;
  assign rs_cw_ones = rs_cw_uncorr ? {CH_BW{1'b0}} : ch_ones;
  assign rs_cw_zeros = rs_cw_uncorr ? {CH_BW{1'b0}} : ch_zeros;

endmodule
