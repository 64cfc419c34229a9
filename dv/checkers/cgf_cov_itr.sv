// Scheduler cover points: block outcomes, cuts and full column pass groups
module cgf_cov_itr (
    input logic clk,
    input logic rst_n,
    input logic finish,
    input logic nonzero,
    input logic cut,
    input logic busy,
    input logic [3:0] hp,
    input logic flip_valid,
    input logic flip_col,
    input logic [16*1024-1:0] flip_map
);

  C4_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n) finish && nonzero);
  C4_cut : cover property (@(posedge clk) disable iff (!rst_n) cut && busy);
  C5_abandon_row_pass_1 : cover property (@(posedge clk) disable iff (!rst_n) cut && busy && hp == 4'd0);
  C5_abandon_later : cover property (@(posedge clk) disable iff (!rst_n) cut && busy && hp != 4'd0);

  // Three undos and three new flips in each of the 16 lanes
  C12_full_group :
  cover property (@(posedge clk) disable iff (!rst_n) flip_valid && flip_col && $countones(flip_map) == 96);

endmodule

bind cgf_itr cgf_cov_itr u_cov_itr (
    .clk       (clk),
    .rst_n     (rst_n),
    .finish    (itr_finish),
    .nonzero   (itr_nonzero_q),
    .cut       (itr_cut),
    .busy      (itr_busy),
    .hp        (4'(itr_hp_q)),
    .flip_valid(itr_flip_valid),
    .flip_col  (itr_flip_col),
    .flip_map  ((16 * 1024)'(itr_flip_map))
);
