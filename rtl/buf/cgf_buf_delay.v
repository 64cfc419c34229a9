// Data delay buffer: 6,144 info words in three banks of 2,048, each bank its own RAM. Words
// are written in completion order at a free-running pointer and read back in the same order,
// one per buf_dly_go pulse, so the read trails the write by more than a bank. Each word keeps
// its tags, its block's FEC mode and bypass, and the ring address where its run of consecutive
// words started, which later tells a word of the decoded block from a stale one in the same slot.
module cgf_buf_delay (
    clk,
    rst_n,
    buf_dly_wr,
    buf_dly_wr_data,
    buf_dly_wr_index,
    buf_dly_wr_slot,
    buf_dly_wr_sof,
    buf_dly_wr_sync,
    buf_dly_wr_rs,
    buf_dly_wr_bypass,
    buf_dly_wr_base,
    buf_dly_wr_pos,
    buf_dly_go,
    buf_dly_rd_valid_q,
    buf_dly_rd_data_q,
    buf_dly_rd_index_q,
    buf_dly_rd_slot_q,
    buf_dly_rd_base_q,
    buf_dly_rd_pos_q,
    buf_dly_rd_sof_q,
    buf_dly_rd_sync_q,
    buf_dly_rd_rs_q,
    buf_dly_rd_bypass_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_ring.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam integer BANK_W = 2;
  localparam integer OFF_W = CGF_IWW;
  localparam integer BASE_W = BANK_W + OFF_W;

  input wire clk;
  input wire rst_n;
  input wire buf_dly_wr;
  input wire [CGF_WORD-1:0] buf_dly_wr_data;
  input wire [CGF_IWW-1:0] buf_dly_wr_index;
  input wire [SLOT_W-1:0] buf_dly_wr_slot;
  input wire buf_dly_wr_sof;
  input wire buf_dly_wr_sync;
  input wire buf_dly_wr_rs;
  input wire buf_dly_wr_bypass;
  output wire [BASE_W-1:0] buf_dly_wr_base;
  output wire [BASE_W-1:0] buf_dly_wr_pos;
  input wire buf_dly_go;
  output reg buf_dly_rd_valid_q;
  output reg [CGF_WORD-1:0] buf_dly_rd_data_q;
  output reg [CGF_IWW-1:0] buf_dly_rd_index_q;
  output reg [SLOT_W-1:0] buf_dly_rd_slot_q;
  output reg [BASE_W-1:0] buf_dly_rd_base_q;
  output reg [BASE_W-1:0] buf_dly_rd_pos_q;
  output reg buf_dly_rd_sof_q;
  output reg buf_dly_rd_sync_q;
  output reg buf_dly_rd_rs_q;
  output reg buf_dly_rd_bypass_q;

  localparam integer BANKS = CGF_RING_BANKS;
  localparam integer LAST_WORD = CGF_RING_BANK_WORDS - 1;
  localparam [OFF_W-1:0] OFF_LAST = LAST_WORD[OFF_W-1:0];
  localparam [BANK_W-1:0] BANK_LAST = BANKS[BANK_W-1:0] - 1'b1;

  // Entry fields
  localparam integer ENT_DATA = 0;
  localparam integer ENT_INDEX = ENT_DATA + CGF_WORD;
  localparam integer ENT_SLOT = ENT_INDEX + CGF_IWW;
  localparam integer ENT_BASE = ENT_SLOT + SLOT_W;
  localparam integer ENT_SOF = ENT_BASE + BASE_W;
  localparam integer ENT_SYNC = ENT_SOF + 1;
  localparam integer ENT_RS = ENT_SYNC + 1;
  localparam integer ENT_BYPASS = ENT_RS + 1;
  localparam integer ENT_W = ENT_BYPASS + 1;

  // Pointers
  reg [BANK_W-1:0] buf_dly_wbank_q;
  reg [ OFF_W-1:0] buf_dly_woff_q;
  reg [BANK_W-1:0] buf_dly_rbank_q;
  reg [ OFF_W-1:0] buf_dly_roff_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_dly_wbank_q <= {BANK_W{1'b0}};
      buf_dly_woff_q  <= {OFF_W{1'b0}};
      buf_dly_rbank_q <= {BANK_W{1'b0}};
      buf_dly_roff_q  <= {OFF_W{1'b0}};
    end else begin
      if (buf_dly_wr) begin
        if (buf_dly_woff_q == OFF_LAST) begin
          buf_dly_woff_q <= {OFF_W{1'b0}};
          buf_dly_wbank_q <= (buf_dly_wbank_q == BANK_LAST) ? {BANK_W{1'b0}} :
              buf_dly_wbank_q + 1'b1;
        end else begin
          buf_dly_woff_q <= buf_dly_woff_q + 1'b1;
        end
      end

      if (buf_dly_go) begin
        if (buf_dly_roff_q == OFF_LAST) begin
          buf_dly_roff_q <= {OFF_W{1'b0}};
          buf_dly_rbank_q <= (buf_dly_rbank_q == BANK_LAST) ? {BANK_W{1'b0}} :
              buf_dly_rbank_q + 1'b1;
        end else begin
          buf_dly_roff_q <= buf_dly_roff_q + 1'b1;
        end
      end
    end
  end

  // Run tracking
  reg buf_dly_prev_valid_q;
  reg [SLOT_W-1:0] buf_dly_prev_slot_q;
  reg [CGF_IWW-1:0] buf_dly_prev_index_q;
  reg [BASE_W-1:0] buf_dly_prev_base_q;

  wire buf_dly_continues = buf_dly_prev_valid_q && (buf_dly_wr_slot == buf_dly_prev_slot_q) &&
      (buf_dly_wr_index != {CGF_IWW{1'b0}}) && (buf_dly_wr_index == buf_dly_prev_index_q + 1'b1);

  assign buf_dly_wr_pos  = {buf_dly_wbank_q, buf_dly_woff_q};
  assign buf_dly_wr_base = buf_dly_continues ? buf_dly_prev_base_q : buf_dly_wr_pos;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_dly_prev_valid_q <= 1'b0;
      buf_dly_prev_slot_q  <= {SLOT_W{1'b0}};
      buf_dly_prev_index_q <= {CGF_IWW{1'b0}};
      buf_dly_prev_base_q  <= {BASE_W{1'b0}};
    end else if (buf_dly_wr) begin
      buf_dly_prev_valid_q <= 1'b1;
      buf_dly_prev_slot_q  <= buf_dly_wr_slot;
      buf_dly_prev_index_q <= buf_dly_wr_index;
      buf_dly_prev_base_q  <= buf_dly_wr_base;
    end
  end

  // Banks
  wire [ENT_W-1:0] buf_dly_wentry = {
    buf_dly_wr_bypass,
    buf_dly_wr_rs,
    buf_dly_wr_sync,
    buf_dly_wr_sof,
    buf_dly_wr_base,
    buf_dly_wr_slot,
    buf_dly_wr_index,
    buf_dly_wr_data
  };
  reg [ENT_W-1:0] buf_dly_wentry_s1;
  wire [ENT_W-1:0] buf_dly_rentry[0:BANKS-1];

  always @(posedge clk) begin
    if (buf_dly_wr) buf_dly_wentry_s1 <= buf_dly_wentry;
  end

  // Each bank registers its own port controls, one cycle after the pointers
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire buf_dly_bank_wr = buf_dly_wr && (buf_dly_wbank_q == b);
      wire buf_dly_bank_rd = buf_dly_go && (buf_dly_rbank_q == b);
      reg buf_dly_en_s1;
      reg buf_dly_we_s1;
      reg [OFF_W-1:0] buf_dly_addr_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_dly_en_s1   <= 1'b0;
          buf_dly_we_s1   <= 1'b0;
          buf_dly_addr_s1 <= {OFF_W{1'b0}};
        end else begin
          buf_dly_en_s1   <= buf_dly_bank_wr || buf_dly_bank_rd;
          buf_dly_we_s1   <= buf_dly_bank_wr;
          buf_dly_addr_s1 <= buf_dly_bank_wr ? buf_dly_woff_q : buf_dly_roff_q;
        end
      end

      cgf_ram_1p #(
          .DEPTH(CGF_RING_BANK_WORDS),
          .WIDTH(ENT_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (buf_dly_en_s1),
          .ram_we   (buf_dly_we_s1),
          .ram_addr (buf_dly_addr_s1),
          .ram_wdata(buf_dly_wentry_s1),
          .ram_rdata(buf_dly_rentry[b])
      );
    end
  endgenerate

  // Read data select
  reg              buf_dly_rd_s1;
  reg              buf_dly_rd_s2;
  reg [BANK_W-1:0] buf_dly_rbank_s1;
  reg [BANK_W-1:0] buf_dly_rbank_s2;
  reg [ OFF_W-1:0] buf_dly_roff_s1;
  reg [ OFF_W-1:0] buf_dly_roff_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_dly_rd_s1 <= 1'b0;
      buf_dly_rd_s2 <= 1'b0;
      buf_dly_rbank_s1 <= {BANK_W{1'b0}};
      buf_dly_rbank_s2 <= {BANK_W{1'b0}};
      buf_dly_rd_valid_q <= 1'b0;
    end else begin
      buf_dly_rd_s1 <= buf_dly_go;
      buf_dly_rd_s2 <= buf_dly_rd_s1;
      if (buf_dly_go) buf_dly_rbank_s1 <= buf_dly_rbank_q;
      buf_dly_rbank_s2   <= buf_dly_rbank_s1;
      buf_dly_rd_valid_q <= buf_dly_rd_s2;
    end
  end

  // Ring offset of the word in flight, for the RS record of the frame row it opens
  always @(posedge clk) begin
    if (buf_dly_go) buf_dly_roff_s1 <= buf_dly_roff_q;
    buf_dly_roff_s2 <= buf_dly_roff_s1;
  end

  wire [ENT_W-1:0] buf_dly_rentry_s2 = buf_dly_rentry[buf_dly_rbank_s2];

  always @(posedge clk) begin
    if (buf_dly_rd_s2) begin
      buf_dly_rd_data_q  <= buf_dly_rentry_s2[ENT_DATA+:CGF_WORD];
      buf_dly_rd_index_q <= buf_dly_rentry_s2[ENT_INDEX+:CGF_IWW];
      buf_dly_rd_slot_q  <= buf_dly_rentry_s2[ENT_SLOT+:SLOT_W];
      buf_dly_rd_base_q  <= buf_dly_rentry_s2[ENT_BASE+:BASE_W];
      buf_dly_rd_pos_q   <= {buf_dly_rbank_s2, buf_dly_roff_s2};
      buf_dly_rd_sof_q   <= buf_dly_rentry_s2[ENT_SOF];
      buf_dly_rd_sync_q  <= buf_dly_rentry_s2[ENT_SYNC];
      buf_dly_rd_rs_q    <= buf_dly_rentry_s2[ENT_RS];
      buf_dly_rd_bypass_q <= buf_dly_rentry_s2[ENT_BYPASS];
    end
  end

endmodule
