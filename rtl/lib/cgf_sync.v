// Bit synchronizer wrapper, STAGES flops per bit with asynchronous reset
module cgf_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] sync_in,
    output wire [WIDTH-1:0] sync_out
);

  reg [STAGES*WIDTH-1:0] sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= {(STAGES * WIDTH) {1'b0}};
    else sync_q <= {sync_q[(STAGES-1)*WIDTH-1:0], sync_in};
  end

  assign sync_out = sync_q[STAGES*WIDTH-1-:WIDTH];

endmodule
