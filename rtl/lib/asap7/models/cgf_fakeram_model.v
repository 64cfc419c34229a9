// Behavioral fakeram7 macro for gate-level simulation. The output holds through writes and
// idle cycles, which is what the one-port wrapper promises.
module cgf_fakeram_model #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 256,
    parameter integer AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             ce_in,
    input  wire             we_in,
    input  wire [   AW-1:0] addr_in,
    input  wire [WIDTH-1:0] wd_in,
    output reg  [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
