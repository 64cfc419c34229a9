// RS frame row counts. Every word of the readout brings its received bits and the RS
// correction mask, and we count the corrected ones and zeros per lane. The lanes of a frame
// row are summed from the word that holds its lane 0 to the word that holds its lane 238, where
// the row's own counts from its record are added and the row leaves as one event.
module cgf_pm_rs (
    clk,
    rst_n,
    buf_pm_info_valid,
    buf_pm_info_data,
    buf_pm_rs_mask,
    buf_pm_rs_split,
    buf_pm_rs_start,
    buf_pm_rs_end,
    buf_pm_rs_row,
    buf_pm_rs_row_dec,
    buf_pm_rs_symbols,
    buf_pm_rs_corr,
    buf_pm_rs_uncorr,
    buf_pm_rs_fec_ones,
    buf_pm_rs_fec_zeros,
    pm_row_valid_q,
    pm_row_dec_q,
    pm_row_ones_q,
    pm_row_zeros_q,
    pm_row_symbols_q,
    pm_row_corr_q,
    pm_row_uncorr_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = CGF_WLANES;
  localparam integer LANE_BITS = CGF_LANE;
  localparam integer LANE_CW = 8;
  localparam integer SPLIT_W = 3;
  localparam integer BIT_W = 16;
  localparam integer FEC_W = 11;
  localparam integer SYM_W = 8;
  localparam integer CW_W = 5;
  localparam integer ROW_W = 1 + SYM_W + 2 * CW_W + 2 * FEC_W;

  input wire clk;
  input wire rst_n;
  input wire buf_pm_info_valid;
  input wire [CGF_WORD-1:0] buf_pm_info_data;
  input wire [CGF_WORD-1:0] buf_pm_rs_mask;
  input wire [SPLIT_W-1:0] buf_pm_rs_split;
  input wire buf_pm_rs_start;
  input wire buf_pm_rs_end;
  input wire buf_pm_rs_row;
  input wire buf_pm_rs_row_dec;
  input wire [SYM_W-1:0] buf_pm_rs_symbols;
  input wire [CW_W-1:0] buf_pm_rs_corr;
  input wire [CW_W-1:0] buf_pm_rs_uncorr;
  input wire [FEC_W-1:0] buf_pm_rs_fec_ones;
  input wire [FEC_W-1:0] buf_pm_rs_fec_zeros;
  output reg pm_row_valid_q;
  output reg pm_row_dec_q;
  output reg [BIT_W-1:0] pm_row_ones_q;
  output reg [BIT_W-1:0] pm_row_zeros_q;
  output reg [SYM_W-1:0] pm_row_symbols_q;
  output reg [CW_W-1:0] pm_row_corr_q;
  output reg [CW_W-1:0] pm_row_uncorr_q;

  // Stage 1: corrected ones and zeros of the word
  reg [4:1] pm_rs_valid_s;
  reg [CGF_WORD-1:0] pm_rs_ones_s1;
  reg [CGF_WORD-1:0] pm_rs_zeros_s1;
  reg [SPLIT_W-1:0] pm_rs_split_s[1:4];
  reg [4:1] pm_rs_start_s;
  reg [4:1] pm_rs_end_s;
  reg [4:1] pm_rs_row_s;
  reg [ROW_W-1:0] pm_rs_fields_s[1:4];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_rs_valid_s <= 4'd0;
    end else begin
      pm_rs_valid_s <= {pm_rs_valid_s[3:1], buf_pm_info_valid};
    end
  end

  always @(posedge clk) begin
    pm_rs_ones_s1 <= buf_pm_info_data & buf_pm_rs_mask;
    pm_rs_zeros_s1 <= ~buf_pm_info_data & buf_pm_rs_mask;
    pm_rs_split_s[1] <= buf_pm_rs_split;
    pm_rs_start_s <= {pm_rs_start_s[3:1], buf_pm_rs_start};
    pm_rs_end_s <= {pm_rs_end_s[3:1], buf_pm_rs_end};
    pm_rs_row_s <= {pm_rs_row_s[3:1], buf_pm_rs_row};
    pm_rs_fields_s[1] <= {
      buf_pm_rs_row_dec,
      buf_pm_rs_symbols,
      buf_pm_rs_corr,
      buf_pm_rs_uncorr,
      buf_pm_rs_fec_ones,
      buf_pm_rs_fec_zeros
    };
    for (k = 2; k <= 4; k = k + 1) begin
      pm_rs_split_s[k]  <= pm_rs_split_s[k-1];
      pm_rs_fields_s[k] <= pm_rs_fields_s[k-1];
    end
  end

  // Stages 2 to 4: counts per lane, lane 0 in the top bits
  wire [LANES*LANE_CW-1:0] pm_rs_lane_ones_s4;
  wire [LANES*LANE_CW-1:0] pm_rs_lane_zeros_s4;

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      cgf_pm_popcnt #(
          .WIDTH(LANE_BITS)
      ) u_ones (
          .clk           (clk),
          .pm_pc_in      (pm_rs_ones_s1[CGF_WORD-1-LANE_BITS*j-:LANE_BITS]),
          .pm_pc_count_s3(pm_rs_lane_ones_s4[j*LANE_CW+:LANE_CW])
      );

      cgf_pm_popcnt #(
          .WIDTH(LANE_BITS)
      ) u_zeros (
          .clk           (clk),
          .pm_pc_in      (pm_rs_zeros_s1[CGF_WORD-1-LANE_BITS*j-:LANE_BITS]),
          .pm_pc_count_s3(pm_rs_lane_zeros_s4[j*LANE_CW+:LANE_CW])
      );
    end
  endgenerate

  // Stage 4: lanes before the split close the word's first row, the rest open the next one
  reg [BIT_W-1:0] first_ones;
  reg [BIT_W-1:0] first_zeros;
  reg [BIT_W-1:0] rest_ones;
  reg [BIT_W-1:0] rest_zeros;
  integer n;

  always @* begin
    first_ones  = {BIT_W{1'b0}};
    first_zeros = {BIT_W{1'b0}};
    rest_ones   = {BIT_W{1'b0}};
    rest_zeros  = {BIT_W{1'b0}};
    for (n = 0; n < LANES; n = n + 1) begin
      if (n < pm_rs_split_s[4]) begin
        first_ones  = first_ones + {{(BIT_W - LANE_CW) {1'b0}}, pm_rs_lane_ones_s4[n*LANE_CW+:LANE_CW]};
        first_zeros = first_zeros + {{(BIT_W - LANE_CW) {1'b0}}, pm_rs_lane_zeros_s4[n*LANE_CW+:LANE_CW]};
      end else begin
        rest_ones  = rest_ones + {{(BIT_W - LANE_CW) {1'b0}}, pm_rs_lane_ones_s4[n*LANE_CW+:LANE_CW]};
        rest_zeros = rest_zeros + {{(BIT_W - LANE_CW) {1'b0}}, pm_rs_lane_zeros_s4[n*LANE_CW+:LANE_CW]};
      end
    end
  end

  // Open row sums
  reg [BIT_W-1:0] pm_rs_acc_ones_q;
  reg [BIT_W-1:0] pm_rs_acc_zeros_q;

  wire [BIT_W-1:0] base_ones = pm_rs_start_s[4] ? {BIT_W{1'b0}} : pm_rs_acc_ones_q;
  wire [BIT_W-1:0] base_zeros = pm_rs_start_s[4] ? {BIT_W{1'b0}} : pm_rs_acc_zeros_q;
  wire [BIT_W-1:0] row_ones = base_ones + first_ones;
  wire [BIT_W-1:0] row_zeros = base_zeros + first_zeros;
  wire close_s4 = pm_rs_valid_s[4] && pm_rs_end_s[4];

  wire row_dec_s4 = pm_rs_fields_s[4][ROW_W-1];
  wire [SYM_W-1:0] row_symbols_s4 = pm_rs_fields_s[4][2*FEC_W+2*CW_W+:SYM_W];
  wire [CW_W-1:0] row_corr_s4 = pm_rs_fields_s[4][2*FEC_W+CW_W+:CW_W];
  wire [CW_W-1:0] row_uncorr_s4 = pm_rs_fields_s[4][2*FEC_W+:CW_W];
  wire [FEC_W-1:0] row_fec_ones_s4 = pm_rs_fields_s[4][FEC_W+:FEC_W];
  wire [FEC_W-1:0] row_fec_zeros_s4 = pm_rs_fields_s[4][0+:FEC_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_rs_acc_ones_q  <= {BIT_W{1'b0}};
      pm_rs_acc_zeros_q <= {BIT_W{1'b0}};
    end else if (pm_rs_valid_s[4]) begin
      pm_rs_acc_ones_q  <= pm_rs_end_s[4] ? rest_ones : row_ones;
      pm_rs_acc_zeros_q <= pm_rs_end_s[4] ? rest_zeros : row_zeros;
    end
  end

  // Stage 5: one event per counted frame row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_row_valid_q <= 1'b0;
    end else begin
      pm_row_valid_q <= close_s4 && pm_rs_row_s[4];
    end
  end

  always @(posedge clk) begin
    pm_row_dec_q     <= row_dec_s4;
    pm_row_ones_q    <= row_ones + {{(BIT_W - FEC_W) {1'b0}}, row_fec_ones_s4};
    pm_row_zeros_q   <= row_zeros + {{(BIT_W - FEC_W) {1'b0}}, row_fec_zeros_s4};
    pm_row_symbols_q <= row_symbols_s4;
    pm_row_corr_q    <= row_corr_s4;
    pm_row_uncorr_q  <= row_uncorr_s4;
  end

endmodule
