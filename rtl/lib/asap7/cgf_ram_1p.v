// One-port RAM wrapper for ASAP7 synthesis, same ports and timing as the behavioral model.
// An array of more than 4,096 bits is tiled from one fakeram7 shape, chosen for the fewest
// macros and then the least area, with the high address bits selecting a row of macros.
// Smaller arrays stay in flops.
module cgf_ram_1p #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 256,
    parameter integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  localparam integer FLOP_BITS = 4096;
  localparam integer KINDS = 9;

  // fakeram7 shapes and their Liberty areas in um^2
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 64;
        1: macro_depth = 256;
        2: macro_depth = 2048;
        3: macro_depth = 128;
        4: macro_depth = 256;
        5: macro_depth = 256;
        6: macro_depth = 64;
        7: macro_depth = 64;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 39;
        3: macro_width = 64;
        4: macro_width = 32;
        5: macro_width = 34;
        6: macro_width = 21;
        7: macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 1517;
        1: macro_area = 2752;
        2: macro_area = 3354;
        3: macro_area = 344;
        4: macro_area = 344;
        5: macro_area = 365;
        6: macro_area = 56;
        7: macro_area = 67;
        default: macro_area = 75;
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
        if (ram_en) begin
          if (ram_we) mem[ram_addr] <= ram_wdata;
          else rdata_q <= mem[ram_addr];
        end
      end

      assign ram_rdata = rdata_q;
    end else begin : g_macros
      wire [         MAW-1:0] tile_addr;
      wire [       ROW_W-1:0] tile_row;
      wire [     COLS*MW-1:0] tile_wdata;
      wire [ROWS*COLS*MW-1:0] tile_rdata;
      reg  [       ROW_W-1:0] tile_row_q;

      // Address split
      if (AW > MAW) begin : g_deep
        assign tile_addr = ram_addr[MAW-1:0];
        assign tile_row  = ram_addr[AW-1:MAW];
      end else if (AW == MAW) begin : g_exact
        assign tile_addr = ram_addr;
        assign tile_row  = {ROW_W{1'b0}};
      end else begin : g_shallow
        assign tile_addr = {{(MAW - AW) {1'b0}}, ram_addr};
        assign tile_row  = {ROW_W{1'b0}};
      end

      if (COLS * MW > WIDTH) begin : g_pad
        assign tile_wdata = {{(COLS * MW - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_nopad
        assign tile_wdata = ram_wdata;
      end

      // The read mux follows the row of the last read, as the macros hold their output
      always @(posedge clk) begin
        if (ram_en && !ram_we) tile_row_q <= tile_row;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          cgf_asap7_sp #(
              .DEPTH(MD),
              .WIDTH(MW)
          ) u_macro (
              .clk  (clk),
              .ce   (ram_en && (tile_row == r)),
              .we   (ram_we),
              .addr (tile_addr),
              .wdata(tile_wdata[c*MW+:MW]),
              .rdata(tile_rdata[(r*COLS+c)*MW+:MW])
          );
        end
      end

      assign ram_rdata = tile_rdata[tile_row_q*COLS*MW+:WIDTH];
    end
  endgenerate

endmodule
