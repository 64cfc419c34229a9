// Key equation solver of one codeword: inversionless Berlekamp-Massey over the 16 syndromes,
// two cycles an iteration, then eight cycles that form the evaluator Omega = Lambda S mod x^8
// on the same discrepancy products. Lambda comes out scaled by a nonzero constant, which
// changes neither its roots nor the Forney quotients. Lambda is kept to degree 8: once the
// length passes 8 the codeword is uncorrectable whatever the higher terms would be.
module cgf_rs_kes (
    clk,
    rs_kes_syn,
    rs_kes_load,
    rs_kes_calc,
    rs_kes_update,
    rs_kes_omega,
    rs_kes_round,
    rs_kes_lambda,
    rs_kes_eval,
    rs_kes_len
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"
  `include "cgf_rs_func.vh"

  localparam integer KES_TAPS = CGF_RS_T + 1;
  localparam integer KES_PW = KES_TAPS * CGF_RS_M;
  localparam integer KES_EW = CGF_RS_T * CGF_RS_M;
  localparam integer KES_WW = KES_PW - CGF_RS_M;
  localparam integer KES_LW = 5;
  localparam integer KES_RW = 4;
  localparam [CGF_RS_M-1:0] KES_ONE = 1;

  input wire clk;
  input wire [CGF_RS_CW-1:0] rs_kes_syn;
  input wire rs_kes_load;
  input wire rs_kes_calc;
  input wire rs_kes_update;
  input wire rs_kes_omega;
  input wire [KES_RW-1:0] rs_kes_round;
  output reg [KES_PW-1:0] rs_kes_lambda;
  output reg [KES_EW-1:0] rs_kes_eval;
  output reg [KES_LW-1:0] rs_kes_len;

  reg [KES_PW-1:0] kes_prev;
  reg [CGF_RS_M-1:0] kes_gamma;
  reg [CGF_RS_M-1:0] kes_delta;
  reg [CGF_RS_CW-1:0] kes_queue;
  reg [KES_WW-1:0] kes_window;

  // Window S_k down to S_(k-8) after this cycle's shift, and the discrepancy on it
  wire [KES_PW-1:0] kes_shifted = {kes_window, kes_queue[CGF_RS_M-1:0]};
  reg [CGF_RS_M-1:0] kes_sum;
  integer i;

  always @* begin
    kes_sum = {CGF_RS_M{1'b0}};
    for (i = 0; i < KES_TAPS; i = i + 1)
    kes_sum = kes_sum ^
        rs_mul(rs_kes_lambda[CGF_RS_M*i+:CGF_RS_M], kes_shifted[CGF_RS_M*i+:CGF_RS_M]);
  end

  // Lambda <- gamma Lambda + delta x B
  reg [KES_PW-1:0] kes_next;

  always @* begin
    kes_next = {KES_PW{1'b0}};
    for (i = 0; i < KES_TAPS; i = i + 1) begin
      kes_next[CGF_RS_M*i+:CGF_RS_M] = rs_mul(kes_gamma, rs_kes_lambda[CGF_RS_M*i+:CGF_RS_M]);
      if (i > 0)
        kes_next[CGF_RS_M*i+:CGF_RS_M] = kes_next[CGF_RS_M*i+:CGF_RS_M] ^ rs_mul(
          kes_delta, kes_prev[CGF_RS_M*(i-1)+:CGF_RS_M]
        );
    end
  end

  wire [KES_LW-1:0] kes_k = {1'b0, rs_kes_round};
  wire kes_grow = kes_delta != {CGF_RS_M{1'b0}} && {rs_kes_len, 1'b0} <= {1'b0, kes_k};
  wire kes_final = rs_kes_round == {KES_RW{1'b1}};

  always @(posedge clk) begin
    if (rs_kes_load) begin
      rs_kes_lambda <= {{(KES_PW - CGF_RS_M) {1'b0}}, KES_ONE};
      kes_prev <= {{(KES_PW - CGF_RS_M) {1'b0}}, KES_ONE};
      kes_gamma <= KES_ONE;
      rs_kes_len <= {KES_LW{1'b0}};
      kes_queue <= rs_kes_syn;
      kes_window <= {KES_WW{1'b0}};
    end

    if (rs_kes_calc || rs_kes_omega) begin
      kes_window <= kes_shifted[KES_WW-1:0];
      kes_queue  <= {kes_queue[CGF_RS_M-1:0], kes_queue[CGF_RS_CW-1:CGF_RS_M]};
    end
    if (rs_kes_calc) kes_delta <= kes_sum;
    if (rs_kes_omega) rs_kes_eval <= {kes_sum, rs_kes_eval[KES_EW-1:CGF_RS_M]};

    if (rs_kes_update) begin
      rs_kes_lambda <= kes_next;
      if (kes_grow) begin
        kes_prev   <= rs_kes_lambda;
        rs_kes_len <= kes_k + 1'b1 - rs_kes_len;
        kes_gamma  <= kes_delta;
      end else begin
        kes_prev <= {kes_prev[KES_PW-CGF_RS_M-1:0], {CGF_RS_M{1'b0}}};
      end
      // The evaluator pass starts again from S_0 on an empty window
      if (kes_final) kes_window <= {KES_WW{1'b0}};
    end
  end

endmodule
