// Readout pacing for the block buffer. Every buf_pace_first pulse comes back exactly DELAY
// cycles later on buf_pace_go_q, so the output pacing is the input pacing delayed. The pulses
// are packed 64 to a word into a small 1R1W RAM with one write and one read every 64 cycles,
// which keeps a 5,800-cycle delay out of flops. After reset the output stays low until the
// words read back were written since the reset.
module cgf_buf_pace #(
    parameter integer DELAY = 5802
) (
    input  wire clk,
    input  wire rst_n,
    input  wire buf_pace_first,
    output reg  buf_pace_go_q
);

  localparam integer PACK = 64;
  localparam integer PHASE_W = 6;
  localparam integer DEPTH = 128;
  localparam integer ADDR_W = 7;

  // DELAY = PACK * LAG + READ_PHASE + 2
  localparam integer LAG = (DELAY - 2) / PACK;
  localparam integer READ_PHASE = (DELAY - 2) % PACK;
  localparam [PHASE_W-1:0] PHASE_READ = READ_PHASE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAST = {PHASE_W{1'b1}};

  reg  [PHASE_W-1:0] buf_pace_phase_q;
  reg  [ ADDR_W-1:0] buf_pace_waddr_q;
  reg  [   PACK-2:0] buf_pace_pack_q;
  reg  [   PACK-1:0] buf_pace_unpack_q;
  reg                buf_pace_full_q;
  reg                buf_pace_rd_q;
  reg                buf_pace_live_q;
  wire [   PACK-1:0] buf_pace_rdata;

  wire               buf_pace_wr = (buf_pace_phase_q == PHASE_LAST);
  wire               buf_pace_rd = (buf_pace_phase_q == PHASE_READ);
  wire [   PACK-1:0] buf_pace_wdata = {buf_pace_pack_q[PACK-2:0], buf_pace_first};
  wire [ ADDR_W-1:0] buf_pace_raddr = buf_pace_waddr_q - LAG[ADDR_W-1:0];

  // The word read now was written since reset once LAG words have gone in
  wire               buf_pace_rd_live = buf_pace_full_q || (buf_pace_waddr_q == LAG[ADDR_W-1:0]);

  cgf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(PACK)
  ) u_ring (
      .clk      (clk),
      .ram_re   (buf_pace_rd),
      .ram_raddr(buf_pace_raddr),
      .ram_rdata(buf_pace_rdata),
      .ram_we   (buf_pace_wr),
      .ram_waddr(buf_pace_waddr_q),
      .ram_wdata(buf_pace_wdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_pace_phase_q <= {PHASE_W{1'b0}};
      buf_pace_waddr_q <= {ADDR_W{1'b0}};
      buf_pace_pack_q <= {(PACK - 1) {1'b0}};
      buf_pace_unpack_q <= {PACK{1'b0}};
      buf_pace_full_q <= 1'b0;
      buf_pace_rd_q <= 1'b0;
      buf_pace_live_q <= 1'b0;
      buf_pace_go_q <= 1'b0;
    end else begin
      buf_pace_phase_q <= buf_pace_phase_q + 1'b1;
      buf_pace_pack_q  <= buf_pace_wdata[PACK-2:0];
      if (buf_pace_wr) buf_pace_waddr_q <= buf_pace_waddr_q + 1'b1;

      buf_pace_rd_q <= buf_pace_rd;
      if (buf_pace_rd) begin
        buf_pace_live_q <= buf_pace_rd_live;
        buf_pace_full_q <= buf_pace_rd_live;
      end

      // Unpack oldest flag first
      if (buf_pace_rd_q) begin
        buf_pace_go_q <= buf_pace_live_q && buf_pace_rdata[PACK-1];
        buf_pace_unpack_q <= buf_pace_live_q ? {buf_pace_rdata[PACK-2:0], 1'b0} : {PACK{1'b0}};
      end else begin
        buf_pace_go_q <= buf_pace_unpack_q[PACK-1];
        buf_pace_unpack_q <= {buf_pace_unpack_q[PACK-2:0], 1'b0};
      end
    end
  end

endmodule
