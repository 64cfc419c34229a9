// Performance monitoring. Per block slot we add up the corrected ones and zeros of every code
// bit the buffer compares (info words at readout, row parity with each row fetch, column parity
// after the readout) and hand out one result per block. Results of decoded blocks and RS frame
// rows (summed by cgf_pm_rs) go into interval counters that are latched at every PM tick, and
// the SD and SF states are judged on the interval just closed against thresholds scaled by the
// code bits.
module cgf_pm (
    clk,
    rst_n,
    pm_tick,
    buf_pm_start,
    buf_pm_start_slot,
    buf_pm_info_valid,
    buf_pm_info_slot,
    buf_pm_info_data,
    buf_pm_info_mask,
    buf_pm_rpar_valid,
    buf_pm_rpar_slot,
    buf_pm_rpar_data,
    buf_pm_rpar_mask,
    buf_pm_cpar_valid,
    buf_pm_cpar_slot,
    buf_pm_cpar_data,
    buf_pm_cpar_mask,
    buf_pm_done,
    buf_pm_done_slot,
    buf_pm_done_decoded,
    buf_pm_done_uncorr,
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
    csr_pm_sd_thr,
    csr_pm_sf_thr,
    pm_lat_valid,
    pm_lat_ones,
    pm_lat_zeros,
    pm_lat_blocks,
    pm_lat_uncorr,
    pm_lat_rs_symbols,
    pm_lat_rs_corr,
    pm_lat_rs_uncorr,
    pm_lat_rs_rows,
    pm_sd,
    pm_sf
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam integer PAR_W = 32;
  localparam integer CNT_W = 32;
  localparam integer BLK_W = 21;
  localparam integer INFO_CW = 10;
  localparam integer PAR_CW = 6;
  localparam integer THR_W = 32;
  localparam integer BITS_W = 40;
  localparam integer BUDGET_W = 72;
  localparam integer RS_BIT_W = 16;
  localparam integer RS_FEC_W = 11;
  localparam integer RS_SYM_W = 8;
  localparam integer RS_CW_W = 5;

  // Intervals in a row below a threshold before SD or SF clears
  localparam [1:0] CLEAR_RUN = 2'd3;

  // Cycles from the buffer's block done to the result, covering the parity popcount
  localparam integer DONE_DELAY = 3;

  input wire clk;
  input wire rst_n;
  input wire pm_tick;
  input wire buf_pm_start;
  input wire [SLOT_W-1:0] buf_pm_start_slot;
  input wire buf_pm_info_valid;
  input wire [SLOT_W-1:0] buf_pm_info_slot;
  input wire [CGF_WORD-1:0] buf_pm_info_data;
  input wire [CGF_WORD-1:0] buf_pm_info_mask;
  input wire buf_pm_rpar_valid;
  input wire [SLOT_W-1:0] buf_pm_rpar_slot;
  input wire [PAR_W-1:0] buf_pm_rpar_data;
  input wire [PAR_W-1:0] buf_pm_rpar_mask;
  input wire buf_pm_cpar_valid;
  input wire [SLOT_W-1:0] buf_pm_cpar_slot;
  input wire [PAR_W-1:0] buf_pm_cpar_data;
  input wire [PAR_W-1:0] buf_pm_cpar_mask;
  input wire buf_pm_done;
  input wire [SLOT_W-1:0] buf_pm_done_slot;
  input wire buf_pm_done_decoded;
  input wire buf_pm_done_uncorr;
  input wire [CGF_WORD-1:0] buf_pm_rs_mask;
  input wire [2:0] buf_pm_rs_split;
  input wire buf_pm_rs_start;
  input wire buf_pm_rs_end;
  input wire buf_pm_rs_row;
  input wire buf_pm_rs_row_dec;
  input wire [RS_SYM_W-1:0] buf_pm_rs_symbols;
  input wire [RS_CW_W-1:0] buf_pm_rs_corr;
  input wire [RS_CW_W-1:0] buf_pm_rs_uncorr;
  input wire [RS_FEC_W-1:0] buf_pm_rs_fec_ones;
  input wire [RS_FEC_W-1:0] buf_pm_rs_fec_zeros;
  input wire [THR_W-1:0] csr_pm_sd_thr;
  input wire [THR_W-1:0] csr_pm_sf_thr;
  output reg pm_lat_valid;
  output reg [CNT_W-1:0] pm_lat_ones;
  output reg [CNT_W-1:0] pm_lat_zeros;
  output reg [CNT_W-1:0] pm_lat_blocks;
  output reg [CNT_W-1:0] pm_lat_uncorr;
  output reg [CNT_W-1:0] pm_lat_rs_symbols;
  output reg [CNT_W-1:0] pm_lat_rs_corr;
  output reg [CNT_W-1:0] pm_lat_rs_uncorr;
  output reg [CNT_W-1:0] pm_lat_rs_rows;
  output reg pm_sd;
  output reg pm_sf;

  function [PAR_CW-1:0] popcount32;
    input [PAR_W-1:0] bits;
    integer k;
    begin
      popcount32 = {PAR_CW{1'b0}};
      for (k = 0; k < PAR_W; k = k + 1) popcount32 = popcount32 + {{(PAR_CW - 1) {1'b0}}, bits[k]};
    end
  endfunction

  function [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] count;
    input [CNT_W-1:0] step;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {1'b0, step};
      sat_add = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  endfunction

  // Info words
  reg pm_info_valid_s1;
  reg [SLOT_W-1:0] pm_info_slot_s1;
  reg [CGF_WORD-1:0] pm_info_ones_s1;
  reg [CGF_WORD-1:0] pm_info_zeros_s1;
  reg [3:2] pm_info_valid_s;
  reg [SLOT_W-1:0] pm_info_slot_s2;
  reg [SLOT_W-1:0] pm_info_slot_s3;
  reg pm_info_valid_s4;
  reg [SLOT_W-1:0] pm_info_slot_s4;
  wire [INFO_CW-1:0] pm_info_ones_s4;
  wire [INFO_CW-1:0] pm_info_zeros_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_info_valid_s1 <= 1'b0;
      pm_info_valid_s  <= 2'd0;
      pm_info_valid_s4 <= 1'b0;
    end else begin
      pm_info_valid_s1 <= buf_pm_info_valid;
      pm_info_valid_s  <= {pm_info_valid_s[2], pm_info_valid_s1};
      pm_info_valid_s4 <= pm_info_valid_s[3];
    end
  end

  always @(posedge clk) begin
    pm_info_slot_s1  <= buf_pm_info_slot;
    pm_info_ones_s1  <= buf_pm_info_data & buf_pm_info_mask;
    pm_info_zeros_s1 <= ~buf_pm_info_data & buf_pm_info_mask;
    pm_info_slot_s2  <= pm_info_slot_s1;
    pm_info_slot_s3  <= pm_info_slot_s2;
    pm_info_slot_s4  <= pm_info_slot_s3;
  end

  cgf_pm_popcnt #(
      .WIDTH(CGF_WORD)
  ) u_info_ones (
      .clk           (clk),
      .pm_pc_in      (pm_info_ones_s1),
      .pm_pc_count_s3(pm_info_ones_s4)
  );

  cgf_pm_popcnt #(
      .WIDTH(CGF_WORD)
  ) u_info_zeros (
      .clk           (clk),
      .pm_pc_in      (pm_info_zeros_s1),
      .pm_pc_count_s3(pm_info_zeros_s4)
  );

  // Row and column parity
  reg pm_rpar_valid_s1;
  reg [SLOT_W-1:0] pm_rpar_slot_s1;
  reg [PAR_CW-1:0] pm_rpar_ones_s1;
  reg [PAR_CW-1:0] pm_rpar_zeros_s1;
  reg pm_cpar_valid_s1;
  reg [SLOT_W-1:0] pm_cpar_slot_s1;
  reg [PAR_CW-1:0] pm_cpar_ones_s1;
  reg [PAR_CW-1:0] pm_cpar_zeros_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_rpar_valid_s1 <= 1'b0;
      pm_cpar_valid_s1 <= 1'b0;
    end else begin
      pm_rpar_valid_s1 <= buf_pm_rpar_valid;
      pm_cpar_valid_s1 <= buf_pm_cpar_valid;
    end
  end

  always @(posedge clk) begin
    pm_rpar_slot_s1  <= buf_pm_rpar_slot;
    pm_rpar_ones_s1  <= popcount32(buf_pm_rpar_data & buf_pm_rpar_mask);
    pm_rpar_zeros_s1 <= popcount32(~buf_pm_rpar_data & buf_pm_rpar_mask);
    pm_cpar_slot_s1  <= buf_pm_cpar_slot;
    pm_cpar_ones_s1  <= popcount32(buf_pm_cpar_data & buf_pm_cpar_mask);
    pm_cpar_zeros_s1 <= popcount32(~buf_pm_cpar_data & buf_pm_cpar_mask);
  end

  // Block sums per slot, cleared when the readout of a new block starts
  wire [CGF_SLOTS*BLK_W-1:0] pm_slot_ones;
  wire [CGF_SLOTS*BLK_W-1:0] pm_slot_zeros;

  genvar s;
  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT = s[SLOT_W-1:0];

      wire pm_take_info = pm_info_valid_s4 && (pm_info_slot_s4 == SLOT);
      wire pm_take_rpar = pm_rpar_valid_s1 && (pm_rpar_slot_s1 == SLOT);
      wire pm_take_cpar = pm_cpar_valid_s1 && (pm_cpar_slot_s1 == SLOT);
      wire [BLK_W-1:0] pm_add_ones =
          (pm_take_info ? {{(BLK_W - INFO_CW) {1'b0}}, pm_info_ones_s4} : {BLK_W{1'b0}}) +
          (pm_take_rpar ? {{(BLK_W - PAR_CW) {1'b0}}, pm_rpar_ones_s1} : {BLK_W{1'b0}}) +
          (pm_take_cpar ? {{(BLK_W - PAR_CW) {1'b0}}, pm_cpar_ones_s1} : {BLK_W{1'b0}});
      wire [BLK_W-1:0] pm_add_zeros =
          (pm_take_info ? {{(BLK_W - INFO_CW) {1'b0}}, pm_info_zeros_s4} : {BLK_W{1'b0}}) +
          (pm_take_rpar ? {{(BLK_W - PAR_CW) {1'b0}}, pm_rpar_zeros_s1} : {BLK_W{1'b0}}) +
          (pm_take_cpar ? {{(BLK_W - PAR_CW) {1'b0}}, pm_cpar_zeros_s1} : {BLK_W{1'b0}});
      reg [BLK_W-1:0] pm_ones_q;
      reg [BLK_W-1:0] pm_zeros_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pm_ones_q  <= {BLK_W{1'b0}};
          pm_zeros_q <= {BLK_W{1'b0}};
        end else if (buf_pm_start && (buf_pm_start_slot == SLOT)) begin
          pm_ones_q  <= {BLK_W{1'b0}};
          pm_zeros_q <= {BLK_W{1'b0}};
        end else begin
          pm_ones_q  <= pm_ones_q + pm_add_ones;
          pm_zeros_q <= pm_zeros_q + pm_add_zeros;
        end
      end

      assign pm_slot_ones[s*BLK_W+:BLK_W]  = pm_ones_q;
      assign pm_slot_zeros[s*BLK_W+:BLK_W] = pm_zeros_q;
    end
  endgenerate

  // Block result, once the last column parity compare has been added
  reg [DONE_DELAY-1:0] pm_done_s;
  reg [SLOT_W-1:0] pm_done_slot_s[0:DONE_DELAY-1];
  reg [DONE_DELAY-1:0] pm_done_decoded_s;
  reg [DONE_DELAY-1:0] pm_done_uncorr_s;
  reg pm_blk_valid_q;
  // Slot of the result, for the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [SLOT_W-1:0] pm_blk_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BLK_W-1:0] pm_blk_ones_q;
  reg [BLK_W-1:0] pm_blk_zeros_q;
  reg pm_blk_decoded_q;
  reg pm_blk_uncorr_q;
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_done_s <= {DONE_DELAY{1'b0}};
      pm_blk_valid_q <= 1'b0;
    end else begin
      pm_done_s <= {pm_done_s[DONE_DELAY-2:0], buf_pm_done};
      pm_blk_valid_q <= pm_done_s[DONE_DELAY-1];
    end
  end

  always @(posedge clk) begin
    pm_done_slot_s[0] <= buf_pm_done_slot;
    for (d = 1; d < DONE_DELAY; d = d + 1) pm_done_slot_s[d] <= pm_done_slot_s[d-1];
    pm_done_decoded_s <= {pm_done_decoded_s[DONE_DELAY-2:0], buf_pm_done_decoded};
    pm_done_uncorr_s <= {pm_done_uncorr_s[DONE_DELAY-2:0], buf_pm_done_uncorr};
    pm_blk_slot_q <= pm_done_slot_s[DONE_DELAY-1];
    pm_blk_ones_q <= pm_slot_ones[pm_done_slot_s[DONE_DELAY-1]*BLK_W+:BLK_W];
    pm_blk_zeros_q <= pm_slot_zeros[pm_done_slot_s[DONE_DELAY-1]*BLK_W+:BLK_W];
    pm_blk_decoded_q <= pm_done_decoded_s[DONE_DELAY-1];
    pm_blk_uncorr_q <= pm_done_uncorr_s[DONE_DELAY-1];
  end

  // RS frame rows
  wire rs_pm_valid;
  wire rs_pm_dec;
  wire [RS_BIT_W-1:0] rs_pm_ones;
  wire [RS_BIT_W-1:0] rs_pm_zeros;
  wire [RS_SYM_W-1:0] rs_pm_symbols;
  wire [RS_CW_W-1:0] rs_pm_corr;
  wire [RS_CW_W-1:0] rs_pm_uncorr;

  cgf_pm_rs u_rs (
      .clk                (clk),
      .rst_n              (rst_n),
      .buf_pm_info_valid  (buf_pm_info_valid),
      .buf_pm_info_data   (buf_pm_info_data),
      .buf_pm_rs_mask     (buf_pm_rs_mask),
      .buf_pm_rs_split    (buf_pm_rs_split),
      .buf_pm_rs_start    (buf_pm_rs_start),
      .buf_pm_rs_end      (buf_pm_rs_end),
      .buf_pm_rs_row      (buf_pm_rs_row),
      .buf_pm_rs_row_dec  (buf_pm_rs_row_dec),
      .buf_pm_rs_symbols  (buf_pm_rs_symbols),
      .buf_pm_rs_corr     (buf_pm_rs_corr),
      .buf_pm_rs_uncorr   (buf_pm_rs_uncorr),
      .buf_pm_rs_fec_ones (buf_pm_rs_fec_ones),
      .buf_pm_rs_fec_zeros(buf_pm_rs_fec_zeros),
      .pm_row_valid_q     (rs_pm_valid),
      .pm_row_dec_q       (rs_pm_dec),
      .pm_row_ones_q      (rs_pm_ones),
      .pm_row_zeros_q     (rs_pm_zeros),
      .pm_row_symbols_q   (rs_pm_symbols),
      .pm_row_corr_q      (rs_pm_corr),
      .pm_row_uncorr_q    (rs_pm_uncorr)
  );

  // Events of this cycle. A row that was not RS decoded (rows 0 to 17 of the first RS block)
  // adds only its uncorrectable codewords.
  wire pm_ev_blk = pm_blk_valid_q && pm_blk_decoded_q;
  wire pm_ev_rs = rs_pm_valid;
  wire pm_ev_row = rs_pm_valid && rs_pm_dec;

  wire [CNT_W-1:0] pm_inc_ones = (pm_ev_blk ? {{(CNT_W - BLK_W) {1'b0}}, pm_blk_ones_q} : {CNT_W{1'b0}}) +
      (pm_ev_rs ? {{(CNT_W - RS_BIT_W) {1'b0}}, rs_pm_ones} : {CNT_W{1'b0}});
  wire [CNT_W-1:0] pm_inc_zeros = (pm_ev_blk ? {{(CNT_W - BLK_W) {1'b0}}, pm_blk_zeros_q} : {CNT_W{1'b0}}) +
      (pm_ev_rs ? {{(CNT_W - RS_BIT_W) {1'b0}}, rs_pm_zeros} : {CNT_W{1'b0}});
  wire [CNT_W-1:0] pm_inc_blocks = {{(CNT_W - 1) {1'b0}}, pm_ev_blk};
  wire [CNT_W-1:0] pm_inc_uncorr = {{(CNT_W - 1) {1'b0}}, pm_ev_blk && pm_blk_uncorr_q};
  wire [CNT_W-1:0] pm_inc_rs_symbols = pm_ev_rs ? {{(CNT_W - RS_SYM_W) {1'b0}}, rs_pm_symbols} :
      {CNT_W{1'b0}};
  wire [CNT_W-1:0] pm_inc_rs_corr = pm_ev_rs ? {{(CNT_W - RS_CW_W) {1'b0}}, rs_pm_corr} :
      {CNT_W{1'b0}};
  wire [CNT_W-1:0] pm_inc_rs_uncorr = pm_ev_rs ? {{(CNT_W - RS_CW_W) {1'b0}}, rs_pm_uncorr} :
      {CNT_W{1'b0}};
  wire [CNT_W-1:0] pm_inc_rs_rows = {{(CNT_W - 1) {1'b0}}, pm_ev_row};

  // Interval counters. An event in the tick cycle goes into the latched values.
  reg [CNT_W-1:0] pm_ones_q;
  reg [CNT_W-1:0] pm_zeros_q;
  reg [CNT_W-1:0] pm_blocks_q;
  reg [CNT_W-1:0] pm_uncorr_q;
  reg [CNT_W-1:0] pm_rs_symbols_q;
  reg [CNT_W-1:0] pm_rs_corr_q;
  reg [CNT_W-1:0] pm_rs_uncorr_q;
  reg [CNT_W-1:0] pm_rs_rows_q;

  wire [CNT_W-1:0] pm_ones_next = sat_add(pm_ones_q, pm_inc_ones);
  wire [CNT_W-1:0] pm_zeros_next = sat_add(pm_zeros_q, pm_inc_zeros);
  wire [CNT_W-1:0] pm_blocks_next = sat_add(pm_blocks_q, pm_inc_blocks);
  wire [CNT_W-1:0] pm_uncorr_next = sat_add(pm_uncorr_q, pm_inc_uncorr);
  wire [CNT_W-1:0] pm_rs_symbols_next = sat_add(pm_rs_symbols_q, pm_inc_rs_symbols);
  wire [CNT_W-1:0] pm_rs_corr_next = sat_add(pm_rs_corr_q, pm_inc_rs_corr);
  wire [CNT_W-1:0] pm_rs_uncorr_next = sat_add(pm_rs_uncorr_q, pm_inc_rs_uncorr);
  wire [CNT_W-1:0] pm_rs_rows_next = sat_add(pm_rs_rows_q, pm_inc_rs_rows);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_ones_q <= {CNT_W{1'b0}};
      pm_zeros_q <= {CNT_W{1'b0}};
      pm_blocks_q <= {CNT_W{1'b0}};
      pm_uncorr_q <= {CNT_W{1'b0}};
      pm_rs_symbols_q <= {CNT_W{1'b0}};
      pm_rs_corr_q <= {CNT_W{1'b0}};
      pm_rs_uncorr_q <= {CNT_W{1'b0}};
      pm_rs_rows_q <= {CNT_W{1'b0}};
      pm_lat_ones <= {CNT_W{1'b0}};
      pm_lat_zeros <= {CNT_W{1'b0}};
      pm_lat_blocks <= {CNT_W{1'b0}};
      pm_lat_uncorr <= {CNT_W{1'b0}};
      pm_lat_rs_symbols <= {CNT_W{1'b0}};
      pm_lat_rs_corr <= {CNT_W{1'b0}};
      pm_lat_rs_uncorr <= {CNT_W{1'b0}};
      pm_lat_rs_rows <= {CNT_W{1'b0}};
    end else if (pm_tick) begin
      pm_ones_q <= {CNT_W{1'b0}};
      pm_zeros_q <= {CNT_W{1'b0}};
      pm_blocks_q <= {CNT_W{1'b0}};
      pm_uncorr_q <= {CNT_W{1'b0}};
      pm_rs_symbols_q <= {CNT_W{1'b0}};
      pm_rs_corr_q <= {CNT_W{1'b0}};
      pm_rs_uncorr_q <= {CNT_W{1'b0}};
      pm_rs_rows_q <= {CNT_W{1'b0}};
      pm_lat_ones <= pm_ones_next;
      pm_lat_zeros <= pm_zeros_next;
      pm_lat_blocks <= pm_blocks_next;
      pm_lat_uncorr <= pm_uncorr_next;
      pm_lat_rs_symbols <= pm_rs_symbols_next;
      pm_lat_rs_corr <= pm_rs_corr_next;
      pm_lat_rs_uncorr <= pm_rs_uncorr_next;
      pm_lat_rs_rows <= pm_rs_rows_next;
    end else begin
      pm_ones_q <= pm_ones_next;
      pm_zeros_q <= pm_zeros_next;
      pm_blocks_q <= pm_blocks_next;
      pm_uncorr_q <= pm_uncorr_next;
      pm_rs_symbols_q <= pm_rs_symbols_next;
      pm_rs_corr_q <= pm_rs_corr_next;
      pm_rs_uncorr_q <= pm_rs_uncorr_next;
      pm_rs_rows_q <= pm_rs_rows_next;
    end
  end

  // Threshold budgets per block and per RS frame row, T x 1,039,214 and T x 32,640 by shifts
  reg  [BUDGET_W-1:0] pm_sd_blk_a;
  reg  [BUDGET_W-1:0] pm_sd_blk_b;
  reg  [BUDGET_W-1:0] pm_sf_blk_a;
  reg  [BUDGET_W-1:0] pm_sf_blk_b;
  reg  [BUDGET_W-1:0] pm_sd_row;
  reg  [BUDGET_W-1:0] pm_sf_row;
  reg  [BUDGET_W-1:0] pm_sd_blk;
  reg  [BUDGET_W-1:0] pm_sf_blk;

  wire [BUDGET_W-1:0] pm_sd_wide = {{(BUDGET_W - THR_W) {1'b0}}, csr_pm_sd_thr};
  wire [BUDGET_W-1:0] pm_sf_wide = {{(BUDGET_W - THR_W) {1'b0}}, csr_pm_sf_thr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_sd_blk_a <= {BUDGET_W{1'b0}};
      pm_sd_blk_b <= {BUDGET_W{1'b0}};
      pm_sf_blk_a <= {BUDGET_W{1'b0}};
      pm_sf_blk_b <= {BUDGET_W{1'b0}};
      pm_sd_row   <= {BUDGET_W{1'b0}};
      pm_sf_row   <= {BUDGET_W{1'b0}};
      pm_sd_blk   <= {BUDGET_W{1'b0}};
      pm_sf_blk   <= {BUDGET_W{1'b0}};
    end else begin
      pm_sd_blk_a <= (pm_sd_wide << 20) - (pm_sd_wide << 13) - (pm_sd_wide << 10);
      pm_sd_blk_b <= (pm_sd_wide << 7) + (pm_sd_wide << 4) + (pm_sd_wide << 1);
      pm_sf_blk_a <= (pm_sf_wide << 20) - (pm_sf_wide << 13) - (pm_sf_wide << 10);
      pm_sf_blk_b <= (pm_sf_wide << 7) + (pm_sf_wide << 4) + (pm_sf_wide << 1);
      pm_sd_row   <= (pm_sd_wide << 15) - (pm_sd_wide << 7);
      pm_sf_row   <= (pm_sf_wide << 15) - (pm_sf_wide << 7);
      pm_sd_blk   <= pm_sd_blk_a - pm_sd_blk_b;
      pm_sf_blk   <= pm_sf_blk_a - pm_sf_blk_b;
    end
  end

  // Interval totals for SD and SF: corrected bits, budgets and whether anything was counted
  reg [BITS_W-1:0] pm_bits_q;
  reg [BUDGET_W-1:0] pm_sd_budget_q;
  reg [BUDGET_W-1:0] pm_sf_budget_q;
  reg pm_any_q;

  wire [BITS_W:0] pm_bits_sum = {1'b0, pm_bits_q} +
      {{(BITS_W + 1 - CNT_W) {1'b0}}, pm_inc_ones} + {{(BITS_W + 1 - CNT_W) {1'b0}}, pm_inc_zeros};
  wire [BITS_W-1:0] pm_bits_next = pm_bits_sum[BITS_W] ? {BITS_W{1'b1}} : pm_bits_sum[BITS_W-1:0];
  wire [BUDGET_W:0] pm_sd_sum = {1'b0, pm_sd_budget_q} +
      {1'b0, pm_ev_blk ? pm_sd_blk : {BUDGET_W{1'b0}}} + {1'b0, pm_ev_row ? pm_sd_row : {BUDGET_W{1'b0}}};
  wire [BUDGET_W:0] pm_sf_sum = {1'b0, pm_sf_budget_q} +
      {1'b0, pm_ev_blk ? pm_sf_blk : {BUDGET_W{1'b0}}} + {1'b0, pm_ev_row ? pm_sf_row : {BUDGET_W{1'b0}}};
  wire [BUDGET_W-1:0] pm_sd_next = pm_sd_sum[BUDGET_W] ? {BUDGET_W{1'b1}} : pm_sd_sum[BUDGET_W-1:0];
  wire [BUDGET_W-1:0] pm_sf_next = pm_sf_sum[BUDGET_W] ? {BUDGET_W{1'b1}} : pm_sf_sum[BUDGET_W-1:0];
  wire pm_any_next = pm_any_q || pm_ev_blk || pm_ev_row;

  reg pm_close_q;
  reg [BITS_W-1:0] pm_close_bits_q;
  reg [BUDGET_W-1:0] pm_close_sd_q;
  reg [BUDGET_W-1:0] pm_close_sf_q;
  reg pm_close_any_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_bits_q <= {BITS_W{1'b0}};
      pm_sd_budget_q <= {BUDGET_W{1'b0}};
      pm_sf_budget_q <= {BUDGET_W{1'b0}};
      pm_any_q <= 1'b0;
      pm_close_q <= 1'b0;
      pm_close_bits_q <= {BITS_W{1'b0}};
      pm_close_sd_q <= {BUDGET_W{1'b0}};
      pm_close_sf_q <= {BUDGET_W{1'b0}};
      pm_close_any_q <= 1'b0;
    end else begin
      pm_close_q <= pm_tick;
      if (pm_tick) begin
        pm_bits_q <= {BITS_W{1'b0}};
        pm_sd_budget_q <= {BUDGET_W{1'b0}};
        pm_sf_budget_q <= {BUDGET_W{1'b0}};
        pm_any_q <= 1'b0;
        pm_close_bits_q <= pm_bits_next;
        pm_close_sd_q <= pm_sd_next;
        pm_close_sf_q <= pm_sf_next;
        pm_close_any_q <= pm_any_next;
      end else begin
        pm_bits_q <= pm_bits_next;
        pm_sd_budget_q <= pm_sd_next;
        pm_sf_budget_q <= pm_sf_next;
        pm_any_q <= pm_any_next;
      end
    end
  end

  // SD and SF on the closed interval
  wire [BUDGET_W-1:0] pm_close_scaled = {pm_close_bits_q, {(BUDGET_W - BITS_W) {1'b0}}};
  wire pm_over_sd = pm_close_scaled >= pm_close_sd_q;
  wire pm_over_sf = pm_close_scaled >= pm_close_sf_q;
  reg [1:0] pm_sd_run_q;
  reg [1:0] pm_sf_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_lat_valid <= 1'b0;
      pm_sd <= 1'b0;
      pm_sf <= 1'b0;
      pm_sd_run_q <= 2'd0;
      pm_sf_run_q <= 2'd0;
    end else begin
      pm_lat_valid <= pm_close_q;
      if (pm_close_q && pm_close_any_q) begin
        if (pm_over_sd) begin
          pm_sd <= 1'b1;
          pm_sd_run_q <= 2'd0;
        end else if (pm_sd) begin
          pm_sd_run_q <= pm_sd_run_q + 2'd1;
          if (pm_sd_run_q + 2'd1 == CLEAR_RUN) begin
            pm_sd <= 1'b0;
            pm_sd_run_q <= 2'd0;
          end
        end

        if (pm_over_sf) begin
          pm_sf <= 1'b1;
          pm_sf_run_q <= 2'd0;
        end else if (pm_sf) begin
          pm_sf_run_q <= pm_sf_run_q + 2'd1;
          if (pm_sf_run_q + 2'd1 == CLEAR_RUN) begin
            pm_sf <= 1'b0;
            pm_sf_run_q <= 2'd0;
          end
        end
      end
    end
  end

endmodule
