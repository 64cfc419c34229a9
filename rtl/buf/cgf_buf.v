// Block buffer: data delay buffer, three flip bitmaps and the corrected readout.
// Every info word is stored at its completion and read back exactly CGF_D_RX cycles after
// the line word holding its first lane, with its block's flips XORed in when the scheduler
// reported that block decoded. The readout start of each block goes back to the scheduler,
// which cuts a decode still running on that slot.
module cgf_buf (
    clk,
    rst_n,
    rxa_first,
    rxa_info_valid,
    rxa_info_data,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_sof,
    rxa_info_sync,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_first,
    itr_flip_group,
    itr_flip_slot,
    itr_flip_map,
    itr_blk_start,
    itr_blk_done,
    itr_blk_slot,
    itr_blk_decoded,
    itr_blk_uncorr,
    buf_rd_start,
    buf_rd_slot,
    buf_out_valid,
    buf_out_data,
    buf_out_sof,
    buf_out_err,
    buf_out_oof
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] NO_SLOT = 2'd3;
  localparam integer BASE_W = 2 + CGF_IWW;
  localparam integer TILE_W = $clog2(CGF_NTILE);
  localparam integer LINE_W = $clog2(CGF_TILE);
  localparam integer MASK_W = CGF_NTILE * CGF_TILE * CGF_TILE;

  // Cycles from the pacing pulse to buf_out_valid, two of them for the registered bank
  // controls of the delay buffer and the bitmaps
  localparam integer RD_PIPE = 12;
  localparam integer PACE_DELAY = CGF_D_RX - CGF_RXA_LAT - RD_PIPE;

  input wire clk;
  input wire rst_n;
  input wire rxa_first;
  input wire rxa_info_valid;
  input wire [CGF_WORD-1:0] rxa_info_data;
  input wire [CGF_IWW-1:0] rxa_info_index;
  input wire [SLOT_W-1:0] rxa_info_slot;
  input wire rxa_info_sof;
  input wire rxa_info_sync;
  input wire itr_flip_valid;
  input wire itr_flip_col;
  input wire itr_flip_first;
  input wire [CGF_GW-1:0] itr_flip_group;
  input wire [SLOT_W-1:0] itr_flip_slot;
  input wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  input wire itr_blk_start;
  input wire itr_blk_done;
  input wire [SLOT_W-1:0] itr_blk_slot;
  input wire itr_blk_decoded;
  input wire itr_blk_uncorr;
  output wire buf_rd_start;
  output wire [SLOT_W-1:0] buf_rd_slot;
  output wire buf_out_valid;
  output wire [CGF_WORD-1:0] buf_out_data;
  output wire buf_out_sof;
  output wire buf_out_err;
  output wire buf_out_oof;

  // Pacing
  wire buf_go;

  cgf_buf_pace #(
      .DELAY(PACE_DELAY)
  ) u_pace (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_pace_first(rxa_first),
      .buf_pace_go_q (buf_go)
  );

  // Data delay buffer
  wire [  BASE_W-1:0] buf_wr_base;
  wire                buf_rd_valid;
  wire [CGF_WORD-1:0] buf_rd_data;
  wire [ CGF_IWW-1:0] buf_rd_index;
  wire [  SLOT_W-1:0] buf_rd_tag_slot;
  wire [  BASE_W-1:0] buf_rd_base;
  wire                buf_rd_sof;
  wire                buf_rd_sync;

  cgf_buf_delay u_delay (
      .clk               (clk),
      .rst_n             (rst_n),
      .buf_dly_wr        (rxa_info_valid),
      .buf_dly_wr_data   (rxa_info_data),
      .buf_dly_wr_index  (rxa_info_index),
      .buf_dly_wr_slot   (rxa_info_slot),
      .buf_dly_wr_sof    (rxa_info_sof),
      .buf_dly_wr_sync   (rxa_info_sync),
      .buf_dly_wr_base   (buf_wr_base),
      .buf_dly_go        (buf_go),
      .buf_dly_rd_valid_q(buf_rd_valid),
      .buf_dly_rd_data_q (buf_rd_data),
      .buf_dly_rd_index_q(buf_rd_index),
      .buf_dly_rd_slot_q (buf_rd_tag_slot),
      .buf_dly_rd_base_q (buf_rd_base),
      .buf_dly_rd_sof_q  (buf_rd_sof),
      .buf_dly_rd_sync_q (buf_rd_sync)
  );

  // Newest run base per slot, forwarded so a block start can meet the write of its last word
  reg     [          BASE_W-1:0] buf_last_base_q[0:CGF_SLOTS-1];
  wire    [CGF_SLOTS*BASE_W-1:0] buf_last_base;
  integer                        m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < CGF_SLOTS; m = m + 1) buf_last_base_q[m] <= {BASE_W{1'b0}};
    end else if (rxa_info_valid && (rxa_info_slot != NO_SLOT)) begin
      buf_last_base_q[rxa_info_slot] <= buf_wr_base;
    end
  end

  genvar s;
  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_last
      assign buf_last_base[s*BASE_W+:BASE_W] = (rxa_info_valid && (rxa_info_slot == s)) ?
          buf_wr_base : buf_last_base_q[s];
    end
  endgenerate

  // Flip merger
  wire              buf_upd;
  wire [SLOT_W-1:0] buf_upd_slot;
  wire              buf_upd_first;
  wire              buf_upd_col;
  wire [TILE_W-1:0] buf_upd_pair;
  wire [MASK_W-1:0] buf_upd_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire              buf_upd_lonely;
  /* verilator lint_on UNUSEDSIGNAL */

  cgf_buf_flips u_flips (
      .clk              (clk),
      .rst_n            (rst_n),
      .itr_flip_valid   (itr_flip_valid),
      .itr_flip_col     (itr_flip_col),
      .itr_flip_first   (itr_flip_first),
      .itr_flip_group   (itr_flip_group),
      .itr_flip_slot    (itr_flip_slot),
      .itr_flip_map     (itr_flip_map),
      .buf_flp_upd      (buf_upd),
      .buf_flp_upd_slot (buf_upd_slot),
      .buf_flp_upd_first(buf_upd_first),
      .buf_flp_upd_col  (buf_upd_col),
      .buf_flp_upd_pair (buf_upd_pair),
      .buf_flp_mask_q   (buf_upd_mask),
      .buf_flp_lonely   (buf_upd_lonely)
  );

  // Bitmaps, one per slot
  wire [         CGF_SLOTS-1:0] buf_fetch;
  wire [            TILE_W-1:0] buf_fetch_tile;
  wire [            LINE_W-1:0] buf_fetch_line;
  wire [CGF_SLOTS*CGF_GRID-1:0] buf_rows;

  // Port activity, watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         CGF_SLOTS-1:0] buf_bm_upd_rd;
  wire [         CGF_SLOTS-1:0] buf_bm_upd_wr;
  wire [         CGF_SLOTS-1:0] buf_bm_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (s = 0; s < CGF_SLOTS; s = s + 1) begin : g_bitmap
      cgf_buf_bitmap u_bitmap (
          .clk              (clk),
          .rst_n            (rst_n),
          .buf_bm_upd       (buf_upd && (buf_upd_slot == s)),
          .buf_bm_upd_first (buf_upd_first),
          .buf_bm_upd_col   (buf_upd_col),
          .buf_bm_upd_pair  (buf_upd_pair),
          .buf_bm_upd_mask  (buf_upd_mask),
          .buf_bm_fetch     (buf_fetch[s]),
          .buf_bm_fetch_tile(buf_fetch_tile),
          .buf_bm_fetch_line(buf_fetch_line),
          .buf_bm_row       (buf_rows[s*CGF_GRID+:CGF_GRID]),
          .buf_bm_upd_rd    (buf_bm_upd_rd[s]),
          .buf_bm_upd_wr    (buf_bm_upd_wr[s]),
          .buf_bm_drop      (buf_bm_drop[s])
      );
    end
  endgenerate

  // Readout
  cgf_buf_readout u_readout (
      .clk              (clk),
      .rst_n            (rst_n),
      .buf_ro_in_valid  (buf_rd_valid),
      .buf_ro_in_data   (buf_rd_data),
      .buf_ro_in_index  (buf_rd_index),
      .buf_ro_in_slot   (buf_rd_tag_slot),
      .buf_ro_in_base   (buf_rd_base),
      .buf_ro_in_sof    (buf_rd_sof),
      .buf_ro_in_sync   (buf_rd_sync),
      .buf_ro_last_base (buf_last_base),
      .itr_blk_start    (itr_blk_start),
      .itr_blk_done     (itr_blk_done),
      .itr_blk_slot     (itr_blk_slot),
      .itr_blk_decoded  (itr_blk_decoded),
      .itr_blk_uncorr   (itr_blk_uncorr),
      .buf_ro_fetch     (buf_fetch),
      .buf_ro_fetch_tile(buf_fetch_tile),
      .buf_ro_fetch_line(buf_fetch_line),
      .buf_ro_rows      (buf_rows),
      .buf_rd_start     (buf_rd_start),
      .buf_rd_slot      (buf_rd_slot),
      .buf_out_valid    (buf_out_valid),
      .buf_out_data     (buf_out_data),
      .buf_out_sof      (buf_out_sof),
      .buf_out_err      (buf_out_err),
      .buf_out_oof      (buf_out_oof)
  );

endmodule
