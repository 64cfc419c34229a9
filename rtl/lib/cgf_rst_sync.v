// Reset synchronizer wrapper: asynchronous assertion, release after STAGES clocks
module cgf_rst_sync #(
    parameter integer STAGES = 3
) (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  reg [STAGES-1:0] rst_sync_q;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) rst_sync_q <= {STAGES{1'b0}};
    else rst_sync_q <= {rst_sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_out_n = rst_sync_q[STAGES-1];

endmodule
