// Cuts of cgf_itr for the area breakdown, each keeping only some outputs of a submodule
module itr_area_flip_map (
    clk,
    rst_n,
    itr_ev_valid_s14,
    itr_ev_first_s14,
    itr_ev_en_s14,
    itr_ev_pos_s14,
    itr_flip_map
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"

  localparam integer Events = 6;

  input wire clk;
  input wire rst_n;
  input wire itr_ev_valid_s14;
  input wire itr_ev_first_s14;
  input wire [CGF_NSOLV*Events-1:0] itr_ev_en_s14;
  input wire [CGF_NSOLV*Events*CGF_RW-1:0] itr_ev_pos_s14;
  output wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;

  wire [CGF_GRID*CGF_SW-1:0] unused_acc;

  cgf_itr_flip u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .itr_ev_valid_s14(itr_ev_valid_s14),
      .itr_ev_first_s14(itr_ev_first_s14),
      .itr_ev_en_s14(itr_ev_en_s14),
      .itr_ev_pos_s14(itr_ev_pos_s14),
      .itr_flip_map(itr_flip_map),
      .itr_acc_q(unused_acc)
  );
endmodule

// State without its read port, and optionally without the folds
module itr_area_state_cut #(
    parameter bit Fold = 1'b1
) (
    clk,
    syn_hand_a,
    syn_hand_b,
    syn_hand_c,
    syn_col,
    syn_row,
    syn_prow,
    syn_cpar_valid,
    syn_cpar_group,
    syn_cpar_upd,
    itr_upd_valid_s2,
    itr_upd_grp_s2,
    itr_upd_syn_s2,
    itr_clr_valid_s14,
    itr_clr_col_s14,
    itr_clr_grp_s14,
    itr_clr_lane_s14,
    itr_fold_row_s16,
    itr_fold_col_s16,
    itr_acc_q,
    itr_nonzero_q
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"

  localparam integer GroupBits = CGF_NSOLV * CGF_SW;

  input wire clk;
  input wire syn_hand_a;
  input wire syn_hand_b;
  input wire syn_hand_c;
  input wire [CGF_COLS*CGF_SW-1:0] syn_col;
  input wire [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input wire [CGF_PAR*CGF_SW-1:0] syn_prow;
  input wire syn_cpar_valid;
  input wire [CGF_GW-1:0] syn_cpar_group;
  input wire [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;
  input wire itr_upd_valid_s2;
  input wire [CGF_GW-1:0] itr_upd_grp_s2;
  input wire [GroupBits-1:0] itr_upd_syn_s2;
  input wire itr_clr_valid_s14;
  input wire itr_clr_col_s14;
  input wire [CGF_GW-1:0] itr_clr_grp_s14;
  input wire [CGF_NSOLV-1:0] itr_clr_lane_s14;
  input wire itr_fold_row_s16;
  input wire itr_fold_col_s16;
  input wire [CGF_GRID*CGF_SW-1:0] itr_acc_q;
  output wire itr_nonzero_q;

  wire [GroupBits-1:0] unused_rd;

  cgf_itr_state u_state (
      .clk(clk),
      .syn_hand_a(syn_hand_a),
      .syn_hand_b(syn_hand_b),
      .syn_hand_c(syn_hand_c),
      .syn_col(syn_col),
      .syn_row(syn_row),
      .syn_prow(syn_prow),
      .syn_cpar_valid(syn_cpar_valid),
      .syn_cpar_group(syn_cpar_group),
      .syn_cpar_upd(syn_cpar_upd),
      .itr_rd_col_s0(1'b0),
      .itr_rd_grp_s0({CGF_GW{1'b0}}),
      .itr_rd_syn_s2(unused_rd),
      .itr_upd_valid_s2(itr_upd_valid_s2),
      .itr_upd_grp_s2(itr_upd_grp_s2),
      .itr_upd_syn_s2(itr_upd_syn_s2),
      .itr_clr_valid_s14(itr_clr_valid_s14),
      .itr_clr_col_s14(itr_clr_col_s14),
      .itr_clr_grp_s14(itr_clr_grp_s14),
      .itr_clr_lane_s14(itr_clr_lane_s14),
      .itr_fold_row_s16(itr_fold_row_s16 && Fold),
      .itr_fold_col_s16(itr_fold_col_s16 && Fold),
      .itr_acc_q(itr_acc_q),
      .itr_nonzero_q(itr_nonzero_q)
  );
endmodule

module itr_area_state_nofold (
    clk,
    syn_hand_a,
    syn_hand_b,
    syn_hand_c,
    syn_col,
    syn_row,
    syn_prow,
    syn_cpar_valid,
    syn_cpar_group,
    syn_cpar_upd,
    itr_upd_valid_s2,
    itr_upd_grp_s2,
    itr_upd_syn_s2,
    itr_clr_valid_s14,
    itr_clr_col_s14,
    itr_clr_grp_s14,
    itr_clr_lane_s14,
    itr_nonzero_q
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"

  localparam integer GroupBits = CGF_NSOLV * CGF_SW;

  input wire clk;
  input wire syn_hand_a;
  input wire syn_hand_b;
  input wire syn_hand_c;
  input wire [CGF_COLS*CGF_SW-1:0] syn_col;
  input wire [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input wire [CGF_PAR*CGF_SW-1:0] syn_prow;
  input wire syn_cpar_valid;
  input wire [CGF_GW-1:0] syn_cpar_group;
  input wire [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;
  input wire itr_upd_valid_s2;
  input wire [CGF_GW-1:0] itr_upd_grp_s2;
  input wire [GroupBits-1:0] itr_upd_syn_s2;
  input wire itr_clr_valid_s14;
  input wire itr_clr_col_s14;
  input wire [CGF_GW-1:0] itr_clr_grp_s14;
  input wire [CGF_NSOLV-1:0] itr_clr_lane_s14;
  output wire itr_nonzero_q;

  itr_area_state_cut #(
      .Fold(1'b0)
  ) u_cut (
      .clk(clk),
      .syn_hand_a(syn_hand_a),
      .syn_hand_b(syn_hand_b),
      .syn_hand_c(syn_hand_c),
      .syn_col(syn_col),
      .syn_row(syn_row),
      .syn_prow(syn_prow),
      .syn_cpar_valid(syn_cpar_valid),
      .syn_cpar_group(syn_cpar_group),
      .syn_cpar_upd(syn_cpar_upd),
      .itr_upd_valid_s2(itr_upd_valid_s2),
      .itr_upd_grp_s2(itr_upd_grp_s2),
      .itr_upd_syn_s2(itr_upd_syn_s2),
      .itr_clr_valid_s14(itr_clr_valid_s14),
      .itr_clr_col_s14(itr_clr_col_s14),
      .itr_clr_grp_s14(itr_clr_grp_s14),
      .itr_clr_lane_s14(itr_clr_lane_s14),
      .itr_fold_row_s16(1'b0),
      .itr_fold_col_s16(1'b0),
      .itr_acc_q({CGF_GRID * CGF_SW{1'b0}}),
      .itr_nonzero_q(itr_nonzero_q)
  );
endmodule
