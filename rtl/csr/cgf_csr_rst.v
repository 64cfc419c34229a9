// Reset sequencer: synchronized requests, crossing holds and the both-resets reset.
// The reset behind each request is asserted one cycle after the two-flop synchronized
// request and released three edges after the input rises. The holds end two cycles later.
module cgf_csr_rst (
    clk,
    rst_n,
    presetn,
    rst_both_n,
    rst_dp_n,
    rst_dp_run,
    rst_dp_hold,
    rst_reg_n,
    rst_reg_run,
    rst_reg_hold
);

  localparam integer CHAIN = 5;
  localparam integer SYNC_STAGE = 1;
  localparam integer RESET_STAGE = 2;
  localparam integer HOLD_STAGE = 4;

  input wire clk;
  input wire rst_n;
  input wire presetn;
  output wire rst_both_n;
  output wire rst_dp_n;
  output wire rst_dp_run;
  output wire rst_dp_hold;
  output wire rst_reg_n;
  output wire rst_reg_run;
  output wire rst_reg_hold;

  // Power-on reset, both inputs low
  wire rst_any_n;

  assign rst_any_n = rst_n | presetn;

  cgf_rst_sync u_both_sync (
      .clk      (clk),
      .rst_in_n (rst_any_n),
      .rst_out_n(rst_both_n)
  );

  // Request chains. The chains are cleared without synchronization when both inputs are low.
  // That is safe because every stage but the first has a low input then, and the first is the
  // synchronizer stage.
  reg [CHAIN-1:0] rst_dp_chain_q;
  reg [CHAIN-1:0] rst_reg_chain_q;

  always @(posedge clk or negedge rst_any_n) begin
    if (!rst_any_n) begin
      rst_dp_chain_q  <= {CHAIN{1'b0}};
      rst_reg_chain_q <= {CHAIN{1'b0}};
    end else begin
      rst_dp_chain_q  <= {rst_dp_chain_q[CHAIN-2:0], rst_n};
      rst_reg_chain_q <= {rst_reg_chain_q[CHAIN-2:0], presetn};
    end
  end

  // Datapath side
  assign rst_dp_n = rst_dp_chain_q[RESET_STAGE];
  assign rst_dp_run = rst_dp_chain_q[SYNC_STAGE] & rst_dp_chain_q[RESET_STAGE];
  assign rst_dp_hold = ~(rst_dp_chain_q[SYNC_STAGE] & rst_dp_chain_q[HOLD_STAGE]);

  // Register side
  assign rst_reg_n = rst_reg_chain_q[RESET_STAGE];
  assign rst_reg_run = rst_reg_chain_q[SYNC_STAGE] & rst_reg_chain_q[RESET_STAGE];
  assign rst_reg_hold = ~(rst_reg_chain_q[SYNC_STAGE] & rst_reg_chain_q[HOLD_STAGE]);

endmodule
