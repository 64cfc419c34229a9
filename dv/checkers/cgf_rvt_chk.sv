// Assertions for cgf_rvt, attached with bind
module cgf_rvt_chk (
    clk,
    rst_n,
    pre_valid,
    pre_pass,
    res_valid,
    res_col,
    flip_valid,
    flip_col,
    flip_group,
    flip_map,
    flip_out,
    undo_valid,
    veto,
    oob,
    mark,
    clean,
    rec_re,
    rec_raddr,
    rec_we,
    rec_waddr,
    res_pass,
    rec_pass
);
  `include "cgf_code.vh"

  localparam int MapBits = CGF_NSOLV * CGF_GRID;

  input logic clk;
  input logic rst_n;
  input logic pre_valid;
  input logic [2:0] pre_pass;
  input logic res_valid;
  input logic res_col;
  input logic flip_valid;
  input logic flip_col;
  input logic [CGF_GW-1:0] flip_group;
  input logic [MapBits-1:0] flip_map;
  input logic [MapBits-1:0] flip_out;
  input logic [3*CGF_NSOLV-1:0] undo_valid;
  input logic [CGF_NSOLV-1:0] veto;
  input logic oob;
  input logic [CGF_GRID-1:0] mark;
  input logic [CGF_GRID-1:0] clean;
  input logic rec_re;
  input logic [CGF_GW:0] rec_raddr;
  input logic rec_we;
  input logic [CGF_GW:0] rec_waddr;
  input logic [2:0] res_pass;
  input logic [2:0] rec_pass;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A testbench that drives a flip outside the array on purpose sets oob_expected, and then
  // counts the failures of a_flip_in_bounds instead of stopping
  bit oob_expected = 0;
  int oob_fired = 0;

  a_no_x :
  assert property (!$isunknown({undo_valid, veto, oob}));

  // Positions inside the array, worked out here from the lane and the position
  logic [MapBits-1:0] in_array;
  always_comb begin
    for (int k = 0; k < CGF_NSOLV; k++) begin
      int lane;
      lane = int'(flip_group) * CGF_NSOLV + k;
      for (int x = 0; x < CGF_GRID; x++) begin
        if (flip_col)
          in_array[CGF_GRID*k+x] = lane < CGF_COLS && x < CGF_ROWS && !(x == 0 && lane < CGF_VZ);
        else in_array[CGF_GRID*k+x] = lane < CGF_ROWS && x < CGF_COLS && !(lane == 0 && x < CGF_VZ);
      end
    end
  end

  a_flip_in_bounds :
  assert property (flip_valid |-> (flip_map & ~in_array) == '0)
  else begin
    oob_fired++;
    if (!oob_expected) $error("cgf_rvt_chk: flip outside the array");
  end

  a_flip_kept :
  assert property (flip_valid |-> flip_out == (flip_map & in_array));

  a_oob_sticky :
  assert property ($past(oob) |-> oob);
  a_oob_cause :
  assert property ($rose(oob) |-> $past(flip_valid && (flip_map & ~in_array) != '0, 2));

  // Undos come three cycles after the announcement of a column pass 2 to 7 group
  a_undo_announced :
  assert property (|undo_valid |-> $past(pre_valid, 3) && $past(pre_pass, 3) != 3'd1);

  // Vetoes only in column passes, two cycles after the result
  a_veto_column :
  assert property (|veto |-> $past(res_valid && res_col, 2));

  // Only a row of the snapshot can carry a mark
  a_mark_clean :
  assert property ((mark & ~clean) == '0);

  // The record store never reads and writes one word in the same cycle
  a_store_apart :
  assert property ((rec_re && rec_we) |-> rec_raddr != rec_waddr);

  // A record is written for the column result of the cycle before, with that result's pass.
  // Together with a_res_own of cgf_itr_chk this keeps records inside their half-pass (formal-itr).
  a_rec_from_result :
  assert property (rec_we |-> $past(res_valid && res_col) && rec_pass == $past(res_pass));

endmodule

bind cgf_rvt cgf_rvt_chk u_rvt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pre_valid(itr_pre_valid),
    .pre_pass(itr_pre_pass),
    .res_valid(itr_res_valid),
    .res_col(itr_res_col),
    .flip_valid(itr_flip_valid),
    .flip_col(itr_flip_col),
    .flip_group(itr_flip_group),
    .flip_map(itr_flip_map),
    .flip_out(rvt_flip_map),
    .undo_valid(rvt_undo_valid),
    .veto(rvt_veto),
    .oob(sts_flip_oob),
    .mark(rvt_mark_q),
    .clean(rvt_clean_q),
    .rec_re(rvt_rec_re_u0),
    .rec_raddr(rvt_rec_raddr_u0),
    .rec_we(rvt_rec_we_r1),
    .rec_waddr(rvt_rec_waddr_r1),
    .res_pass(itr_res_pass),
    .rec_pass(rvt_pass_r1)
);
