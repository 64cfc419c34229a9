// Flip bitmap of one block slot: 32 one-port banks of 32 tiles, tile (I,J) in bank
// (I+J) mod 32 at word I, bit 32y+x for row 32I+y and column 32J+x.
// The port schedule runs one cycle ahead of the banks, which register their own controls.
// A pair update reads all banks in the cycle after its request and writes the XOR back in
// the next (row pass 1 writes without reading). A readout fetch reads tile row I from every
// bank and returns row y of each tile two cycles later, still in bank order.
module cgf_buf_bitmap (
    clk,
    rst_n,
    buf_bm_upd,
    buf_bm_upd_first,
    buf_bm_upd_col,
    buf_bm_upd_pair,
    buf_bm_upd_mask,
    buf_bm_fetch,
    buf_bm_fetch_tile,
    buf_bm_fetch_line,
    buf_bm_row,
    buf_bm_upd_rd,
    buf_bm_upd_wr,
    buf_bm_drop
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILE_W = $clog2(CGF_NTILE);
  localparam integer LINE_W = $clog2(CGF_TILE);
  localparam integer TILE_BITS = CGF_TILE * CGF_TILE;
  localparam integer MASK_W = CGF_NTILE * TILE_BITS;

  input wire clk;
  input wire rst_n;
  input wire buf_bm_upd;
  input wire buf_bm_upd_first;
  input wire buf_bm_upd_col;
  input wire [TILE_W-1:0] buf_bm_upd_pair;
  input wire [MASK_W-1:0] buf_bm_upd_mask;
  input wire buf_bm_fetch;
  input wire [TILE_W-1:0] buf_bm_fetch_tile;
  input wire [LINE_W-1:0] buf_bm_fetch_line;
  output wire [CGF_GRID-1:0] buf_bm_row;
  output wire buf_bm_upd_rd;
  output wire buf_bm_upd_wr;
  output wire buf_bm_drop;

  // Port schedule. A fetch always wins, and an update that loses its read or write is dropped.
  reg               buf_bm_wr_q;
  reg               buf_bm_wr_first_q;
  reg               buf_bm_wr_col_q;
  reg  [TILE_W-1:0] buf_bm_wr_pair_q;
  reg  [LINE_W-1:0] buf_bm_line_q;

  wire              buf_bm_rd_req = buf_bm_upd && !buf_bm_upd_first;
  wire              buf_bm_rd_busy = buf_bm_fetch || buf_bm_wr_q;
  wire              buf_bm_keep = buf_bm_upd && !(buf_bm_rd_req && buf_bm_rd_busy);

  assign buf_bm_upd_rd = buf_bm_rd_req && !buf_bm_rd_busy;
  assign buf_bm_upd_wr = buf_bm_wr_q && !buf_bm_fetch;
  assign buf_bm_drop   = (buf_bm_upd && !buf_bm_keep) || (buf_bm_wr_q && buf_bm_fetch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_bm_wr_q <= 1'b0;
      buf_bm_wr_first_q <= 1'b0;
      buf_bm_wr_col_q <= 1'b0;
      buf_bm_wr_pair_q <= {TILE_W{1'b0}};
      buf_bm_line_q <= {LINE_W{1'b0}};
    end else begin
      buf_bm_wr_q <= buf_bm_keep;
      if (buf_bm_upd) begin
        buf_bm_wr_first_q <= buf_bm_upd_first;
        buf_bm_wr_col_q   <= buf_bm_upd_col;
        buf_bm_wr_pair_q  <= buf_bm_upd_pair;
      end
      if (buf_bm_fetch) buf_bm_line_q <= buf_bm_fetch_line;
    end
  end

  // Line select follows the fetch to its read data
  reg [LINE_W-1:0] buf_bm_line_s2;

  always @(posedge clk) begin
    buf_bm_line_s2 <= buf_bm_line_q;
  end

  // Banks
  genvar b;
  generate
    for (b = 0; b < CGF_NTILE; b = b + 1) begin : g_bank
      localparam [TILE_W-1:0] BANK = b[TILE_W-1:0];

      wire [TILE_W-1:0] buf_bm_rd_addr = buf_bm_upd_col ? BANK - buf_bm_upd_pair : buf_bm_upd_pair;
      wire [TILE_W-1:0] buf_bm_wr_addr = buf_bm_wr_col_q ?
          BANK - buf_bm_wr_pair_q : buf_bm_wr_pair_q;
      wire [TILE_W-1:0] buf_bm_addr = buf_bm_fetch ? buf_bm_fetch_tile :
          (buf_bm_wr_q ? buf_bm_wr_addr : buf_bm_rd_addr);
      wire [TILE_BITS-1:0] buf_bm_rdata;

      // Read data goes through one XOR straight into the write port of the next cycle, so the
      // next pair's read two cycles after ours never meets our write.
      cgf_buf_bank #(
          .DEPTH(CGF_NTILE),
          .WIDTH(TILE_BITS)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .buf_bk_en   (buf_bm_fetch || buf_bm_upd_rd || buf_bm_upd_wr),
          .buf_bk_we   (buf_bm_upd_wr),
          .buf_bk_clear(buf_bm_wr_first_q),
          .buf_bk_addr (buf_bm_addr),
          .buf_bk_mask (buf_bm_upd_mask[b*TILE_BITS+:TILE_BITS]),
          .buf_bk_rdata(buf_bm_rdata)
      );

      assign buf_bm_row[b*CGF_TILE+:CGF_TILE] = buf_bm_rdata[buf_bm_line_s2*CGF_TILE+:CGF_TILE];
    end
  endgenerate

endmodule
