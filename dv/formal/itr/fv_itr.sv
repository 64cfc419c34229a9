// Formal harness: cgf_itr with cgf_rvt at the reduced size, solver results and handoffs free
module fv_itr (
    clk,
    rst_n,
    syn_hand_a,
    syn_hand_b,
    syn_hand_c,
    syn_hand_slot,
    syn_hand_ok,
    syn_col,
    syn_row,
    syn_prow,
    syn_cpar_valid,
    syn_cpar_group,
    syn_cpar_upd,
    bch_out_valid,
    bch_out_fail,
    bch_out_nerr,
    bch_out_deg,
    buf_rd_start,
    buf_rd_slot
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"

  localparam int SlotW = $clog2(CGF_SLOTS);
  localparam int Undos = 3;
  localparam int Depth = 16;
  localparam int StEv = 14;
  localparam int StAcc = 16;
  localparam int AgeW = 10;

  input logic clk;
  input logic rst_n;
  input logic syn_hand_a;
  input logic syn_hand_b;
  input logic syn_hand_c;
  input logic [SlotW-1:0] syn_hand_slot;
  input logic syn_hand_ok;
  input logic [CGF_COLS*CGF_SW-1:0] syn_col;
  input logic [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input logic [CGF_PAR*CGF_SW-1:0] syn_prow;
  input logic syn_cpar_valid;
  input logic [CGF_GW-1:0] syn_cpar_group;
  input logic [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;
  input logic bch_out_valid;
  input logic [CGF_NSOLV-1:0] bch_out_fail;
  input logic [CGF_NSOLV*2-1:0] bch_out_nerr;
  input logic [CGF_NSOLV*Undos*CGF_M-1:0] bch_out_deg;
  input logic buf_rd_start;
  input logic [SlotW-1:0] buf_rd_slot;

  // Reset in the first cycle only
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Handoff order as cgf_syn gives it (cgf_syn_chk): one strobe a cycle, A then B then C, with the
  // slot of the last A, and ok at B or C only if it was ok before
  logic [1:0] seen;
  logic [SlotW-1:0] seen_slot;
  logic seen_ok;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 2'd0;
      seen_slot <= '0;
      seen_ok <= 1'b0;
    end else if (syn_hand_a) begin
      seen <= 2'd1;
      seen_slot <= syn_hand_slot;
      seen_ok <= syn_hand_ok;
    end else if (syn_hand_b) begin
      seen <= 2'd2;
      seen_ok <= syn_hand_ok;
    end else if (syn_hand_c) begin
      seen <= 2'd3;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(syn_hand_a) + 32'(syn_hand_b) + 32'(syn_hand_c) <= 1);
      assume (!syn_hand_b || (seen == 2'd1 && syn_hand_slot == seen_slot));
      assume (!syn_hand_c || (seen == 2'd2 && syn_hand_slot == seen_slot));
      assume (!((syn_hand_b || syn_hand_c) && syn_hand_ok) || seen_ok);
    end
  end

  logic bch_in_valid;
  logic [CGF_NSOLV*CGF_SW-1:0] bch_in_syn;
  logic [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  logic [CGF_NSOLV*Undos-1:0] rvt_undo_valid;
  logic [CGF_NSOLV*Undos*CGF_RW-1:0] rvt_undo_row;
  logic [CGF_NSOLV-1:0] rvt_veto;
  logic itr_pre_valid;
  logic [2:0] itr_pre_pass;
  logic [CGF_GW-1:0] itr_pre_group;
  logic itr_res_valid;
  logic itr_res_col;
  logic [2:0] itr_res_pass;
  logic [CGF_GW-1:0] itr_res_group;
  logic [CGF_NSOLV-1:0] itr_res_fail;
  logic [CGF_NSOLV*2-1:0] itr_res_nerr;
  logic [CGF_NSOLV*Undos*CGF_RW-1:0] itr_res_pos;
  logic itr_flip_valid;
  logic itr_flip_col;
  logic itr_flip_first;
  logic [CGF_GW-1:0] itr_flip_group;
  logic [SlotW-1:0] itr_flip_slot;
  logic [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  logic itr_blk_start;
  logic itr_blk_done;
  logic [SlotW-1:0] itr_blk_slot;
  logic itr_blk_decoded;
  logic itr_blk_uncorr;
  logic [CGF_NSOLV*CGF_GRID-1:0] rvt_flip_map;
  logic sts_flip_oob;

  cgf_itr u_itr (.*);

  cgf_rvt u_rvt (
      .clk           (clk),
      .rst_n         (rst_n),
      .itr_pre_valid (itr_pre_valid),
      .itr_pre_pass  (itr_pre_pass),
      .itr_pre_group (itr_pre_group),
      .itr_res_valid (itr_res_valid),
      .itr_res_col   (itr_res_col),
      .itr_res_pass  (itr_res_pass),
      .itr_res_group (itr_res_group),
      .itr_res_fail  (itr_res_fail),
      .itr_res_nerr  (itr_res_nerr),
      .itr_res_pos   (itr_res_pos),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_col  (itr_flip_col),
      .itr_flip_group(itr_flip_group),
      .itr_flip_map  (itr_flip_map),
      .itr_blk_done  (itr_blk_done),
      .rvt_undo_valid(rvt_undo_valid),
      .rvt_undo_row  (rvt_undo_row),
      .rvt_veto      (rvt_veto),
      .rvt_flip_map  (rvt_flip_map),
      .sts_flip_oob  (sts_flip_oob)
  );

  // Scheduler internals
  wire [2:0] state = u_itr.itr_state_q;
  wire [3:0] hp = u_itr.itr_hp_q;
  wire iss = u_itr.itr_iss_s0;
  wire [CGF_GW-1:0] grp = u_itr.itr_grp_s0;
  wire [Depth:1] vld = u_itr.itr_vld_q;
  wire kill = u_itr.itr_kill;
  wire cut = u_itr.itr_cut;
  wire start_c = u_itr.itr_start_c;
  wire [3:0] hp_ev = u_itr.itr_hp_tag_q[StEv];
  wire [3:0] hp_upd = u_itr.itr_hp_tag_q[2];
  wire [3:0] hp_fold = u_itr.itr_hp_tag_q[StAcc];
  wire ev_valid = u_itr.itr_ev_valid_s14;
  wire upd_valid = vld[2] && hp_upd[0] && !kill;
  wire fold = u_itr.itr_fold_s16;
  wire rec_we = u_rvt.rvt_rec_we_r1;
  wire [2:0] rec_pass = u_rvt.rvt_pass_r1;
  wire col_v_r1 = u_rvt.rvt_col_v_r1;
  wire decoding = (state == 3'd3) || (state == 3'd4);
  wire busy = (state != 3'd0);
  wire [2:0] pass_now = 3'(hp[3:1] + 1'b1);

  // Column result one cycle back
  logic res_col_d;
  logic [2:0] res_pass_d;
  always_ff @(posedge clk) begin
    res_col_d <= itr_res_valid && itr_res_col && rst_n;
    res_pass_d <= itr_res_pass;
  end

  // Announcements three cycles back
  logic [3:1] pre_valid_d;
  logic [2:0] pre_pass_d[1:3];
  logic [CGF_GW-1:0] pre_group_d[1:3];
  always_ff @(posedge clk) begin
    pre_valid_d <= rst_n ? {pre_valid_d[2:1], itr_pre_valid} : 3'b000;
    pre_pass_d[1] <= itr_pre_pass;
    pre_group_d[1] <= itr_pre_group;
    pre_pass_d[2] <= pre_pass_d[1];
    pre_group_d[2] <= pre_group_d[1];
    pre_pass_d[3] <= pre_pass_d[2];
    pre_group_d[3] <= pre_group_d[2];
  end

  // Cycles since the accepted handoff C of the running block, and the cut one cycle back
  logic [AgeW-1:0] age;
  logic cut_d;
  logic kill_d;
  logic finish_d;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
      cut_d <= 1'b0;
      kill_d <= 1'b0;
      finish_d <= 1'b0;
    end else begin
      cut_d <= cut;
      kill_d <= kill;
      finish_d <= u_itr.itr_finish;
      if (start_c) age <= AgeW'(1);
      else if (decoding) age <= age + 1'b1;
    end
  end

  // Schedule position that age implies, used by the helper invariants below
  wire [6:0] cnt = u_itr.itr_cnt_q;
  wire [AgeW-1:0] age_pass = AgeW'(CGF_TAIL_CYCLES) + AgeW'(CGF_HP_CYCLES) * AgeW'(hp - 1'b1) +
      AgeW'(cnt);

  // Announcement expected for the schedule position d cycles ahead: valid, pass, group
  function automatic logic [5+CGF_GW:0] ahead(input logic [2:0] st, input logic [3:0] h,
                                            input logic [6:0] c, input int d);
    int pos;
    int half;
    logic valid;
    begin
      pos = int'(c) + d;
      half = int'(h);
      valid = 1'b0;
      if (st == 3'd3) begin
        if (pos >= CGF_TAIL_CYCLES - 1) begin
          pos = pos - (CGF_TAIL_CYCLES - 1);
          half = 1;
          valid = 1'b1;
        end
      end else if (st == 3'd4) begin
        if (pos >= CGF_HP_CYCLES) begin
          pos = pos - CGF_HP_CYCLES;
          half = half + 1;
        end
        valid = pos < CGF_HP_ISSUE && half <= CGF_HALF_PASSES - 1 && half[0];
      end
      ahead = {valid, 3'(half / 2 + 1), CGF_GW'(pos)};
    end
  endfunction

  logic [5+CGF_GW:0] ahead_k[0:3];
  logic [3:0] pre_ok;
  always_comb begin
    for (int k = 0; k < 4; k++) ahead_k[k] = ahead(state, hp, cnt, k);
    pre_ok[3] = (itr_pre_valid == ahead_k[3][3+CGF_GW]) &&
        (!itr_pre_valid || (itr_pre_pass == ahead_k[3][2+CGF_GW:CGF_GW] &&
                            itr_pre_group == ahead_k[3][CGF_GW-1:0]));
    for (int k = 0; k < 3; k++) begin
      pre_ok[k] = (state == 3'd3 && 32'(cnt) < 3 - k) ||
          ((pre_valid_d[3-k] == ahead_k[k][3+CGF_GW]) &&
           (!pre_valid_d[3-k] || (pre_pass_d[3-k] == ahead_k[k][2+CGF_GW:CGF_GW] &&
                                 pre_group_d[3-k] == ahead_k[k][CGF_GW-1:0])));
    end
  end

  // Stage t of the pipeline holds the group issued t cycles ago in the running half-pass
  logic [Depth:1] tag_ok;
  always_comb begin
    for (int t = 1; t <= Depth; t++) begin
      tag_ok[t] = !vld[t] || (decoding && u_itr.itr_hp_tag_q[t] == hp && 32'(cnt) >= t &&
                              32'(cnt) < t + CGF_HP_ISSUE &&
                              32'(u_itr.itr_grp_tag_q[t]) == 32'(cnt) - t);
    end
  end

  // Properties, and the helper invariants that make them inductive
  logic a_drained_ok;
  logic a_upd_own_ok;
  logic a_clr_own_ok;
  logic a_fold_own_ok;
  logic a_veto_own_ok;
  logic a_res_own_ok;
  logic a_rec_from_result_ok;
  logic a_rec_own_ok;
  logic a_undo_own_ok;
  logic a_age_bound_ok;
  logic a_done_fixed_ok;
  logic a_start_alone_ok;
  logic a_finish_done_ok;
  logic h_tail_ok;
  logic h_pass_ok;
  logic h_issue_ok;
  logic h_wait_ok;
  logic h_pipe_ok;
  logic h_undo_ok;
  logic h_tags_ok;
  logic h_ahead_ok;
  logic a_cut_clean_ok;

  always_comb begin
    // Half-passes drain: nothing of the last one is in flight when a new one issues
    a_drained_ok = (!(iss && grp == 0) || (vld == '0 && !bch_in_valid && !itr_res_valid &&
                                           !itr_flip_valid));

    // Every write of the pipeline belongs to the running half-pass
    a_upd_own_ok = (!upd_valid || (hp_upd == hp && busy));
    a_clr_own_ok = (!ev_valid || (hp_ev == hp && busy));
    a_fold_own_ok = (!fold || (hp_fold == hp && busy));
    a_veto_own_ok = (!(ev_valid && rvt_veto != '0) || (hp_ev == hp && hp[0]));
    a_res_own_ok = (!itr_res_valid || (itr_res_pass == pass_now && itr_res_col == hp[0] && busy));
    a_rec_from_result_ok = (!rec_we || (res_col_d && rec_pass == res_pass_d));
    a_rec_own_ok = (!(rec_we && !kill_d) || (rec_pass == pass_now && hp[0] && busy));

    // Undos taken at a column-pass issue were announced for that pass and group
    a_undo_own_ok = (!(iss && hp[0] && rvt_undo_valid != '0) ||
            (pre_valid_d[3] && pre_pass_d[3] == pass_now && pre_pass_d[3] != 3'd1 &&
             pre_group_d[3] == grp));

    // Fixed latency: a decoded block ends exactly CGF_DECODE_CYCLES after handoff C or one
    // cycle after a cut, and never runs past that
    a_age_bound_ok = (!decoding || age < AgeW'(CGF_DECODE_CYCLES));
    a_done_fixed_ok = (!(itr_blk_done && itr_blk_decoded) || cut_d || age == AgeW'(CGF_DECODE_CYCLES));
    a_finish_done_ok = (!finish_d || (itr_blk_done && itr_blk_decoded));
    a_start_alone_ok = (!(itr_blk_start && itr_blk_done));

    // Helper invariants for induction
    h_tail_ok = (state != 3'd3 || (hp == 0 && age == AgeW'(cnt) + 1'b1 && cnt < CGF_TAIL_CYCLES - 1));
    h_pass_ok = (state != 3'd4 || (hp >= 1 && hp <= CGF_HALF_PASSES - 1 && cnt < CGF_HP_CYCLES &&
                              age == age_pass));
    h_undo_ok = (u_rvt.rvt_und_v_u1 == (pre_valid_d[1] && pre_pass_d[1] != 3'd1)) &&
        (u_rvt.rvt_und_v_u2 == (pre_valid_d[2] && pre_pass_d[2] != 3'd1)) &&
        (rvt_undo_valid == '0 || (pre_valid_d[3] && pre_pass_d[3] != 3'd1));
    h_pipe_ok = (bch_in_valid == vld[3]) && (itr_res_valid == vld[12]) &&
        (itr_flip_valid == vld[15]) && (!col_v_r1 || vld[13] || kill_d);
    h_wait_ok = (state <= 3'd4 && (state != 3'd2 || hp == 0));
    h_issue_ok = (!iss || (decoding && 32'(grp) == 32'(cnt) && cnt < CGF_HP_ISSUE));
    h_tags_ok = (&tag_ok);
    h_ahead_ok = (!decoding || &pre_ok);

    // A cut ends the block in the next cycle with nothing left in flight
    a_cut_clean_ok = (!cut_d || (itr_blk_done && itr_blk_decoded && itr_blk_uncorr && vld == '0 &&
                       !bch_in_valid && !itr_res_valid && !itr_flip_valid && !itr_pre_valid &&
                       !decoding));
  end

  always_ff @(posedge clk) begin
    if (!init && rst_n) begin
      a_drained :
      assert (a_drained_ok);
      a_upd_own :
      assert (a_upd_own_ok);
      a_clr_own :
      assert (a_clr_own_ok);
      a_fold_own :
      assert (a_fold_own_ok);
      a_veto_own :
      assert (a_veto_own_ok);
      a_res_own :
      assert (a_res_own_ok);
      a_rec_from_result :
      assert (a_rec_from_result_ok);
      a_rec_own :
      assert (a_rec_own_ok);
      a_undo_own :
      assert (a_undo_own_ok);
      a_age_bound :
      assert (a_age_bound_ok);
      a_done_fixed :
      assert (a_done_fixed_ok);
      a_start_alone :
      assert (a_start_alone_ok);
      a_finish_done :
      assert (a_finish_done_ok);
      h_tail :
      assert (h_tail_ok);
      h_pass :
      assert (h_pass_ok);
      h_issue :
      assert (h_issue_ok);
      h_wait :
      assert (h_wait_ok);
      h_pipe :
      assert (h_pipe_ok);
      h_undo :
      assert (h_undo_ok);
      h_tags :
      assert (h_tags_ok);
      h_ahead :
      assert (h_ahead_ok);
      a_cut_clean :
      assert (a_cut_clean_ok);
    end
  end

endmodule
