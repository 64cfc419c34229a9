// Behavioral fakeregfile macro for gate-level simulation. A read and a write of one address
// in one cycle return the old data, and the output holds when no read is enabled.
module cgf_fakeregfile_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW = $clog2(DEPTH)
) (
    input  wire             rclk,
    input  wire             ren_in,
    input  wire [   AW-1:0] raddr_in,
    output reg  [WIDTH-1:0] rdata_out,
    input  wire             wclk,
    input  wire             wen_in,
    input  wire [   AW-1:0] waddr_in,
    input  wire [WIDTH-1:0] wdata_in,
    input  wire [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
