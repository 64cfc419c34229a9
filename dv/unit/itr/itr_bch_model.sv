// Behavioral stand-in for the 16 solver lanes, same ports and latency as cgf_bch
module itr_bch_model #(
    parameter int LAT = 8
) (
    input  logic             clk,
    input  logic             bch_in_valid,
    input  logic [16*30-1:0] bch_in_syn,
    input  logic [16*10-1:0] bch_in_len,
    output logic             bch_out_valid,
    output logic [     15:0] bch_out_fail,
    output logic [ 16*2-1:0] bch_out_nerr,
    output logic [16*30-1:0] bch_out_deg
);
  import itr_tb_pkg::*;

  typedef struct packed {
    logic valid;
    logic [15:0] fail;
    logic [31:0] nerr;
    logic [479:0] deg;
  } result_t;

  result_t pipe[LAT];

  always_ff @(posedge clk) begin
    result_t now;
    now = '0;
    now.valid = bch_in_valid;
    if (bch_in_valid) begin
      for (int k = 0; k < 16; k++) begin
        bit fail;
        int nerr;
        int deg  [3];
        bch_solve(bch_in_syn[30*k+:30], int'(bch_in_len[10*k+:10]), fail, nerr, deg);
        now.fail[k] = fail;
        now.nerr[2*k+:2] = 2'(nerr);
        for (int e = 0; e < 3; e++) now.deg[30*k+10*e+:10] = 10'(deg[e]);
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
