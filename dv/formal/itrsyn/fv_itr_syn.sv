// Formal harness: syndrome invariant of cgf_itr at the reduced size, with free solver results
module fv_itr_syn (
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
    rvt_undo_valid,
    rvt_undo_row,
    rvt_veto,
    buf_rd_start,
    buf_rd_slot,
    pick_row,
    pick_col
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"

  localparam int SlotW = $clog2(CGF_SLOTS);
  localparam int Undos = 3;
  localparam int Depth = 16;
  localparam int StBchIn = 3;
  localparam int StRes = StBchIn + CGF_BCH_LAT + 1;
  localparam int StEv = 14;
  localparam int StMap = 15;
  localparam int StAcc = 16;
  localparam int N = CGF_GRID;
  localparam int SW = CGF_SW;
  localparam int M = CGF_M;
  localparam int NS = CGF_NSOLV;
  localparam int GroupBits = NS * SW;
  localparam int LoW = CGF_GW / 2;
  localparam int LastGroup = CGF_GROUPS - 1;

  input logic clk;
  input logic rst_n;
  input logic syn_hand_a;
  input logic syn_hand_b;
  input logic syn_hand_c;
  input logic [SlotW-1:0] syn_hand_slot;
  input logic syn_hand_ok;
  input logic [CGF_COLS*SW-1:0] syn_col;
  input logic [CGF_INFO_ROWS*SW-1:0] syn_row;
  input logic [CGF_PAR*SW-1:0] syn_prow;
  input logic syn_cpar_valid;
  input logic [CGF_GW-1:0] syn_cpar_group;
  input logic [CGF_CPAR_COLS*SW-1:0] syn_cpar_upd;
  input logic bch_out_valid;
  input logic [NS-1:0] bch_out_fail;
  input logic [NS*2-1:0] bch_out_nerr;
  input logic [NS*Undos*M-1:0] bch_out_deg;
  input logic [NS*Undos-1:0] rvt_undo_valid;
  input logic [NS*Undos*CGF_RW-1:0] rvt_undo_row;
  input logic [NS-1:0] rvt_veto;
  input logic buf_rd_start;
  input logic [SlotW-1:0] buf_rd_slot;
  input logic [CGF_RW-1:0] pick_row;
  input logic [CGF_RW-1:0] pick_col;

  // Field arithmetic of our own, x^5+x^2+1
  function automatic logic [M-1:0] fv_mul(input logic [M-1:0] a, input logic [M-1:0] b);
    logic [M-1:0] p;
    logic [M-1:0] x;
    p = '0;
    x = a;
    for (int i = 0; i < M; i++) begin
      if (b[i]) p = p ^ x;
      x = {x[M-2:0], 1'b0} ^ (x[M-1] ? 5'b00101 : 5'b00000);
    end
    return p;
  endfunction

  // alpha^e for e = 0 to 31, and {S5, S3, S1} of a one at degree d
  function automatic logic [32*M-1:0] fv_pow_table();
    logic [32*M-1:0] tab;
    logic [M-1:0] v;
    v = 5'b00001;
    for (int e = 0; e < 32; e++) begin
      tab[e*M+:M] = v;
      v = fv_mul(v, 5'b00010);
    end
    return tab;
  endfunction

  localparam logic [32*M-1:0] PowTab = fv_pow_table();

  function automatic logic [32*SW-1:0] fv_syn_table();
    logic [32*SW-1:0] tab;
    for (int d = 0; d < 32; d++)
      tab[d*SW+:SW] = {PowTab[((5*d)%31)*M+:M], PowTab[((3*d)%31)*M+:M], PowTab[(d%31)*M+:M]};
    return tab;
  endfunction

  localparam logic [32*SW-1:0] SynTab = fv_syn_table();

  // Multiply S1, S3, S5 by alpha^e, alpha^3e, alpha^5e
  function automatic logic [SW-1:0] fv_shift(input logic [SW-1:0] s, input int e);
    return {fv_mul(s[2*M+:M], PowTab[((5*e)%31)*M+:M]), fv_mul(s[M+:M], PowTab[((3*e)%31)*M+:M]),
            fv_mul(s[0+:M], PowTab[(e%31)*M+:M])};
  endfunction

  // Syndrome of a one at position p of a row or column (degree N-1-p), and word i of a vector
  function automatic logic [SW-1:0] fv_syn_pos(input logic [CGF_RW-1:0] p);
    logic [SW-1:0] s;
    s = '0;
    for (int x = 0; x < N; x++) if (p == CGF_RW'(x)) s = SynTab[(N-1-x)*SW+:SW];
    return s;
  endfunction

  function automatic logic [SW-1:0] fv_word(input logic [N*SW-1:0] v, input logic [CGF_RW-1:0] i);
    logic [SW-1:0] s;
    s = '0;
    for (int x = 0; x < N; x++) if (i == CGF_RW'(x)) s = v[x*SW+:SW];
    return s;
  endfunction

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

  // Column parity updates come between handoffs B and C
  always_comb begin
    if (rst_n) begin
      assume (32'(syn_hand_a) + 32'(syn_hand_b) + 32'(syn_hand_c) <= 1);
      assume (!syn_hand_b || (seen == 2'd1 && syn_hand_slot == seen_slot));
      assume (!syn_hand_c || (seen == 2'd2 && syn_hand_slot == seen_slot));
      assume (!((syn_hand_b || syn_hand_c) && syn_hand_ok) || seen_ok);
      assume (!syn_cpar_valid || (seen == 2'd2 && !syn_hand_c));
    end
  end

  logic bch_in_valid;
  logic [GroupBits-1:0] bch_in_syn;
  logic [NS*M-1:0] bch_in_len;
  logic itr_pre_valid;
  logic [2:0] itr_pre_pass;
  logic [CGF_GW-1:0] itr_pre_group;
  logic itr_res_valid;
  logic itr_res_col;
  logic [2:0] itr_res_pass;
  logic [CGF_GW-1:0] itr_res_group;
  logic [NS-1:0] itr_res_fail;
  logic [NS*2-1:0] itr_res_nerr;
  logic [NS*Undos*CGF_RW-1:0] itr_res_pos;
  logic itr_flip_valid;
  logic itr_flip_col;
  logic itr_flip_first;
  logic [CGF_GW-1:0] itr_flip_group;
  logic [SlotW-1:0] itr_flip_slot;
  logic [NS*N-1:0] itr_flip_map;
  logic itr_blk_start;
  logic itr_blk_done;
  logic [SlotW-1:0] itr_blk_slot;
  logic itr_blk_decoded;
  logic itr_blk_uncorr;

  cgf_itr u_itr (.*);

  // Solver lanes: a success names degrees within the length whose syndromes add up to the word
  // that entered the lane CGF_BCH_LAT cycles earlier. The sum is taken over the positions the
  // degrees stand for (top degree minus degree), which within the length is the same thing and
  // keeps the induction from having to prove that step for every combination of degrees.
  logic [GroupBits-1:0] in_syn_d[1:CGF_BCH_LAT];
  logic [NS*M-1:0] in_len_d[1:CGF_BCH_LAT];
  always_ff @(posedge clk) begin
    in_syn_d[1] <= bch_in_syn;
    in_len_d[1] <= bch_in_len;
    for (int t = 2; t <= CGF_BCH_LAT; t++) begin
      in_syn_d[t] <= in_syn_d[t-1];
      in_len_d[t] <= in_len_d[t-1];
    end
  end

  always_comb begin
    for (int k = 0; k < NS; k++) begin
      logic [SW-1:0] sum;
      logic fits;
      logic [M-1:0] deg;
      logic [CGF_RW-1:0] pos;
      sum  = '0;
      fits = 1'b1;
      for (int e = 0; e < Undos; e++) begin
        deg = bch_out_deg[(k*Undos+e)*M+:M];
        pos = CGF_RW'(M'(CGF_ROWS - 1) - deg);
        if (2'(e) < bch_out_nerr[k*2+:2]) begin
          sum  = sum ^ fv_syn_pos(pos);
          fits = fits && (deg <= in_len_d[CGF_BCH_LAT][k*M+:M]);
        end
      end
      assume (bch_out_fail[k] || (fits && sum == in_syn_d[CGF_BCH_LAT][k*SW+:SW]));
    end
  end

  // Scheduler internals
  wire [2:0] state = u_itr.itr_state_q;
  wire [3:0] hp = u_itr.itr_hp_q;
  wire [6:0] cnt = u_itr.itr_cnt_q;
  wire iss = u_itr.itr_iss_s0;
  wire [CGF_GW-1:0] grp = u_itr.itr_grp_s0;
  wire [Depth:1] vld = u_itr.itr_vld_q;
  wire kill = u_itr.itr_kill;
  wire start_c = u_itr.itr_start_c;
  wire decoding = (state == 3'd3) || (state == 3'd4);
  wire [N*SW-1:0] sr = u_itr.u_state.itr_sr_q;
  wire [N*SW-1:0] sc = u_itr.u_state.itr_sc_q;
  wire [N*SW-1:0] acc = u_itr.u_flip.itr_acc_q;

  logic [CGF_GW-1:0] grp_tag[1:Depth];
  logic [3:0] hp_tag[1:Depth];
  logic [NS*Undos-1:0] undo_vld[1:StEv];
  logic [NS*Undos*CGF_RW-1:0] undo_row[1:StEv];
  logic [NS*2-1:0] nerr_at[StRes:StEv];
  logic [NS*Undos*CGF_RW-1:0] pos_at[StRes:StEv];
  always_comb begin
    for (int t = 1; t <= Depth; t++) begin
      grp_tag[t] = u_itr.itr_grp_tag_q[t];
      hp_tag[t]  = u_itr.itr_hp_tag_q[t];
    end
    for (int t = 1; t <= StEv; t++) begin
      undo_vld[t] = u_itr.itr_undo_vld_q[t];
      undo_row[t] = u_itr.itr_undo_row_q[t];
    end
    nerr_at[StRes] = itr_res_nerr;
    pos_at[StRes]  = itr_res_pos;
    for (int t = StRes + 1; t <= StEv; t++) begin
      nerr_at[t] = u_itr.itr_nerr_q[t];
      pos_at[t]  = u_itr.itr_pos_q[t];
    end
  end

  // The proof follows one row and one column, free but fixed for the run, so it covers all of them.
  // Every step of a row or column syndrome involves only that row or column, its solver lane and its
  // accumulator entry.
  logic [CGF_RW-1:0] pick_prev_row;
  logic [CGF_RW-1:0] pick_prev_col;
  always_ff @(posedge clk) begin
    pick_prev_row <= pick_row;
    pick_prev_col <= pick_col;
  end
  always_comb begin
    if (!init) assume (pick_row == pick_prev_row && pick_col == pick_prev_col);
  end

  localparam int LaneW = $clog2(NS);
  wire [SW-1:0] sr_pick = fv_word(sr, pick_row);
  wire [SW-1:0] sc_pick = fv_word(sc, pick_col);

  // Shadow syndromes: as the handoffs and parity updates loaded them, plus every flip that cgf_itr
  // sends to the bitmap, so by linearity the syndromes of the loaded block XOR the bitmap. Tracking
  // starts at handoff A, which takes the rest of the store as it stands, and stops at any other kill.
  logic trk;
  logic dec;
  logic [SW-1:0] exp_row;
  logic [SW-1:0] exp_col;
  logic [SW-1:0] flip_row;
  logic [SW-1:0] flip_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trk <= 1'b0;
      dec <= 1'b0;
    end else if (syn_hand_a) begin
      trk <= 1'b1;
      dec <= 1'b0;
    end else begin
      if (kill) trk <= 1'b0;
      if (start_c) dec <= 1'b1;
    end
  end

  // Flip events of stage 14, kept for the bitmap write that follows
  logic [NS*2*Undos-1:0] ev_en_q;
  logic [NS*2*Undos*CGF_RW-1:0] ev_pos_q;
  always_ff @(posedge clk) begin
    ev_en_q  <= u_itr.itr_ev_en_s14;
    ev_pos_q <= u_itr.itr_ev_pos_s14;
  end

  // Syndrome change from the bitmap write. A row or column that owns a lane of the group takes
  // the sum over the lane's events, which h_flip shows to be the lane's line of the map (a flip and
  // its undo cancel in both), and a crossing row or column takes the map bits.
  function automatic logic [SW-1:0] fv_own_flips(input logic [LaneW-1:0] lane);
    logic [SW-1:0] s;
    s = '0;
    for (int k = 0; k < NS; k++) begin
      for (int e = 0; e < 2 * Undos; e++) begin
        if (lane == LaneW'(k) && ev_en_q[k*2*Undos+e])
          s = s ^ fv_syn_pos(ev_pos_q[(k*2*Undos+e)*CGF_RW+:CGF_RW]);
      end
    end
    return s;
  endfunction

  function automatic logic [SW-1:0] fv_cross_flips(input logic [CGF_RW-1:0] x);
    logic [SW-1:0] s;
    s = '0;
    for (int k = 0; k < NS; k++) begin
      for (int i = 0; i < N; i++) begin
        if (x == CGF_RW'(i) && itr_flip_map[k*N+i]) s = s ^ fv_syn_pos({itr_flip_group, LaneW'(k)});
      end
    end
    return s;
  endfunction

  always_comb begin
    flip_row = '0;
    flip_col = '0;
    if (itr_flip_valid) begin
      if (itr_flip_col) begin
        flip_row = fv_cross_flips(pick_row);
        if (itr_flip_group == pick_col[CGF_RW-1:LaneW]) flip_col = fv_own_flips(pick_col[LaneW-1:0]);
      end else begin
        flip_col = fv_cross_flips(pick_col);
        if (itr_flip_group == pick_row[CGF_RW-1:LaneW]) flip_row = fv_own_flips(pick_row[LaneW-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < N; r++) begin
      if (pick_row == CGF_RW'(r)) begin
        if (r < CGF_HAND_A_ROWS ? syn_hand_a : r < CGF_INFO_ROWS ? syn_hand_b : syn_hand_c)
          exp_row <= (r < CGF_INFO_ROWS) ? syn_row[r*SW+:SW] : syn_prow[(r-CGF_INFO_ROWS)*SW+:SW];
        else if (syn_hand_a) exp_row <= sr_pick;
        else exp_row <= exp_row ^ flip_row;
      end
    end
    for (int c = 0; c < N; c++) begin
      if (pick_col == CGF_RW'(c)) begin
        if (c < CGF_INFO_COLS ? syn_hand_a : syn_hand_b) exp_col <= syn_col[c*SW+:SW];
        else if (syn_cpar_valid && syn_cpar_group == CGF_GW'(c / CGF_CPAR_COLS))
          exp_col <= fv_shift(syn_hand_a ? sc_pick : exp_col, CGF_PAR) ^
              syn_cpar_upd[(c%CGF_CPAR_COLS)*SW+:SW];
        else if (syn_hand_a) exp_col <= sc_pick;
        else exp_col <= exp_col ^ flip_col;
      end
    end
  end

  // The map holds exactly the events
  logic map_ok;
  always_comb begin
    map_ok = 1'b1;
    for (int k = 0; k < NS; k++) begin
      for (int x = 0; x < N; x++) begin
        logic bit_exp;
        bit_exp = 1'b0;
        for (int e = 0; e < 2 * Undos; e++)
          bit_exp = bit_exp ^ (ev_en_q[k*2*Undos+e] &&
                               ev_pos_q[(k*2*Undos+e)*CGF_RW+:CGF_RW] == CGF_RW'(x));
        map_ok = map_ok && itr_flip_map[k*N+x] == bit_exp;
      end
    end
  end

  // The component of the running pass that we follow, its group and lane, and what is in flight
  // for it. While its group is between stages 3 and 14 of a column pass, SC holds the undos that
  // the bitmap does not have yet, and at stage 15 the stored syndrome has been cleared while the
  // bitmap write is still to come. The crossing row or column has the accumulator to come between
  // its first step and the fold, scaled by the groups still to come (and by the column-to-row
  // offset in a column pass).
  wire [CGF_RW-1:0] own_idx = hp[0] ? pick_col : pick_row;
  wire [CGF_RW-1:0] cross_idx = hp[0] ? pick_row : pick_col;
  wire [SW-1:0] own_now = hp[0] ? sc_pick : sr_pick;
  wire [SW-1:0] own_exp = hp[0] ? exp_col : exp_row;
  wire [SW-1:0] cross_now = hp[0] ? sr_pick : sc_pick;
  wire [SW-1:0] cross_exp = hp[0] ? exp_row : exp_col;
  wire [SW-1:0] acc_cross = fv_word(acc, cross_idx);
  wire [CGF_GW-1:0] own_grp = own_idx[CGF_RW-1:LaneW];
  wire [LaneW-1:0] own_lane = own_idx[LaneW-1:0];
  wire [6:0] own_stage = cnt - 7'(own_grp);
  wire own_live = decoding && cnt >= 7'(own_grp) && own_stage <= 7'(Depth);

  logic [SW-1:0] own_fly;
  logic [SW-1:0] cross_fly;
  always_comb begin
    own_fly = '0;
    for (int t = StBchIn; t <= StEv; t++) begin
      if (own_live && hp[0] && own_stage == 7'(t)) begin
        for (int u = 0; u < NS * Undos; u++) begin
          if (own_lane == LaneW'(u / Undos) && undo_vld[t][u])
            own_fly = own_fly ^ fv_syn_pos(undo_row[t][u*CGF_RW+:CGF_RW]);
        end
      end
    end
    if (own_live && own_stage == 7'(StMap)) own_fly = hp[0] ? flip_col : flip_row;
    cross_fly = '0;
    for (int left = 0; left < CGF_GROUPS; left++) begin
      if (decoding && cnt == 7'(StAcc + LastGroup - left))
        cross_fly = fv_shift(acc_cross, NS * left + (hp[0] ? CGF_COLS - CGF_ROWS : 0));
    end
  end

  // Stage t of the pipeline holds group cnt - t of the running half-pass, and every such group is there
  logic [Depth:1] tag_ok;
  always_comb begin
    for (int t = 1; t <= Depth; t++) begin
      tag_ok[t] = (vld[t] == (decoding && cnt >= 7'(t) && cnt < 7'(t + CGF_HP_ISSUE))) &&
          (!vld[t] || (hp_tag[t] == hp && grp_tag[t] == CGF_GW'(cnt - 7'(t))));
    end
  end

  // The solver word and results in flight for the followed lane belong to its stored syndrome
  logic res_ok;
  logic pipe_ok;
  always_comb begin
    res_ok  = 1'b1;
    pipe_ok = 1'b1;
    for (int k = 0; k < NS; k++) begin
      if (own_live && own_lane == LaneW'(k)) begin
        if (own_stage == 7'd1) begin
          for (int h = 0; h < (1 << (CGF_GW - LoW)); h++) begin
            if (own_grp[CGF_GW-1:LoW] == (CGF_GW - LoW)'(h))
              pipe_ok = u_itr.u_state.itr_rd_hi_s1 == (CGF_GW - LoW)'(h) &&
                  u_itr.u_state.itr_rd_pick_s1[h*GroupBits+k*SW+:SW] == own_now;
          end
        end
        if (own_stage == 7'd2) pipe_ok = u_itr.u_state.itr_rd_syn_s2[k*SW+:SW] == own_now;
        if (own_stage == 7'(StBchIn))
          pipe_ok = bch_in_syn[k*SW+:SW] == own_now && bch_in_len[k*M+:M] <= M'(CGF_ROWS - 1);
        for (int t = 1; t <= CGF_BCH_LAT; t++) begin
          if (own_stage == 7'(StBchIn + t))
            pipe_ok = in_syn_d[t][k*SW+:SW] == own_now && in_len_d[t][k*M+:M] <= M'(CGF_ROWS - 1);
        end
        for (int t = StRes; t <= StEv; t++) begin
          if (own_stage == 7'(t)) begin
            logic [SW-1:0] sum;
            sum = '0;
            for (int e = 0; e < Undos; e++) begin
              if (2'(e) < nerr_at[t][k*2+:2])
                sum = sum ^ fv_syn_pos(pos_at[t][(k*Undos+e)*CGF_RW+:CGF_RW]);
            end
            res_ok = nerr_at[t][k*2+:2] == 2'd0 || sum == own_now;
          end
        end
      end
    end
  end

  // Undos only in column passes, and the undo locators match their rows
  logic undo_ok;
  always_comb begin
    undo_ok = 1'b1;
    for (int t = 1; t <= StEv; t++) begin
      if (vld[t] && !hp_tag[t][0]) undo_ok = undo_ok && undo_vld[t] == '0;
    end
    for (int u = 0; u < NS * Undos; u++) begin
      undo_ok = undo_ok &&
          u_itr.itr_undo_x_s2[u*M+:M] == fv_syn_pos(undo_row[2][u*CGF_RW+:CGF_RW])[M-1:0];
    end
  end

  // Properties and the helper invariants that make them inductive
  logic a_syn_inv_ok;
  logic h_own_ok;
  logic h_cross_ok;
  logic h_shadow_ok;
  logic h_state_ok;
  logic h_issue_ok;
  logic h_pipe_ok;
  logic h_flip_ok;

  always_comb begin
    // The invariant at every half-pass boundary, and between blocks
    a_syn_inv_ok = !trk || vld != '0 || (sr_pick == exp_row && sc_pick == exp_col);

    // The same within a half-pass, with what is in flight
    h_own_ok = !trk || own_now == (own_exp ^ own_fly);
    h_cross_ok = !trk || cross_now == (cross_exp ^ cross_fly);

    // After handoff C no parity update or handoff B or C comes
    h_shadow_ok = !trk || (dec ? (seen == 2'd3) : !decoding);

    h_state_ok = (state != 3'd1) && (state <= 3'd4) && (state != 3'd2 || hp == 0) &&
        (state != 3'd3 || (hp == 0 && cnt < CGF_TAIL_CYCLES - 1)) &&
        (state != 3'd4 || (hp >= 1 && hp <= CGF_HALF_PASSES - 1 && cnt < CGF_HP_CYCLES));
    h_issue_ok = (iss == (decoding && cnt < CGF_HP_ISSUE)) && (!iss || 7'(grp) == cnt) &&
        (&tag_ok);
    h_pipe_ok = (bch_in_valid == vld[StBchIn]) && (itr_res_valid == vld[StRes]) &&
        (itr_flip_valid == vld[StMap]) && (u_itr.u_flip.itr_map_valid_s15 == vld[StMap]) &&
        (!trk || !decoding || (pipe_ok && res_ok && undo_ok));
    h_flip_ok = !vld[StMap] || (itr_flip_col == hp_tag[StMap][0] &&
                                itr_flip_group == grp_tag[StMap] && map_ok &&
                                u_itr.u_flip.itr_map_first_s15 == (grp_tag[StMap] == 0));
  end

  always_ff @(posedge clk) begin
    if (!init && rst_n) begin
      a_syn_inv :
      assert (a_syn_inv_ok);
      h_own :
      assert (h_own_ok);
      h_cross :
      assert (h_cross_ok);
      h_shadow :
      assert (h_shadow_ok);
      h_state :
      assert (h_state_ok);
      h_issue :
      assert (h_issue_ok);
      h_pipe :
      assert (h_pipe_ok);
      h_flip :
      assert (h_flip_ok);
    end
  end

endmodule
