// Free stand-ins for the syndrome store and flip matrix of cgf_itr. The schedule never reads their
// data, so the outputs are left undriven and the proof script makes them free in every cycle.
module cgf_itr_state (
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
    itr_rd_col_s0,
    itr_rd_grp_s0,
    itr_rd_syn_s2,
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
  input wire itr_rd_col_s0;
  input wire [CGF_GW-1:0] itr_rd_grp_s0;
  output wire [GroupBits-1:0] itr_rd_syn_s2;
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

endmodule

module cgf_itr_flip (
    clk,
    rst_n,
    itr_ev_valid_s14,
    itr_ev_first_s14,
    itr_ev_en_s14,
    itr_ev_pos_s14,
    itr_flip_map,
    itr_acc_q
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
  output wire [CGF_GRID*CGF_SW-1:0] itr_acc_q;

endmodule
