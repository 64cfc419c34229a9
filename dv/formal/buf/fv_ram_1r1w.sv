// Register-file model for the pacing proof: read data are free except at one tracked address,
// which holds what was last written there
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

  // The tracked address and the free data are left undriven, and the harness pins the address
  wire [AW-1:0] fv_addr;
  wire [WIDTH-1:0] fv_free;
  reg [WIDTH-1:0] fv_word;

  always @(posedge clk) begin
    if (ram_we && ram_waddr == fv_addr) fv_word <= ram_wdata;
    if (ram_re) ram_rdata <= (ram_raddr == fv_addr) ? fv_word : fv_free;
  end

endmodule
