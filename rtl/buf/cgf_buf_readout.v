// Readout of the block buffer. Info word i holds information bits 512i to 512i+511, bit q at
// row (q+154)/993 and column (q+154) mod 993, so a word covers one or two array rows. We
// fetch each new row from the slot bitmap once, keep the last two rows in column order and
// cut the word's mask out with a funnel shift. The mask is applied only to words of the run
// that the scheduler started in that slot and reported decoded. Words of an RS block take the
// RS mask and flag instead, and a block in bypass gets no mask at all.
module cgf_buf_readout (
    clk,
    rst_n,
    buf_ro_in_valid,
    buf_ro_in_data,
    buf_ro_in_index,
    buf_ro_in_slot,
    buf_ro_in_base,
    buf_ro_in_sof,
    buf_ro_in_sync,
    buf_ro_last_base,
    itr_blk_start,
    itr_blk_done,
    itr_blk_slot,
    itr_blk_decoded,
    itr_blk_uncorr,
    buf_rs_word_s10,
    buf_rs_bypass_s10,
    buf_rs_err_s10,
    buf_rs_mask_s10,
    buf_ro_fetch,
    buf_ro_fetch_tile,
    buf_ro_fetch_line,
    buf_ro_rows,
    buf_rd_start,
    buf_rd_slot,
    buf_out_valid,
    buf_out_data,
    buf_out_sof,
    buf_out_err,
    buf_out_oof,
    buf_ro_pm_start,
    buf_ro_pm_start_slot,
    buf_ro_row_req,
    buf_ro_row_slot,
    buf_ro_row_num,
    buf_ro_row_par,
    buf_ro_cnt_valid,
    buf_ro_cnt_slot,
    buf_ro_cnt_data,
    buf_ro_cnt_mask,
    buf_ro_end,
    buf_ro_end_slot,
    buf_ro_end_decoded,
    buf_ro_end_uncorr
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] NO_SLOT = 2'd3;
  localparam integer BASE_W = 2 + CGF_IWW;
  localparam integer TILE_W = $clog2(CGF_NTILE);
  localparam integer LINE_W = $clog2(CGF_TILE);
  localparam integer COL_W = CGF_RW;
  localparam integer ROW_W = CGF_RW + 1;

  // Row of a word's first bit, (512i + 154) / 993, as (i * RECIP + RECIP_BIAS) >> RECIP_SHIFT.
  // These constants are exact for every 11-bit index.
  localparam integer RECIP_SHIFT = 16;
  localparam integer RECIP = (CGF_WORD * (1 << RECIP_SHIFT) + CGF_INFO_COLS - 1) / CGF_INFO_COLS;
  localparam integer RECIP_BIAS = CGF_VZ * (1 << RECIP_SHIFT) / CGF_INFO_COLS;
  localparam integer PROD_W = CGF_IWW + RECIP_SHIFT;
  localparam [PROD_W-1:0] RECIP_MUL = RECIP[PROD_W-1:0];
  localparam [PROD_W-1:0] RECIP_ADD = RECIP_BIAS[PROD_W-1:0];

  localparam integer LAST_SINGLE = (CGF_INFO_COLS >= CGF_WORD) ? CGF_INFO_COLS - CGF_WORD :
      CGF_GRID - 1;
  localparam integer LAST_WORD = CGF_BLK_INFO_WORDS - 1;
  localparam [COL_W-1:0] LAST_SINGLE_COL = LAST_SINGLE[COL_W-1:0];
  localparam [CGF_IWW-1:0] LAST_INDEX = LAST_WORD[CGF_IWW-1:0];
  localparam [COL_W-1:0] INFO_COLS = CGF_INFO_COLS[COL_W-1:0];
  localparam [COL_W-1:0] COL_VZ = CGF_VZ[COL_W-1:0];
  localparam integer WORD_SHIFT = $clog2(CGF_WORD);
  localparam integer COARSE_W = CGF_WORD + CGF_TILE - 1;
  localparam integer FUNNEL_W = (COARSE_W - CGF_TILE > CGF_GRID) ? CGF_GRID - CGF_TILE + COARSE_W :
      2 * CGF_GRID;
  localparam integer SECOND_W = (CGF_WORD - 1 < CGF_INFO_COLS) ? CGF_WORD - 1 : CGF_INFO_COLS;

  // Info bits past CGF_INFO_BITS have no array position. Only the reduced build has them.
  localparam integer FULL_WORDS = CGF_INFO_BITS / CGF_WORD;
  localparam integer PART_BITS = CGF_INFO_BITS % CGF_WORD;
  localparam SPARE = (CGF_BLK_INFO_WORDS * CGF_WORD > CGF_INFO_BITS);
  localparam [CGF_IWW-1:0] PART_INDEX = FULL_WORDS[CGF_IWW-1:0];
  localparam [CGF_WORD-1:0] PART_KEEP = ~({CGF_WORD{1'b1}} << PART_BITS);

  input wire clk;
  input wire rst_n;
  input wire buf_ro_in_valid;
  input wire [CGF_WORD-1:0] buf_ro_in_data;
  input wire [CGF_IWW-1:0] buf_ro_in_index;
  input wire [SLOT_W-1:0] buf_ro_in_slot;
  input wire [BASE_W-1:0] buf_ro_in_base;
  input wire buf_ro_in_sof;
  input wire buf_ro_in_sync;
  input wire [CGF_SLOTS*BASE_W-1:0] buf_ro_last_base;
  input wire itr_blk_start;
  input wire itr_blk_done;
  input wire [SLOT_W-1:0] itr_blk_slot;
  input wire itr_blk_decoded;
  input wire itr_blk_uncorr;
  input wire buf_rs_word_s10;
  input wire buf_rs_bypass_s10;
  input wire buf_rs_err_s10;
  input wire [CGF_WORD-1:0] buf_rs_mask_s10;
  output wire [CGF_SLOTS-1:0] buf_ro_fetch;
  output wire [TILE_W-1:0] buf_ro_fetch_tile;
  output wire [LINE_W-1:0] buf_ro_fetch_line;
  input wire [CGF_SLOTS*CGF_GRID-1:0] buf_ro_rows;
  output reg buf_rd_start;
  output reg [SLOT_W-1:0] buf_rd_slot;
  output reg buf_out_valid;
  output reg [CGF_WORD-1:0] buf_out_data;
  output reg buf_out_sof;
  output reg buf_out_err;
  output reg buf_out_oof;
  output reg buf_ro_pm_start;
  output reg [SLOT_W-1:0] buf_ro_pm_start_slot;
  output wire buf_ro_row_req;
  output wire [SLOT_W-1:0] buf_ro_row_slot;
  output wire [ROW_W-1:0] buf_ro_row_num;
  output wire [CGF_PAR-1:0] buf_ro_row_par;
  output wire buf_ro_cnt_valid;
  output wire [SLOT_W-1:0] buf_ro_cnt_slot;
  output wire [CGF_WORD-1:0] buf_ro_cnt_data;
  output wire [CGF_WORD-1:0] buf_ro_cnt_mask;
  output wire buf_ro_end;
  output wire [SLOT_W-1:0] buf_ro_end_slot;
  output wire buf_ro_end_decoded;
  output wire buf_ro_end_uncorr;

  // Word tags down the pipeline
  reg [10:3] buf_ro_valid_s;
  reg [CGF_WORD-1:0] buf_ro_data_s3;
  reg [CGF_WORD-1:0] buf_ro_data_s4;
  reg [CGF_WORD-1:0] buf_ro_data_s5;
  reg [CGF_WORD-1:0] buf_ro_data_s6;
  reg [CGF_WORD-1:0] buf_ro_data_s7;
  reg [CGF_WORD-1:0] buf_ro_data_s8;
  reg [CGF_WORD-1:0] buf_ro_data_s9;
  reg [CGF_WORD-1:0] buf_ro_data_s10;
  reg [SLOT_W-1:0] buf_ro_slot_s3;
  reg [SLOT_W-1:0] buf_ro_slot_s4;
  reg [SLOT_W-1:0] buf_ro_slot_s5;
  reg [SLOT_W-1:0] buf_ro_slot_s6;
  reg [SLOT_W-1:0] buf_ro_slot_s7;
  reg [SLOT_W-1:0] buf_ro_slot_s8;
  reg [SLOT_W-1:0] buf_ro_slot_s9;
  reg [SLOT_W-1:0] buf_ro_slot_s10;
  reg [BASE_W-1:0] buf_ro_base_s3;
  reg [BASE_W-1:0] buf_ro_base_s4;
  reg [BASE_W-1:0] buf_ro_base_s5;
  reg [BASE_W-1:0] buf_ro_base_s6;
  reg [BASE_W-1:0] buf_ro_base_s7;
  reg [BASE_W-1:0] buf_ro_base_s8;
  reg [BASE_W-1:0] buf_ro_base_s9;
  reg [BASE_W-1:0] buf_ro_base_s10;
  reg [CGF_IWW-1:0] buf_ro_index_s3;
  reg [CGF_IWW-1:0] buf_ro_index_s4;
  reg [CGF_IWW-1:0] buf_ro_index_s5;
  reg [CGF_IWW-1:0] buf_ro_index_s6;
  reg [CGF_IWW-1:0] buf_ro_index_s7;
  reg [CGF_IWW-1:0] buf_ro_index_s8;
  reg [CGF_IWW-1:0] buf_ro_index_s9;
  reg [CGF_IWW-1:0] buf_ro_index_s10;
  reg [10:3] buf_ro_sof_s;
  reg [10:3] buf_ro_sync_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ro_valid_s <= 8'd0;
    end else begin
      buf_ro_valid_s <= {buf_ro_valid_s[9:3], buf_ro_in_valid};
    end
  end

  always @(posedge clk) begin
    buf_ro_data_s3  <= buf_ro_in_data;
    buf_ro_data_s4  <= buf_ro_data_s3;
    buf_ro_data_s5  <= buf_ro_data_s4;
    buf_ro_data_s6  <= buf_ro_data_s5;
    buf_ro_data_s7  <= buf_ro_data_s6;
    buf_ro_data_s8  <= buf_ro_data_s7;
    buf_ro_data_s9  <= buf_ro_data_s8;
    buf_ro_data_s10 <= buf_ro_data_s9;
    buf_ro_slot_s3  <= buf_ro_in_slot;
    buf_ro_slot_s4  <= buf_ro_slot_s3;
    buf_ro_slot_s5  <= buf_ro_slot_s4;
    buf_ro_slot_s6  <= buf_ro_slot_s5;
    buf_ro_slot_s7  <= buf_ro_slot_s6;
    buf_ro_slot_s8  <= buf_ro_slot_s7;
    buf_ro_slot_s9  <= buf_ro_slot_s8;
    buf_ro_slot_s10 <= buf_ro_slot_s9;
    buf_ro_base_s3  <= buf_ro_in_base;
    buf_ro_base_s4  <= buf_ro_base_s3;
    buf_ro_base_s5  <= buf_ro_base_s4;
    buf_ro_base_s6  <= buf_ro_base_s5;
    buf_ro_base_s7  <= buf_ro_base_s6;
    buf_ro_base_s8  <= buf_ro_base_s7;
    buf_ro_base_s9  <= buf_ro_base_s8;
    buf_ro_base_s10 <= buf_ro_base_s9;
    buf_ro_index_s3 <= buf_ro_in_index;
    buf_ro_index_s4 <= buf_ro_index_s3;
    buf_ro_index_s5 <= buf_ro_index_s4;
    buf_ro_index_s6 <= buf_ro_index_s5;
    buf_ro_index_s7 <= buf_ro_index_s6;
    buf_ro_index_s8 <= buf_ro_index_s7;
    buf_ro_index_s9 <= buf_ro_index_s8;
    buf_ro_index_s10<= buf_ro_index_s9;
    buf_ro_sof_s    <= {buf_ro_sof_s[9:3], buf_ro_in_sof};
    buf_ro_sync_s   <= {buf_ro_sync_s[9:3], buf_ro_in_sync};
  end

  // Block readout start, for the scheduler and for the monitors' block sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_start <= 1'b0;
      buf_rd_slot <= {SLOT_W{1'b0}};
      buf_ro_pm_start <= 1'b0;
      buf_ro_pm_start_slot <= {SLOT_W{1'b0}};
    end else begin
      buf_rd_start <= buf_ro_valid_s[3] && buf_ro_sync_s[3] && (buf_ro_index_s3 == {CGF_IWW{1'b0}});
      buf_rd_slot <= buf_ro_slot_s3;
      buf_ro_pm_start <= buf_ro_valid_s[3] && (buf_ro_index_s3 == {CGF_IWW{1'b0}});
      buf_ro_pm_start_slot <= buf_ro_slot_s3;
    end
  end

  // Row and column of the first bit
  reg [ROW_W-1:0] buf_ro_row0_s3;
  reg [COL_W-1:0] buf_ro_pos_s3;
  reg [ROW_W-1:0] buf_ro_row0_s4;
  reg [COL_W-1:0] buf_ro_col0_s4;

  // The fraction bits of the product are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] buf_ro_index_wide = {{(PROD_W - CGF_IWW) {1'b0}}, buf_ro_in_index};
  wire [PROD_W-1:0] buf_ro_prod = buf_ro_index_wide * RECIP_MUL + RECIP_ADD;
  /* verilator lint_on UNUSEDSIGNAL */

  // The column is below 993, so 512i + 154 - 993 * row can be taken modulo 1024
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CGF_IWW+WORD_SHIFT-1:0] buf_ro_first_bit = {buf_ro_in_index, {WORD_SHIFT{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COL_W-1:0] buf_ro_pos = buf_ro_first_bit[COL_W-1:0] + COL_VZ;
  wire [COL_W-1:0] buf_ro_col0 = buf_ro_pos_s3 - buf_ro_row0_s3[COL_W-1:0] * INFO_COLS;

  always @(posedge clk) begin
    buf_ro_row0_s3 <= buf_ro_prod[RECIP_SHIFT+:ROW_W];
    buf_ro_pos_s3  <= buf_ro_pos;
    buf_ro_row0_s4 <= buf_ro_row0_s3;
    buf_ro_col0_s4 <= buf_ro_col0;
  end

  // Row fetch, once per new last row of a run
  reg buf_ro_cur_q;
  reg [SLOT_W-1:0] buf_ro_cur_slot_q;
  reg [BASE_W-1:0] buf_ro_cur_base_q;
  reg [ROW_W-1:0] buf_ro_cur_row_q;

  wire buf_ro_two_rows = (buf_ro_col0_s4 > LAST_SINGLE_COL);
  wire [ROW_W-1:0] buf_ro_row_last = buf_ro_row0_s4 + buf_ro_two_rows;
  wire buf_ro_same_row = buf_ro_cur_q && (buf_ro_cur_slot_q == buf_ro_slot_s4) &&
      (buf_ro_cur_base_q == buf_ro_base_s4) && (buf_ro_cur_row_q == buf_ro_row_last);
  wire buf_ro_new_row = buf_ro_valid_s[4] && !buf_ro_same_row;

  genvar s;
  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_fetch
      assign buf_ro_fetch[s] = buf_ro_new_row && (buf_ro_slot_s4 == s);
    end
  endgenerate

  assign buf_ro_fetch_tile = buf_ro_row_last[LINE_W+:TILE_W];
  assign buf_ro_fetch_line = buf_ro_row_last[LINE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ro_cur_q <= 1'b0;
      buf_ro_cur_slot_q <= {SLOT_W{1'b0}};
      buf_ro_cur_base_q <= {BASE_W{1'b0}};
      buf_ro_cur_row_q <= {ROW_W{1'b0}};
    end else if (buf_ro_new_row) begin
      buf_ro_cur_q <= 1'b1;
      buf_ro_cur_slot_q <= buf_ro_slot_s4;
      buf_ro_cur_base_q <= buf_ro_base_s4;
      buf_ro_cur_row_q <= buf_ro_row_last;
    end
  end

  reg [7:5] buf_ro_new_row_s;
  reg [CGF_SLOTS-1:0] buf_ro_fetch_s5;
  reg [CGF_SLOTS-1:0] buf_ro_fetch_s6;
  reg [TILE_W-1:0] buf_ro_tile_s5;
  reg [TILE_W-1:0] buf_ro_tile_s6;
  reg [TILE_W-1:0] buf_ro_tile_s7;
  reg buf_ro_two_rows_s5;
  reg buf_ro_two_rows_s6;
  reg buf_ro_two_rows_s7;
  reg buf_ro_two_rows_s8;
  reg [COL_W-1:0] buf_ro_col0_s5;
  reg [COL_W-1:0] buf_ro_col0_s6;
  reg [COL_W-1:0] buf_ro_col0_s7;
  reg [COL_W-1:0] buf_ro_col0_s8;
  reg [LINE_W-1:0] buf_ro_col0_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ro_new_row_s <= 3'd0;
      buf_ro_fetch_s5  <= {CGF_SLOTS{1'b0}};
      buf_ro_fetch_s6  <= {CGF_SLOTS{1'b0}};
    end else begin
      buf_ro_new_row_s <= {buf_ro_new_row_s[6:5], buf_ro_new_row};
      buf_ro_fetch_s5  <= buf_ro_fetch;
      buf_ro_fetch_s6  <= buf_ro_fetch_s5;
    end
  end

  always @(posedge clk) begin
    buf_ro_tile_s5 <= buf_ro_fetch_tile;
    buf_ro_tile_s6 <= buf_ro_tile_s5;
    buf_ro_tile_s7 <= buf_ro_tile_s6;
    buf_ro_two_rows_s5 <= buf_ro_two_rows;
    buf_ro_two_rows_s6 <= buf_ro_two_rows_s5;
    buf_ro_two_rows_s7 <= buf_ro_two_rows_s6;
    buf_ro_two_rows_s8 <= buf_ro_two_rows_s7;
    buf_ro_col0_s5 <= buf_ro_col0_s4;
    buf_ro_col0_s6 <= buf_ro_col0_s5;
    buf_ro_col0_s7 <= buf_ro_col0_s6;
    buf_ro_col0_s8 <= buf_ro_col0_s7;
    buf_ro_col0_s9 <= buf_ro_col0_s8[LINE_W-1:0];
  end

  // Row slices of the fetched slot
  reg [CGF_GRID-1:0] buf_ro_slices;
  reg [CGF_GRID-1:0] buf_ro_slices_s7;
  integer n;

  always @* begin
    buf_ro_slices = {CGF_GRID{1'b0}};
    for (n = 0; n < CGF_SLOTS; n = n + 1) begin
      if (buf_ro_fetch_s6[n]) buf_ro_slices = buf_ro_slices | buf_ro_rows[n*CGF_GRID+:CGF_GRID];
    end
  end

  always @(posedge clk) begin
    if (buf_ro_new_row_s[6]) buf_ro_slices_s7 <= buf_ro_slices;
  end

  // Back to column order: tile J of the row sits in bank (I+J) mod 32
  wire [2*CGF_GRID-1:0] buf_ro_slices_twice = {2{buf_ro_slices_s7}};

  // Columns 993 to 1022 hold row parity, which is never output but counted. Column 1023 is padding.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  CGF_GRID-1:0] buf_ro_row = buf_ro_slices_twice[CGF_TILE*buf_ro_tile_s7+:CGF_GRID];
  /* verilator lint_on UNUSEDSIGNAL */

  // Row parity flips, three cycles after the row request
  assign buf_ro_row_req  = buf_ro_new_row;
  assign buf_ro_row_slot = buf_ro_slot_s4;
  assign buf_ro_row_num  = buf_ro_row_last;
  assign buf_ro_row_par  = buf_ro_row[CGF_COLS-1:CGF_INFO_COLS];
  reg [CGF_INFO_COLS-1:0] buf_ro_prev_row_q;
  reg [CGF_INFO_COLS-1:0] buf_ro_last_row_q;

  always @(posedge clk) begin
    if (buf_ro_new_row_s[7]) begin
      buf_ro_prev_row_q <= buf_ro_last_row_q;
      buf_ro_last_row_q <= buf_ro_row[CGF_INFO_COLS-1:0];
    end
  end

  // Funnel: the word's bits start at column col0 of its first row
  wire [CGF_INFO_COLS-1:0] buf_ro_first_row = buf_ro_two_rows_s8 ?
      buf_ro_prev_row_q : buf_ro_last_row_q;
  wire [FUNNEL_W-1:0] buf_ro_funnel = {
    {(FUNNEL_W - CGF_INFO_COLS - SECOND_W) {1'b0}},
    buf_ro_last_row_q[SECOND_W-1:0],
    buf_ro_first_row
  };
  wire [COL_W-LINE_W-1:0] buf_ro_col0_tile = buf_ro_col0_s8[COL_W-1:LINE_W];
  wire [COARSE_W-1:0] buf_ro_coarse = buf_ro_funnel[buf_ro_col0_tile*CGF_TILE+:COARSE_W];
  reg [COARSE_W-1:0] buf_ro_coarse_s9;
  wire [COARSE_W-1:0] buf_ro_fine = buf_ro_coarse_s9 >> buf_ro_col0_s9;
  reg [CGF_WORD-1:0] buf_ro_mask_s10;
  wire [CGF_WORD-1:0] buf_ro_keep;
  integer q;

  generate
    if (SPARE) begin : g_spare
      assign buf_ro_keep = (buf_ro_index_s9 < PART_INDEX) ? {CGF_WORD{1'b1}} :
          (buf_ro_index_s9 == PART_INDEX) ? PART_KEEP : {CGF_WORD{1'b0}};
    end else begin : g_no_spare
      assign buf_ro_keep = {CGF_WORD{1'b1}};
    end
  endgenerate

  always @(posedge clk) begin
    buf_ro_coarse_s9 <= buf_ro_coarse;
    // Bit 0 of the funnel is the word's first bit, which is data bit 511
    for (q = 0; q < CGF_WORD; q = q + 1)
    buf_ro_mask_s10[CGF_WORD-1-q] <= buf_ro_fine[q] && buf_ro_keep[q];
  end

  // Block status per slot
  reg [CGF_SLOTS-1:0] buf_ro_live_q;
  reg [CGF_SLOTS-1:0] buf_ro_done_q;
  reg [CGF_SLOTS-1:0] buf_ro_decoded_q;
  reg [CGF_SLOTS-1:0] buf_ro_uncorr_q;
  reg [BASE_W-1:0] buf_ro_blk_base_q[0:CGF_SLOTS-1];

  wire buf_ro_slot_ok = (buf_ro_slot_s10 != NO_SLOT);
  wire buf_ro_match = buf_ro_slot_ok && buf_ro_live_q[buf_ro_slot_s10] &&
      (buf_ro_blk_base_q[buf_ro_slot_s10] == buf_ro_base_s10);
  wire buf_ro_apply = buf_ro_match && buf_ro_done_q[buf_ro_slot_s10] &&
      buf_ro_decoded_q[buf_ro_slot_s10];
  wire buf_ro_corrected = buf_ro_apply && !buf_ro_uncorr_q[buf_ro_slot_s10];
  wire buf_ro_blk_end = buf_ro_valid_s[10] && buf_ro_match && (buf_ro_index_s10 == LAST_INDEX);
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_ro_live_q <= {CGF_SLOTS{1'b0}};
      buf_ro_done_q <= {CGF_SLOTS{1'b0}};
      buf_ro_decoded_q <= {CGF_SLOTS{1'b0}};
      buf_ro_uncorr_q <= {CGF_SLOTS{1'b0}};
      for (m = 0; m < CGF_SLOTS; m = m + 1) buf_ro_blk_base_q[m] <= {BASE_W{1'b0}};
    end else begin
      if (buf_ro_blk_end) buf_ro_live_q[buf_ro_slot_s10] <= 1'b0;

      if (itr_blk_start && (itr_blk_slot != NO_SLOT)) begin
        buf_ro_live_q[itr_blk_slot] <= 1'b1;
        buf_ro_done_q[itr_blk_slot] <= 1'b0;
        buf_ro_blk_base_q[itr_blk_slot] <= buf_ro_last_base[itr_blk_slot*BASE_W+:BASE_W];
      end else if (itr_blk_done && (itr_blk_slot != NO_SLOT) && buf_ro_live_q[itr_blk_slot]) begin
        buf_ro_done_q[itr_blk_slot] <= 1'b1;
        buf_ro_decoded_q[itr_blk_slot] <= itr_blk_decoded;
        buf_ro_uncorr_q[itr_blk_slot] <= itr_blk_uncorr;
      end
    end
  end

  // Received word and its flips for the monitors, and the end of each recorded block. An RS block
  // is not counted here, because the super-FEC result is never applied to it.
  assign buf_ro_cnt_valid = buf_ro_valid_s[10];
  assign buf_ro_cnt_slot = buf_ro_slot_s10;
  assign buf_ro_cnt_data = buf_ro_data_s10;
  assign buf_ro_cnt_mask = buf_ro_mask_s10;
  assign buf_ro_end = buf_ro_blk_end;
  assign buf_ro_end_slot = buf_ro_slot_s10;
  assign buf_ro_end_decoded = buf_ro_apply && !buf_rs_word_s10;
  assign buf_ro_end_uncorr = !buf_ro_corrected;

  // Output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_out_valid <= 1'b0;
      buf_out_sof   <= 1'b0;
      buf_out_err   <= 1'b0;
      buf_out_oof   <= 1'b0;
    end else begin
      buf_out_valid <= buf_ro_valid_s[10];
      buf_out_sof   <= buf_ro_valid_s[10] && buf_ro_sof_s[10];
      buf_out_err   <= buf_ro_valid_s[10] && (buf_rs_word_s10 ? buf_rs_err_s10 : !buf_ro_corrected);
      buf_out_oof   <= buf_ro_valid_s[10] && !buf_ro_sync_s[10];
    end
  end

  always @(posedge clk) begin
    buf_out_data <= buf_ro_data_s10 ^ (buf_rs_bypass_s10 ? {CGF_WORD{1'b0}} :
                                       buf_rs_word_s10 ? buf_rs_mask_s10 :
                                       buf_ro_apply ? buf_ro_mask_s10 : {CGF_WORD{1'b0}});
  end

endmodule
