// Behavioral stand-in for the solver lanes, same ports and latency as cgf_bch
module itr_bch_model
  import itr_tb_pkg::*;
#(
    parameter int LAT = 8
) (
    input  logic                 clk,
    input  logic                 bch_in_valid,
    input  logic [ NSOLV*SW-1:0] bch_in_syn,
    input  logic [  NSOLV*M-1:0] bch_in_len,
    output logic                 bch_out_valid,
    output logic [    NSOLV-1:0] bch_out_fail,
    output logic [  NSOLV*2-1:0] bch_out_nerr,
    output logic [NSOLV*3*M-1:0] bch_out_deg
);

  typedef struct packed {
    logic valid;
    logic [NSOLV-1:0] fail;
    logic [NSOLV*2-1:0] nerr;
    logic [NSOLV*3*M-1:0] deg;
  } result_t;

  result_t pipe[LAT];

  always_ff @(posedge clk) begin
    result_t now;
    now = '0;
    now.valid = bch_in_valid;
    if (bch_in_valid) begin
      for (int k = 0; k < NSOLV; k++) begin
        bit fail;
        int nerr;
        int deg  [3];
        bch_solve(bch_in_syn[SW*k+:SW], int'(bch_in_len[M*k+:M]), fail, nerr, deg);
        now.fail[k] = fail;
        now.nerr[2*k+:2] = 2'(nerr);
        for (int e = 0; e < 3; e++) now.deg[3*M*k+M*e+:M] = M'(deg[e]);
      end
    end
    pipe[0] <= now;
    for (int s = 1; s < LAT; s++) pipe[s] <= pipe[s-1];
  end

  assign bch_out_valid = pipe[LAT-1].valid;
  assign bch_out_fail  = pipe[LAT-1].fail;
  assign bch_out_nerr  = pipe[LAT-1].nerr;
  assign bch_out_deg   = pipe[LAT-1].deg;

endmodule
