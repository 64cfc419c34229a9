// 1R1W RAM wrapper for ASAP7 synthesis, same ports and timing as the behavioral model.
// An array of more than 4,096 bits is tiled from one fakeregfile shape, chosen for the fewest
// macros and then the least area. Smaller arrays stay in flops.
module cgf_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             ram_re,
    input  wire [   AW-1:0] ram_raddr,
    output wire [WIDTH-1:0] ram_rdata,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_waddr,
    input  wire [WIDTH-1:0] ram_wdata
);

  localparam integer FLOP_BITS = 4096;
  localparam integer KINDS = 3;

  // fakeregfile shapes and their Liberty areas in um^2
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        1: macro_depth = 128;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 229;
        1: macro_area = 275;
        default: macro_area = 82;
      endcase
    end
  endfunction

  `include "cgf_asap7_pick.vh"

  localparam integer KIND = macro_pick(0);
  localparam integer MD = macro_depth(KIND);
  localparam integer MW = macro_width(KIND);
  localparam integer MAW = $clog2(MD);
  localparam integer ROWS = (DEPTH + MD - 1) / MD;
  localparam integer COLS = (WIDTH + MW - 1) / MW;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ram_we) mem[ram_waddr] <= ram_wdata;
      end

      always @(posedge clk) begin
        if (ram_re) rdata_q <= mem[ram_raddr];
      end

      assign ram_rdata = rdata_q;
    end else begin : g_macros
      wire [         MAW-1:0] tile_raddr;
      wire [         MAW-1:0] tile_waddr;
      wire [       ROW_W-1:0] tile_rrow;
      wire [       ROW_W-1:0] tile_wrow;
      wire [     COLS*MW-1:0] tile_wdata;
      wire [ROWS*COLS*MW-1:0] tile_rdata;
      reg  [       ROW_W-1:0] tile_rrow_q;

      // Address split
      if (AW > MAW) begin : g_deep
        assign tile_raddr = ram_raddr[MAW-1:0];
        assign tile_waddr = ram_waddr[MAW-1:0];
        assign tile_rrow  = ram_raddr[AW-1:MAW];
        assign tile_wrow  = ram_waddr[AW-1:MAW];
      end else if (AW == MAW) begin : g_exact
        assign tile_raddr = ram_raddr;
        assign tile_waddr = ram_waddr;
        assign tile_rrow  = {ROW_W{1'b0}};
        assign tile_wrow  = {ROW_W{1'b0}};
      end else begin : g_shallow
        assign tile_raddr = {{(MAW - AW) {1'b0}}, ram_raddr};
        assign tile_waddr = {{(MAW - AW) {1'b0}}, ram_waddr};
        assign tile_rrow  = {ROW_W{1'b0}};
        assign tile_wrow  = {ROW_W{1'b0}};
      end

      if (COLS * MW > WIDTH) begin : g_pad
        assign tile_wdata = {{(COLS * MW - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_nopad
        assign tile_wdata = ram_wdata;
      end

      always @(posedge clk) begin
        if (ram_re) tile_rrow_q <= tile_rrow;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          cgf_asap7_rf #(
              .DEPTH(MD),
              .WIDTH(MW)
          ) u_macro (
              .clk  (clk),
              .re   (ram_re && (tile_rrow == r)),
              .raddr(tile_raddr),
              .rdata(tile_rdata[(r*COLS+c)*MW+:MW]),
              .we   (ram_we && (tile_wrow == r)),
              .waddr(tile_waddr),
              .wdata(tile_wdata[c*MW+:MW])
          );
        end
      end

      assign ram_rdata = tile_rdata[tile_rrow_q*COLS*MW+:WIDTH];
    end
  endgenerate

endmodule
