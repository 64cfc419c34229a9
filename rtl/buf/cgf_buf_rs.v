// RS corrections at readout. Each frame row's record (up to eight lane and value pairs per
// codeword) is stored at the delay ring position of the info word that holds the row's lane 0,
// so records never share a place while the MFAS count jumps. The readout fetches a row's record
// at that same word and keeps the last two rows, because an info word can straddle two rows.
// Each lane of a word then takes the values whose lane matches its position in its row. The
// row's counts travel with its record and go to the monitor with the word that holds lane 238.
// The fetch is decided in stage 4 and reaches the record macros from flops in stage 5, so the
// macro read trails the decision by a cycle and the mask stages after it are one shorter. Mode
// and bypass come with every word from the delay ring, and a record is judged by the mode of the
// word that opened its row, so blocks with no slot never borrow each other's.
module cgf_buf_rs (
    clk,
    rst_n,
    rxa_info_valid,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_rs,
    rxa_info_prev_rs,
    buf_rs_wr_pos,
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
    rs_rec_fec_zeros,
    buf_rs_in_valid,
    buf_rs_in_index,
    buf_rs_in_slot,
    buf_rs_in_pos,
    buf_rs_in_rs,
    buf_rs_in_bypass,
    buf_rs_word_s10,
    buf_rs_bypass_s10,
    buf_rs_err_s10,
    buf_rs_mask_s10,
    buf_rs_split_s10,
    buf_rs_start_s10,
    buf_rs_end_s10,
    buf_rs_row_s10,
    buf_rs_row_dec_s10,
    buf_rs_symbols_s10,
    buf_rs_corr_s10,
    buf_rs_uncorr_s10,
    buf_rs_fec_ones_s10,
    buf_rs_fec_zeros_s10,
    sts_rs_corrected,
    sts_rs_uncorrectable
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_ring.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam integer SYM_W = 8;
  localparam integer WAYS = 16;
  localparam integer ENTRIES = 8;
  localparam integer FIX_N = WAYS * ENTRIES;
  localparam integer FIX_W = FIX_N * SYM_W;
  localparam integer FROW_W = 5;
  localparam integer KEY_W = SLOT_W + FROW_W;
  localparam integer REC_W = 1 + 2 * FIX_W;
  localparam integer COUNT_W = 32;
  localparam integer POP_W = 5;
  localparam integer SYMS_W = 8;
  localparam integer FEC_W = 11;
  localparam integer CNT_REC_W = 2 + SYMS_W + 2 * POP_W + 2 * FEC_W;
  localparam integer LANE_W = 8;
  localparam [FROW_W-1:0] R5_ROWS = CGF_PAR_LAG[FROW_W-1:0];
  localparam [POP_W-1:0] R5_CODEWORDS = 5'd16;

  // First frame row of info word i is 4i div 239, exact as (i * ROW_MUL) >> ROW_SHIFT for
  // every index of a block
  localparam integer ROW_SHIFT = 19;
  localparam integer ROW_MUL_I = (CGF_WLANES * (1 << ROW_SHIFT) + CGF_INFO_LANES - 1) / CGF_INFO_LANES;
  localparam integer PROD_W = CGF_IWW + 14;
  localparam [PROD_W-1:0] ROW_MUL = ROW_MUL_I[PROD_W-1:0];
  localparam [LANE_W-1:0] INFO_LANES = CGF_INFO_LANES[LANE_W-1:0];
  localparam integer LANE_IDX_W = CGF_IWW + 2;
  localparam [LANE_IDX_W-1:0] ROW_LANES = CGF_INFO_LANES[LANE_IDX_W-1:0];
  localparam [LANE_IDX_W-1:0] WORD_LANES = CGF_WLANES[LANE_IDX_W-1:0];

  // Record store: each ring bank is cut into sections of 59 words, one record each. Two words
  // that open frame rows holding a record are at least 59 ring words apart, so they never share
  // a section while both records wait for the readout.
  localparam integer POS_W = 2 + CGF_IWW;
  localparam integer SECT_WORDS = 59;
  localparam integer SECTS = (CGF_RING_BANK_WORDS + SECT_WORDS - 1) / SECT_WORDS;
  localparam integer DEPTH = CGF_RING_BANKS * SECTS;
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer SECT_W = $clog2(SECTS);
  localparam integer TAG_W = 6;

  // Section of ring offset k is k div 59, exact as (k * SECT_MUL) >> SECT_SHIFT for every offset
  // of a bank
  localparam integer SECT_SHIFT = 16;
  localparam integer SECT_MUL_I = ((1 << SECT_SHIFT) + SECT_WORDS - 1) / SECT_WORDS;
  localparam integer SECT_PROD_W = CGF_IWW + SECT_SHIFT;
  localparam [SECT_PROD_W-1:0] SECT_MUL = SECT_MUL_I[SECT_PROD_W-1:0];
  localparam [ADDR_W-1:0] BANK_SECTS = SECTS[ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rxa_info_valid;
  input wire [CGF_IWW-1:0] rxa_info_index;
  input wire [SLOT_W-1:0] rxa_info_slot;
  input wire rxa_info_rs;
  input wire rxa_info_prev_rs;
  input wire [POS_W-1:0] buf_rs_wr_pos;
  input wire rs_rec_valid;
  input wire [SLOT_W-1:0] rs_rec_slot;
  input wire [FROW_W-1:0] rs_rec_frow;
  input wire rs_rec_dec;
  input wire [WAYS-1:0] rs_rec_uncorr;
  input wire [FIX_N-1:0] rs_rec_ent_valid;
  input wire [FIX_W-1:0] rs_rec_ent_lane;
  input wire [FIX_W-1:0] rs_rec_ent_value;
  input wire [SYMS_W-1:0] rs_rec_symbols;
  input wire [POP_W-1:0] rs_rec_corr_cws;
  input wire [POP_W-1:0] rs_rec_uncorr_cws;
  input wire [FEC_W-1:0] rs_rec_fec_ones;
  input wire [FEC_W-1:0] rs_rec_fec_zeros;
  input wire buf_rs_in_valid;
  input wire [CGF_IWW-1:0] buf_rs_in_index;
  input wire [SLOT_W-1:0] buf_rs_in_slot;
  input wire [POS_W-1:0] buf_rs_in_pos;
  input wire buf_rs_in_rs;
  input wire buf_rs_in_bypass;
  output reg buf_rs_word_s10;
  output reg buf_rs_bypass_s10;
  output reg buf_rs_err_s10;
  output reg [CGF_WORD-1:0] buf_rs_mask_s10;
  output reg [2:0] buf_rs_split_s10;
  output reg buf_rs_start_s10;
  output reg buf_rs_end_s10;
  output reg buf_rs_row_s10;
  output reg buf_rs_row_dec_s10;
  output reg [SYMS_W-1:0] buf_rs_symbols_s10;
  output reg [POP_W-1:0] buf_rs_corr_s10;
  output reg [POP_W-1:0] buf_rs_uncorr_s10;
  output reg [FEC_W-1:0] buf_rs_fec_ones_s10;
  output reg [FEC_W-1:0] buf_rs_fec_zeros_s10;
  output reg [COUNT_W-1:0] sts_rs_corrected;
  output reg [COUNT_W-1:0] sts_rs_uncorrectable;

  // Section of a ring offset, and the store address of a bank and section
  function [SECT_W-1:0] ring_sect;
    input [CGF_IWW-1:0] offset;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SECT_PROD_W-1:0] prod;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      prod = {{SECT_SHIFT{1'b0}}, offset} * SECT_MUL;
      ring_sect = prod[SECT_SHIFT+:SECT_W];
    end
  endfunction

  function [ADDR_W-1:0] ring_addr;
    input [1:0] bank;
    input [SECT_W-1:0] sect;
    begin
      ring_addr = {{(ADDR_W - 2) {1'b0}}, bank} * BANK_SECTS + {{(ADDR_W - SECT_W) {1'b0}}, sect};
    end
  endfunction

  // Frame row opened by each written word, two cycles after its write
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] wr_row_prod = {{(PROD_W - CGF_IWW) {1'b0}}, rxa_info_index} * ROW_MUL;
  /* verilator lint_on UNUSEDSIGNAL */

  reg buf_rs_wr_c1;
  reg [CGF_IWW-1:0] buf_rs_wr_index_c1;
  reg [SLOT_W-1:0] buf_rs_wr_slot_c1;
  reg [FROW_W-1:0] buf_rs_wr_frow_c1;
  reg [1:0] buf_rs_wr_bank_c1;
  reg [SECT_W-1:0] buf_rs_wr_sect_c1;
  reg [TAG_W-1:0] buf_rs_wr_tag_c1;
  reg buf_rs_wr_rs_c1;
  reg buf_rs_wr_prev_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_rs_wr_c1 <= 1'b0;
    else buf_rs_wr_c1 <= rxa_info_valid;
  end

  always @(posedge clk) begin
    buf_rs_wr_index_c1 <= rxa_info_index;
    buf_rs_wr_slot_c1  <= rxa_info_slot;
    buf_rs_wr_frow_c1  <= wr_row_prod[ROW_SHIFT+:FROW_W];
    buf_rs_wr_bank_c1  <= buf_rs_wr_pos[POS_W-1-:2];
    buf_rs_wr_sect_c1  <= ring_sect(buf_rs_wr_pos[CGF_IWW-1:0]);
    buf_rs_wr_tag_c1   <= buf_rs_wr_pos[TAG_W-1:0];
    buf_rs_wr_rs_c1    <= rxa_info_rs;
    buf_rs_wr_prev_c1  <= rxa_info_prev_rs;
  end

  // The word opens a row when it holds the row's lane 0: it either straddles into the row or
  // starts exactly on it
  wire [LANE_IDX_W-1:0] wr_row_next_c1 = {{(LANE_IDX_W - FROW_W) {1'b0}}, buf_rs_wr_frow_c1} + 1'b1;
  wire [LANE_IDX_W-1:0] wr_split_c1 = wr_row_next_c1 * ROW_LANES - {buf_rs_wr_index_c1, 2'b00};
  wire wr_straddle_c1 = wr_split_c1 < WORD_LANES;
  wire wr_open_c1 = wr_straddle_c1 || wr_split_c1 == ROW_LANES;
  wire [ADDR_W-1:0] wr_addr_c1 = ring_addr(buf_rs_wr_bank_c1, buf_rs_wr_sect_c1);

  reg buf_rs_claim_c2;
  reg [SLOT_W-1:0] buf_rs_claim_slot_c2;
  reg [FROW_W-1:0] buf_rs_claim_frow_c2;
  reg [ADDR_W-1:0] buf_rs_claim_addr_c2;
  reg [TAG_W-1:0] buf_rs_claim_tag_c2;
  reg buf_rs_claim_rs_c2;
  reg buf_rs_claim_prev_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_rs_claim_c2 <= 1'b0;
    else buf_rs_claim_c2 <= buf_rs_wr_c1 && wr_open_c1;
  end

  always @(posedge clk) begin
    buf_rs_claim_slot_c2 <= buf_rs_wr_slot_c1;
    buf_rs_claim_frow_c2 <= buf_rs_wr_frow_c1 + {{(FROW_W - 1) {1'b0}}, wr_straddle_c1};
    buf_rs_claim_addr_c2 <= wr_addr_c1;
    buf_rs_claim_tag_c2  <= buf_rs_wr_tag_c1;
    buf_rs_claim_rs_c2   <= buf_rs_wr_rs_c1;
    buf_rs_claim_prev_c2 <= buf_rs_wr_prev_c1;
  end

  // Incoming record, registered so that the place lookup below starts from a flop. Records
  // arrive thousands of cycles before their rows are read, so the extra cycle costs nothing.
  reg buf_rs_rec_valid_r1;
  reg [SLOT_W-1:0] buf_rs_rec_slot_r1;
  reg [FROW_W-1:0] buf_rs_rec_frow_r1;
  reg buf_rs_rec_dec_r1;
  reg [WAYS-1:0] buf_rs_rec_uncorr_r1;
  reg [FIX_N-1:0] buf_rs_rec_ent_valid_r1;
  reg [FIX_W-1:0] buf_rs_rec_ent_lane_r1;
  reg [FIX_W-1:0] buf_rs_rec_ent_value_r1;
  reg [SYMS_W-1:0] buf_rs_rec_symbols_r1;
  reg [POP_W-1:0] buf_rs_rec_corr_cws_r1;
  reg [POP_W-1:0] buf_rs_rec_uncorr_cws_r1;
  reg [FEC_W-1:0] buf_rs_rec_fec_ones_r1;
  reg [FEC_W-1:0] buf_rs_rec_fec_zeros_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_rs_rec_valid_r1 <= 1'b0;
    else buf_rs_rec_valid_r1 <= rs_rec_valid;
  end

  always @(posedge clk) begin
    buf_rs_rec_slot_r1       <= rs_rec_slot;
    buf_rs_rec_frow_r1       <= rs_rec_frow;
    buf_rs_rec_dec_r1        <= rs_rec_dec;
    buf_rs_rec_uncorr_r1     <= rs_rec_uncorr;
    buf_rs_rec_ent_valid_r1  <= rs_rec_ent_valid;
    buf_rs_rec_ent_lane_r1   <= rs_rec_ent_lane;
    buf_rs_rec_ent_value_r1  <= rs_rec_ent_value;
    buf_rs_rec_symbols_r1    <= rs_rec_symbols;
    buf_rs_rec_corr_cws_r1   <= rs_rec_corr_cws;
    buf_rs_rec_uncorr_cws_r1 <= rs_rec_uncorr_cws;
    buf_rs_rec_fec_ones_r1   <= rs_rec_fec_ones;
    buf_rs_rec_fec_zeros_r1  <= rs_rec_fec_zeros;
  end

  // Place of each frame row's record, claimed by the word that opens the row and used up by
  // the row's record. A record whose row was never opened in its slot is dropped. The place
  // also keeps the opening word's mode and previous mode, because by the time the record of a
  // block's last row arrives the next block's words are being written.
  reg [CGF_BLK_FROWS-1:0] buf_rs_place_ok_q;
  reg [CGF_BLK_FROWS-1:0] buf_rs_place_rs_q;
  reg [CGF_BLK_FROWS-1:0] buf_rs_place_prev_q;
  reg [SLOT_W-1:0] buf_rs_place_slot_q[0:CGF_BLK_FROWS-1];
  reg [ADDR_W-1:0] buf_rs_place_addr_q[0:CGF_BLK_FROWS-1];
  reg [TAG_W-1:0] buf_rs_place_tag_q[0:CGF_BLK_FROWS-1];

  wire rec_store = buf_rs_rec_valid_r1 && buf_rs_place_ok_q[buf_rs_rec_frow_r1] &&
      buf_rs_place_slot_q[buf_rs_rec_frow_r1] == buf_rs_rec_slot_r1;
  wire [ADDR_W-1:0] rec_addr = buf_rs_place_addr_q[buf_rs_rec_frow_r1];
  wire [TAG_W-1:0] rec_tag = buf_rs_place_tag_q[buf_rs_rec_frow_r1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_place_ok_q   <= {CGF_BLK_FROWS{1'b0}};
      buf_rs_place_rs_q   <= {CGF_BLK_FROWS{1'b0}};
      buf_rs_place_prev_q <= {CGF_BLK_FROWS{1'b1}};
    end else begin
      if (rec_store) buf_rs_place_ok_q[buf_rs_rec_frow_r1] <= 1'b0;
      if (buf_rs_claim_c2) begin
        buf_rs_place_ok_q[buf_rs_claim_frow_c2]   <= 1'b1;
        buf_rs_place_rs_q[buf_rs_claim_frow_c2]   <= buf_rs_claim_rs_c2;
        buf_rs_place_prev_q[buf_rs_claim_frow_c2] <= buf_rs_claim_prev_c2;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_rs_claim_c2) begin
      buf_rs_place_slot_q[buf_rs_claim_frow_c2] <= buf_rs_claim_slot_c2;
      buf_rs_place_addr_q[buf_rs_claim_frow_c2] <= buf_rs_claim_addr_c2;
      buf_rs_place_tag_q[buf_rs_claim_frow_c2]  <= buf_rs_claim_tag_c2;
    end
  end

  // Record of a frame row. Rows 0 to 17 of the first RS block carry no RS parity, and a row that
  // is not decoded keeps no correction.
  wire rec_rs = buf_rs_place_rs_q[buf_rs_rec_frow_r1];
  wire rec_r5 = rec_rs && !buf_rs_place_prev_q[buf_rs_rec_frow_r1] && buf_rs_rec_frow_r1 < R5_ROWS;
  wire rec_decoded = rec_rs && !rec_r5 && buf_rs_rec_dec_r1;
  wire rec_bad = !rec_decoded || buf_rs_rec_uncorr_r1 != {WAYS{1'b0}};
  reg [FIX_W-1:0] rec_value;
  integer b;
  integer e;

  // An unused entry is stored with value zero, which corrects nothing wherever it matches
  always @* begin
    for (e = 0; e < FIX_N; e = e + 1)
    rec_value[e*SYM_W+:SYM_W] = (rec_decoded && buf_rs_rec_ent_valid_r1[e]) ?
        buf_rs_rec_ent_value_r1[e*SYM_W+:SYM_W] : {SYM_W{1'b0}};
  end

  wire [REC_W-1:0] rec_data = {rec_bad, buf_rs_rec_ent_lane_r1, rec_value};

  // Monitor counts of the row. Rows 0 to 17 of the first RS block count 16 uncorrectable
  // codewords and nothing else, and every other RS row that arrived in frame counts as decoded.
  wire cnt_on = rec_rs && buf_rs_rec_dec_r1;
  wire [POP_W-1:0] cnt_uncorr = rec_r5 ? R5_CODEWORDS : rec_decoded ? buf_rs_rec_uncorr_cws_r1 : {POP_W{1'b0}};
  wire [CNT_REC_W-1:0] cnt_data = {
    cnt_on,
    rec_decoded,
    rec_decoded ? buf_rs_rec_symbols_r1 : {SYMS_W{1'b0}},
    rec_decoded ? buf_rs_rec_corr_cws_r1 : {POP_W{1'b0}},
    cnt_uncorr,
    rec_decoded ? buf_rs_rec_fec_ones_r1 : {FEC_W{1'b0}},
    rec_decoded ? buf_rs_rec_fec_zeros_r1 : {FEC_W{1'b0}}
  };

  // Counts of the row, added one cycle later
  reg [POP_W-1:0] buf_rs_add_corr_q;
  reg [POP_W-1:0] buf_rs_add_uncorr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_add_corr_q    <= {POP_W{1'b0}};
      buf_rs_add_uncorr_q  <= {POP_W{1'b0}};
      sts_rs_corrected     <= {COUNT_W{1'b0}};
      sts_rs_uncorrectable <= {COUNT_W{1'b0}};
    end else begin
      buf_rs_add_corr_q <= (buf_rs_rec_valid_r1 && rec_decoded) ? buf_rs_rec_corr_cws_r1 : {POP_W{1'b0}};
      buf_rs_add_uncorr_q <= !(buf_rs_rec_valid_r1 && buf_rs_rec_dec_r1) ? {POP_W{1'b0}} :
                             rec_r5 ? R5_CODEWORDS : rec_decoded ? buf_rs_rec_uncorr_cws_r1 : {POP_W{1'b0}};
      sts_rs_corrected <= sts_rs_corrected + {{(COUNT_W - POP_W) {1'b0}}, buf_rs_add_corr_q};
      sts_rs_uncorrectable <= sts_rs_uncorrectable + {{(COUNT_W - POP_W) {1'b0}}, buf_rs_add_uncorr_q};
    end
  end

  // A record is fresh from its write until the readout takes it at the word that opened its
  // row. Opening a row clears its place, so a record left over from a lap before is never used.
  reg [DEPTH-1:0] buf_rs_fresh_q;
  wire fetch_s4;
  reg buf_rs_fetch_s5;
  reg [ADDR_W-1:0] buf_rs_addr_s5;
  wire [REC_W-1:0] rd_data;
  wire [CNT_REC_W-1:0] rd_cnt;
  wire [TAG_W-1:0] rd_tag;
  wire rd_hit_s6;
  reg [ADDR_W-1:0] buf_rs_addr_s6;

  // The counts and the tag share the records' macros
  wire [TAG_W+CNT_REC_W+REC_W-1:0] rd_entry;

  cgf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TAG_W + CNT_REC_W + REC_W)
  ) u_records (
      .clk      (clk),
      .ram_re   (buf_rs_fetch_s5),
      .ram_raddr(buf_rs_addr_s5),
      .ram_rdata(rd_entry),
      .ram_we   (rec_store),
      .ram_waddr(rec_addr),
      .ram_wdata({rec_tag, cnt_data, rec_data})
  );

  assign rd_data = rd_entry[REC_W-1:0];
  assign rd_cnt  = rd_entry[CNT_REC_W+REC_W-1:REC_W];
  assign rd_tag  = rd_entry[TAG_W+CNT_REC_W+REC_W-1:CNT_REC_W+REC_W];

  // Readout stage 3: block mode and the first frame row of the word
  reg [9:3] buf_rs_valid_s;
  reg [CGF_IWW-1:0] buf_rs_index_s3;
  reg [SLOT_W-1:0] buf_rs_slot_s3;
  reg [1:0] buf_rs_bank_s3;
  reg [SECT_W-1:0] buf_rs_sect_s3;
  reg [TAG_W-1:0] buf_rs_tag_s3;
  reg buf_rs_mode_s3;
  reg buf_rs_bypass_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_rs_valid_s <= 7'd0;
    else buf_rs_valid_s <= {buf_rs_valid_s[8:3], buf_rs_in_valid};
  end

  always @(posedge clk) begin
    buf_rs_index_s3 <= buf_rs_in_index;
    buf_rs_slot_s3 <= buf_rs_in_slot;
    buf_rs_bank_s3 <= buf_rs_in_pos[POS_W-1-:2];
    buf_rs_sect_s3 <= ring_sect(buf_rs_in_pos[CGF_IWW-1:0]);
    buf_rs_tag_s3 <= buf_rs_in_pos[TAG_W-1:0];
    buf_rs_mode_s3 <= buf_rs_in_rs;
    buf_rs_bypass_s3 <= buf_rs_in_bypass;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] row_prod = {{(PROD_W - CGF_IWW) {1'b0}}, buf_rs_index_s3} * ROW_MUL;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [FROW_W-1:0] buf_rs_frow_s4;
  reg [CGF_IWW-1:0] buf_rs_index_s4;
  reg [SLOT_W-1:0] buf_rs_slot_s4;
  reg [ADDR_W-1:0] buf_rs_addr_s4;
  reg [TAG_W-1:0] buf_rs_tag_s4;
  reg [9:4] buf_rs_mode_s;
  reg [9:4] buf_rs_bypass_s;

  wire [ADDR_W-1:0] rd_addr_s3 = ring_addr(buf_rs_bank_s3, buf_rs_sect_s3);

  always @(posedge clk) begin
    buf_rs_frow_s4  <= row_prod[ROW_SHIFT+:FROW_W];
    buf_rs_index_s4 <= buf_rs_index_s3;
    buf_rs_slot_s4  <= buf_rs_slot_s3;
    buf_rs_addr_s4  <= rd_addr_s3;
    buf_rs_tag_s4   <= buf_rs_tag_s3;
    buf_rs_mode_s   <= {buf_rs_mode_s[8:4], buf_rs_mode_s3};
    buf_rs_bypass_s <= {buf_rs_bypass_s[8:4], buf_rs_bypass_s3};
  end

  // Stage 4: lanes of the word in its rows and the fetch of a new last row
  wire [LANE_IDX_W-1:0] lane0_s4 = {buf_rs_index_s4, 2'b00};
  wire [LANE_IDX_W-1:0] row_next_s4 = {{(LANE_IDX_W - FROW_W) {1'b0}}, buf_rs_frow_s4} + 1'b1;
  wire [LANE_IDX_W-1:0] row_end_s4 = row_next_s4 * ROW_LANES;
  wire [LANE_IDX_W-1:0] split_wide_s4 = row_end_s4 - lane0_s4;
  wire [2:0] split_s4 = split_wide_s4 < WORD_LANES ? split_wide_s4[2:0] : 3'd4;
  wire straddle_s4 = split_s4 != 3'd4;
  wire open_s4 = straddle_s4 || split_wide_s4 == ROW_LANES;
  wire [FROW_W-1:0] frow_last_s4 = buf_rs_frow_s4 + {{(FROW_W - 1) {1'b0}}, straddle_s4};
  wire [LANE_W-1:0] pos0_s4 = INFO_LANES - split_wide_s4[LANE_W-1:0];
  wire end_s4 = split_wide_s4 <= WORD_LANES;

  reg buf_rs_cur_q;
  reg [SLOT_W-1:0] buf_rs_cur_slot_q;
  reg [FROW_W-1:0] buf_rs_cur_frow_q;

  wire same_row_s4 = buf_rs_cur_q && buf_rs_cur_slot_q == buf_rs_slot_s4 &&
      buf_rs_cur_frow_q == frow_last_s4;
  wire cont_s4 = buf_rs_cur_q && buf_rs_cur_slot_q == buf_rs_slot_s4 &&
      buf_rs_cur_frow_q == buf_rs_frow_s4;

  // Every word that opens a row fetches, and so does any other word that reaches a new row. Only
  // the opening word can find the row's record.
  assign fetch_s4 = buf_rs_valid_s[4] && (open_s4 || !same_row_s4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_cur_q      <= 1'b0;
      buf_rs_cur_slot_q <= {SLOT_W{1'b0}};
      buf_rs_cur_frow_q <= {FROW_W{1'b0}};
    end else if (fetch_s4) begin
      buf_rs_cur_q      <= 1'b1;
      buf_rs_cur_slot_q <= buf_rs_slot_s4;
      buf_rs_cur_frow_q <= frow_last_s4;
    end
  end

  // Stage 5: read of the record macros, whose enable and address come straight from flops
  reg buf_rs_fetch_s6;
  reg [2:0] buf_rs_split_s[5:9];
  reg [LANE_W-1:0] buf_rs_pos0_s[5:7];
  reg [KEY_W-1:0] buf_rs_first_s[5:7];
  reg [KEY_W-1:0] buf_rs_last_s5;
  reg [KEY_W-1:0] buf_rs_last_s6;
  reg buf_rs_open_s5;
  reg buf_rs_open_s6;
  reg [TAG_W-1:0] buf_rs_tag_s5;
  reg [TAG_W-1:0] buf_rs_tag_s6;
  reg [9:5] buf_rs_start_s;
  reg [9:5] buf_rs_end_s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_fetch_s5 <= 1'b0;
      buf_rs_fetch_s6 <= 1'b0;
    end else begin
      buf_rs_fetch_s5 <= fetch_s4;
      buf_rs_fetch_s6 <= buf_rs_fetch_s5;
    end
  end

  always @(posedge clk) begin
    buf_rs_start_s <= {buf_rs_start_s[8:5], !cont_s4};
    buf_rs_end_s   <= {buf_rs_end_s[8:5], end_s4};
  end

  always @(posedge clk) begin
    buf_rs_split_s[5] <= split_s4;
    buf_rs_split_s[6] <= buf_rs_split_s[5];
    buf_rs_split_s[7] <= buf_rs_split_s[6];
    buf_rs_split_s[8] <= buf_rs_split_s[7];
    buf_rs_split_s[9] <= buf_rs_split_s[8];
    buf_rs_pos0_s[5]  <= pos0_s4;
    buf_rs_pos0_s[6]  <= buf_rs_pos0_s[5];
    buf_rs_pos0_s[7]  <= buf_rs_pos0_s[6];
    buf_rs_first_s[5] <= {buf_rs_slot_s4, buf_rs_frow_s4};
    buf_rs_first_s[6] <= buf_rs_first_s[5];
    buf_rs_first_s[7] <= buf_rs_first_s[6];
    buf_rs_last_s5    <= {buf_rs_slot_s4, frow_last_s4};
    buf_rs_last_s6    <= buf_rs_last_s5;
    buf_rs_open_s5    <= open_s4;
    buf_rs_open_s6    <= buf_rs_open_s5;
    buf_rs_tag_s5     <= buf_rs_tag_s4;
    buf_rs_tag_s6     <= buf_rs_tag_s5;
    buf_rs_addr_s5    <= buf_rs_addr_s4;
    buf_rs_addr_s6    <= buf_rs_addr_s5;
  end

  // The fresh mark is looked up in stage 4, a cycle before the macro read, and cleared by a hit
  // in stage 6. A record written in either of the two fetch cycles is not taken and stays fresh,
  // as when the lookup and the read shared a cycle. A later word that looks up the same section
  // before the clear cannot take it again, because its offset bits differ.
  reg buf_rs_fresh_s5;
  reg buf_rs_fresh_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_fresh_q  <= {DEPTH{1'b0}};
      buf_rs_fresh_s5 <= 1'b0;
      buf_rs_fresh_s6 <= 1'b0;
    end else begin
      if (buf_rs_claim_c2) buf_rs_fresh_q[buf_rs_claim_addr_c2] <= 1'b0;
      if (rd_hit_s6) buf_rs_fresh_q[buf_rs_addr_s6] <= 1'b0;
      if (rec_store) buf_rs_fresh_q[rec_addr] <= 1'b1;
      buf_rs_fresh_s5 <= fetch_s4 && buf_rs_fresh_q[buf_rs_addr_s4];
      buf_rs_fresh_s6 <= buf_rs_fresh_s5;
    end
  end

  assign rd_hit_s6 = buf_rs_fresh_s6 && buf_rs_open_s6 && rd_tag == buf_rs_tag_s6;

  // Stage 6: the fetched record becomes the last row and the last row the previous one. A
  // row's counts stay pending until the word that ends the row takes them, so they go out once.
  reg [REC_W-1:0] buf_rs_prev_rec_q;
  reg [REC_W-1:0] buf_rs_last_rec_q;
  reg [CNT_REC_W-1:0] buf_rs_prev_cnt_q;
  reg [CNT_REC_W-1:0] buf_rs_last_cnt_q;
  reg buf_rs_prev_ok_q;
  reg buf_rs_last_ok_q;
  reg buf_rs_prev_pend_q;
  reg buf_rs_last_pend_q;
  reg [KEY_W-1:0] buf_rs_prev_tag_q;
  reg [KEY_W-1:0] buf_rs_last_tag_q;
  wire take_prev_s7;
  wire take_last_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_prev_ok_q   <= 1'b0;
      buf_rs_last_ok_q   <= 1'b0;
      buf_rs_prev_pend_q <= 1'b0;
      buf_rs_last_pend_q <= 1'b0;
      buf_rs_prev_tag_q  <= {KEY_W{1'b0}};
      buf_rs_last_tag_q  <= {KEY_W{1'b0}};
    end else if (buf_rs_fetch_s6) begin
      buf_rs_prev_ok_q   <= buf_rs_last_ok_q;
      buf_rs_last_ok_q   <= rd_hit_s6;
      buf_rs_prev_pend_q <= buf_rs_last_pend_q && !take_last_s7;
      buf_rs_last_pend_q <= rd_hit_s6 && rd_cnt[CNT_REC_W-1];
      buf_rs_prev_tag_q  <= buf_rs_last_tag_q;
      buf_rs_last_tag_q  <= buf_rs_last_s6;
    end else begin
      buf_rs_prev_pend_q <= buf_rs_prev_pend_q && !take_prev_s7;
      buf_rs_last_pend_q <= buf_rs_last_pend_q && !take_last_s7;
    end
  end

  always @(posedge clk) begin
    if (buf_rs_fetch_s6) begin
      buf_rs_prev_rec_q <= buf_rs_last_rec_q;
      buf_rs_last_rec_q <= rd_data;
      buf_rs_prev_cnt_q <= buf_rs_last_cnt_q;
      buf_rs_last_cnt_q <= rd_cnt;
    end
  end

  // Stage 7: each lane takes the values of its row whose lane matches
  wire straddle_s7 = buf_rs_split_s[7] != 3'd4;
  wire prev_good_s7 = buf_rs_prev_ok_q && !buf_rs_prev_rec_q[REC_W-1] &&
      buf_rs_prev_tag_q == buf_rs_first_s[7];
  wire last_good_s7 = buf_rs_last_ok_q && !buf_rs_last_rec_q[REC_W-1];
  wire err_s7 = !last_good_s7 || (straddle_s7 && !prev_good_s7);

  // A record that was not fresh, or is not the word's first row, must not correct anything
  wire prev_use_s7 = buf_rs_prev_ok_q && buf_rs_prev_tag_q == buf_rs_first_s[7];
  wire last_use_s7 = buf_rs_last_ok_q;

  // Stage 7: the word that ends its first row takes that row's counts
  wire end_s7 = buf_rs_valid_s[7] && buf_rs_end_s[7];
  assign take_prev_s7 = end_s7 && straddle_s7 && buf_rs_prev_pend_q &&
      buf_rs_prev_tag_q == buf_rs_first_s[7];
  assign take_last_s7 = end_s7 && !straddle_s7 && buf_rs_last_pend_q &&
      buf_rs_last_tag_q == buf_rs_first_s[7];
  wire [CNT_REC_W-1:0] row_cnt_s7 = straddle_s7 ? buf_rs_prev_cnt_q : buf_rs_last_cnt_q;

  reg [CGF_WORD-1:0] mask_s7;
  reg [REC_W-1:0] lane_rec;
  reg lane_use;
  reg [LANE_W-1:0] lane_pos;
  reg [SYM_W-1:0] fix;
  integer j;

  always @* begin
    for (j = 0; j < CGF_WLANES; j = j + 1) begin
      if (straddle_s7 && j < buf_rs_split_s[7]) begin
        lane_rec = buf_rs_prev_rec_q;
        lane_use = prev_use_s7;
        lane_pos = buf_rs_pos0_s[7] + j[LANE_W-1:0];
      end else begin
        lane_rec = buf_rs_last_rec_q;
        lane_use = last_use_s7;
        lane_pos = straddle_s7 ? j[LANE_W-1:0] - {5'd0, buf_rs_split_s[7]} :
                                 buf_rs_pos0_s[7] + j[LANE_W-1:0];
      end
      for (b = 0; b < WAYS; b = b + 1) begin
        fix = {SYM_W{1'b0}};
        for (e = 0; e < ENTRIES; e = e + 1) begin
          if (lane_rec[FIX_W+(b*ENTRIES+e)*LANE_W+:LANE_W] == lane_pos)
            fix = fix | lane_rec[(b*ENTRIES+e)*SYM_W+:SYM_W];
        end
        mask_s7[CGF_WORD-1-CGF_LANE*j-SYM_W*b-:SYM_W] = lane_use ? fix : {SYM_W{1'b0}};
      end
    end
  end

  // Stages 8 to 10
  reg [CGF_WORD-1:0] buf_rs_mask_s8;
  reg [CGF_WORD-1:0] buf_rs_mask_s9;
  reg [9:8] buf_rs_err_s;
  reg [9:8] buf_rs_take_s;
  reg [CNT_REC_W-1:0] buf_rs_cnt_s[8:9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rs_take_s  <= 2'd0;
      buf_rs_row_s10 <= 1'b0;
    end else begin
      buf_rs_take_s  <= {buf_rs_take_s[8], take_prev_s7 || take_last_s7};
      buf_rs_row_s10 <= buf_rs_take_s[9];
    end
  end

  always @(posedge clk) begin
    buf_rs_cnt_s[8] <= row_cnt_s7;
    buf_rs_cnt_s[9] <= buf_rs_cnt_s[8];
    buf_rs_split_s10 <= buf_rs_split_s[9];
    buf_rs_start_s10 <= buf_rs_start_s[9];
    buf_rs_end_s10 <= buf_rs_end_s[9];
    {buf_rs_row_dec_s10, buf_rs_symbols_s10, buf_rs_corr_s10, buf_rs_uncorr_s10,
     buf_rs_fec_ones_s10, buf_rs_fec_zeros_s10} <= buf_rs_cnt_s[9][CNT_REC_W-2:0];
  end

  // The monitor takes the mask of RS words only, so other words leave it zero
  always @(posedge clk) begin
    buf_rs_mask_s8 <= mask_s7;
    buf_rs_mask_s9 <= buf_rs_mask_s8;
    buf_rs_mask_s10 <= (buf_rs_valid_s[9] && buf_rs_mode_s[9]) ? buf_rs_mask_s9 : {CGF_WORD{1'b0}};
    buf_rs_err_s <= {buf_rs_err_s[8], err_s7};
    buf_rs_err_s10 <= buf_rs_err_s[9];
    buf_rs_word_s10 <= buf_rs_valid_s[9] && buf_rs_mode_s[9];
    buf_rs_bypass_s10 <= buf_rs_valid_s[9] && buf_rs_bypass_s[9];
  end

endmodule
