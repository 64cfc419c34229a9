// One-port RAM wrapper, behavioral model. Read data is registered (one cycle).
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
    output reg  [WIDTH-1:0] ram_rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ram_en) begin
      if (ram_we) mem[ram_addr] <= ram_wdata;
      else ram_rdata <= mem[ram_addr];
    end
  end

endmodule
