// 1R1W RAM wrapper, behavioral model. Read data is registered (one cycle).
// A read and a write of one address in one cycle return the old data.
module cgf_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             ram_re,
    input  wire [   AW-1:0] ram_raddr,
    output reg  [WIDTH-1:0] ram_rdata,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_waddr,
    input  wire [WIDTH-1:0] ram_wdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_we) mem[ram_waddr] <= ram_wdata;
  end

  always @(posedge clk) begin
    if (ram_re) ram_rdata <= mem[ram_raddr];
  end

endmodule
