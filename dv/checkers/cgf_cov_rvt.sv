// Reverting cover points: flips made firm or undone, vetoes
module cgf_cov_rvt (
    input logic clk,
    input logic rst_n,
    input logic undo_check,
    input logic [47:0] undo_recorded,
    input logic [47:0] undo_marked,
    input logic [15:0] veto,
    input logic res_col,
    input logic [2:0] res_pass
);

  C3_firm : cover property (@(posedge clk) disable iff (!rst_n) undo_check && |(undo_recorded & ~undo_marked));
  C3_reverted : cover property (@(posedge clk) disable iff (!rst_n) undo_check && |(undo_recorded & undo_marked));
  C3_veto : cover property (@(posedge clk) disable iff (!rst_n) |veto);

  // The veto is registered two cycles after its column result
  C3_veto_pass_7 :
  cover property (@(posedge clk) disable iff (!rst_n) |veto && $past(res_col, 2) && $past(res_pass, 2) == 3'd7);

endmodule

bind cgf_rvt cgf_cov_rvt u_cov_rvt (
    .clk          (clk),
    .rst_n        (rst_n),
    .undo_check   (rvt_und_v_u2),
    .undo_recorded(48'(rvt_rec_vld_u2)),
    .undo_marked  (48'(rvt_rec_marked_u2)),
    .veto         (16'(rvt_veto)),
    .res_col      (itr_res_col),
    .res_pass     (itr_res_pass)
);
