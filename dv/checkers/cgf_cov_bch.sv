// Solver cover points: success by error count and each failure reason
module cgf_cov_bch (
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_fail,
    input logic [1:0] out_nerr,
    input logic valid_s2,
    input logic [2:0] case_s2,
    input logic [9:0] d_s2,
    input logic [9:0] p_s2,
    input logic valid_s5,
    input logic [2:0] case_s5,
    input logic quad_ok_s5,
    input logic cubic_ok_s5,
    input logic valid_s7,
    input logic ok_s7,
    input logic success_s7
);

  // Solver cases as cgf_bch_solver numbers them
  localparam logic [2:0] CaseFail = 3'd0;
  localparam logic [2:0] CaseQuad = 3'd3;
  localparam logic [2:0] CaseCubic = 3'd5;

  C2_success_v0 : cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_fail && out_nerr == 2'd0);
  C2_success_v1 : cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_fail && out_nerr == 2'd1);
  C2_success_v2 : cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_fail && out_nerr == 2'd2);
  C2_success_v3 : cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_fail && out_nerr == 2'd3);

  // Failure reasons
  C2_fail_d0_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s2 && case_s2 == CaseFail && d_s2 == '0);
  C2_fail_non_cube :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s2 && case_s2 == CaseFail && d_s2 != '0 && p_s2 == '0);
  C2_fail_no_quad_root :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s5 && case_s5 == CaseQuad && !quad_ok_s5);
  C2_fail_cubic_roots :
  cover property (@(posedge clk) disable iff (!rst_n) valid_s5 && case_s5 == CaseCubic && !cubic_ok_s5);
  C2_fail_beyond_length : cover property (@(posedge clk) disable iff (!rst_n) valid_s7 && ok_s7 && !success_s7);

endmodule

bind cgf_bch_solver cgf_cov_bch u_cov_bch (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (sol_out_valid),
    .out_fail   (sol_out_fail),
    .out_nerr   (sol_out_nerr),
    .valid_s2   (bch_valid_s2),
    .case_s2    (bch_case_s2),
    .d_s2       (10'(bch_d_s2)),
    .p_s2       (10'(bch_p_s2)),
    .valid_s5   (bch_valid_s5),
    .case_s5    (bch_case_s5),
    .quad_ok_s5 (bch_quad_ok_s5),
    .cubic_ok_s5(bch_cubic_ok_s5),
    .valid_s7   (bch_valid_s7),
    .ok_s7      (bch_ok_s7),
    .success_s7 (bch_success_s7)
);
