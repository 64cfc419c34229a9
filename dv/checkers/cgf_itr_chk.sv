// Schedule and handshake assertions for cgf_itr, attached with bind
module cgf_itr_chk (
    clk,
    rst_n,
    syn_hand_a,
    syn_hand_b,
    syn_hand_c,
    state,
    busy,
    kill,
    start_c,
    finish,
    iss,
    grp,
    hp,
    fold,
    pend,
    pre_valid,
    pre_pass,
    pre_group,
    bch_in_valid,
    bch_out_valid,
    undo_valid,
    undo_row,
    res_valid,
    flip_valid,
    blk_start,
    blk_done,
    blk_decoded,
    blk_uncorr,
    cut,
    vld,
    hp_upd,
    hp_ev,
    hp_fold,
    ev_valid,
    res_pass,
    res_col,
    veto,
    flip_map,
    flip_col,
    flip_group,
    syn_row,
    syn_col,
    syn_prow,
    cpar_valid,
    cpar_group,
    cpar_upd,
    sr,
    sc
);
  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"

  localparam int Undos = 3;

  input logic clk;
  input logic rst_n;
  input logic syn_hand_a;
  input logic syn_hand_b;
  input logic syn_hand_c;
  input logic [2:0] state;
  input logic busy;
  input logic kill;
  input logic start_c;
  input logic finish;
  input logic iss;
  input logic [CGF_GW-1:0] grp;
  input logic [3:0] hp;
  input logic fold;
  input logic pend;
  input logic pre_valid;
  input logic [2:0] pre_pass;
  input logic [CGF_GW-1:0] pre_group;
  input logic bch_in_valid;
  input logic bch_out_valid;
  input logic [CGF_NSOLV*Undos-1:0] undo_valid;
  input logic [CGF_NSOLV*Undos*CGF_RW-1:0] undo_row;
  input logic res_valid;
  input logic flip_valid;
  input logic blk_start;
  input logic blk_done;
  input logic blk_decoded;
  input logic blk_uncorr;
  input logic cut;
  input logic [16:1] vld;
  input logic [3:0] hp_upd;
  input logic [3:0] hp_ev;
  input logic [3:0] hp_fold;
  input logic ev_valid;
  input logic [2:0] res_pass;
  input logic res_col;
  input logic [CGF_NSOLV-1:0] veto;
  input logic [CGF_NSOLV*CGF_GRID-1:0] flip_map;
  input logic flip_col;
  input logic [CGF_GW-1:0] flip_group;
  input logic [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input logic [CGF_COLS*CGF_SW-1:0] syn_col;
  input logic [CGF_PAR*CGF_SW-1:0] syn_prow;
  input logic cpar_valid;
  input logic [CGF_GW-1:0] cpar_group;
  input logic [CGF_CPAR_COLS*CGF_SW-1:0] cpar_upd;
  input logic [CGF_ROWS*CGF_SW-1:0] sr;
  input logic [CGF_COLS*CGF_SW-1:0] sc;

  localparam logic [2:0] StateHidden = 3'd1;
  localparam int LastGroup = CGF_GROUPS - 1;
  localparam int FoldDelay = 16;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Control outputs are known once reset is released
  a_no_x :
  assert property (!$isunknown(
      {state, iss, fold, bch_in_valid, res_valid, flip_valid, blk_start, blk_done}
  ));

  // Every half-pass after row pass 1 starts exactly one half-pass length after the previous one,
  // and column pass 1 a fixed tail after handoff C
  a_hp_length :
  assert property ((iss && grp == 0 && hp >= 2) |-> $past(
      iss && grp == 0, CGF_HP_CYCLES
  ) && $past(
      hp, CGF_HP_CYCLES
  ) == hp - 1);
  a_tail_length :
  assert property ((iss && grp == 0 && hp == 1) |-> $past(start_c, CGF_TAIL_CYCLES));
  a_done_fixed :
  assert property (finish |-> $past(start_c, CGF_DECODE_CYCLES - 1));

  // Groups issue in order, one a cycle, except the pause between hidden and tail groups
  a_order :
  assert property ((iss && grp != 0 && !(hp == 0 && grp == CGF_RP1_HIDDEN)) |-> $past(
      iss
  ) && $past(
      grp
  ) == grp - 1 && $past(
      hp
  ) == hp);
  a_tail_after_hidden :
  assert property ((iss && hp == 0 && grp == CGF_RP1_HIDDEN) |-> $past(start_c));

  // The fold comes a fixed time after the last group and before the next half-pass reads
  logic fold_due;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fold_due <= 1'b0;
    else if (kill) fold_due <= 1'b0;
    else if (iss && grp == LastGroup) fold_due <= 1'b1;
    else if (fold) fold_due <= 1'b0;
  end
  a_fold_before_issue :
  assert property ((iss && grp == 0 && hp != 0) |-> !fold_due);
  a_fold_timing :
  assert property (fold |-> $past(iss && grp == LastGroup, FoldDelay));

  // Handoffs stay inside the envelope: no new block while one decodes, no early handoff C
  a_hand_idle :
  assert property ((syn_hand_a || syn_hand_b) |-> !busy);
  a_hand_c_late :
  assert property (syn_hand_c |-> state != StateHidden);
  a_pend_alone :
  assert property (pend |-> !blk_start);

  // Solver latency, checked once its pipeline has been flushed after reset
  int warm;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm <= 0;
    else if (warm < CGF_BCH_LAT + 1) warm <= warm + 1;
  end
  a_bch_latency :
  assert property (warm > CGF_BCH_LAT |-> bch_out_valid == $past(bch_in_valid, CGF_BCH_LAT));

  // Undo positions lie inside the column, above its virtual zeros
  genvar u;
  for (u = 0; u < CGF_NSOLV * Undos; u++) begin : g_undo
    a_undo_range :
    assert property ((iss && hp[0] && undo_valid[u]) |->
                     undo_row[CGF_RW*u+:CGF_RW] < CGF_ROWS &&
                     !(undo_row[CGF_RW*u+:CGF_RW] == 0 && grp * CGF_NSOLV + u / Undos < CGF_VZ));
  end

  // Undos only with a column-pass issue. An announced group that a cut dropped may still see the
  // undos that were prepared for it.
  logic [2:0] kill_recent;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_recent <= '0;
    else kill_recent <= {kill_recent[1:0], kill};
  end
  a_undo_issue :
  assert property (|undo_valid |-> (iss && hp[0]) || kill_recent != 0);

  // Every column-pass group is announced exactly three cycles ahead, and nothing else is
  a_pre_ahead :
  assert property ((iss && hp[0]) |-> $past(
      pre_valid, 3
  ) && $past(
      pre_group, 3
  ) == grp && $past(
      pre_pass, 3
  ) == 3'(hp[3:1] + 1));
  a_pre_issued :
  assert property ((pre_valid && !kill ##1 !kill ##1 !kill) |=> iss && hp[0] && grp == $past(
      pre_group, 3
  ));

  // The properties below are proved at the reduced size by formal-itr (dv/formal/itr)
  logic decoding;
  assign decoding = state == 3'd3 || state == 3'd4;

  // Half-passes drain: nothing of one half-pass is in flight when the next one issues
  a_drained :
  assert property ((iss && grp == 0) |-> vld == '0 && !bch_in_valid && !res_valid && !flip_valid);

  // Syndrome write-backs, flip events, folds and results belong to the running half-pass
  a_upd_own :
  assert property ((vld[2] && hp_upd[0] && !kill) |-> hp_upd == hp && busy);
  a_ev_own :
  assert property (ev_valid |-> hp_ev == hp && busy);
  a_fold_own :
  assert property (fold |-> hp_fold == hp && busy);
  a_res_own :
  assert property (res_valid |-> res_pass == 3'(hp[3:1] + 1) && res_col == hp[0] && busy);
  a_veto_own :
  assert property ((ev_valid && veto != '0) |-> hp[0]);

  // A decoded block ends one cycle after a cut or exactly CGF_DECODE_CYCLES after handoff C
  int age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 0;
    else if (start_c) age <= 1;
    else if (decoding) age <= age + 1;
  end
  a_age_bound :
  assert property (decoding |-> age < CGF_DECODE_CYCLES);
  a_done_age :
  assert property ((blk_done && blk_decoded) |-> $past(cut) || age == CGF_DECODE_CYCLES);
  a_start_alone :
  assert property (!(blk_start && blk_done));
  a_finish_done :
  assert property (finish |=> blk_done && blk_decoded);

  // A cut leaves nothing in flight
  a_cut_clean :
  assert property (cut |=> blk_done && blk_decoded && blk_uncorr && vld == '0 && !bch_in_valid &&
                   !res_valid && !flip_valid && !pre_valid && !decoding);

  // Syndrome invariant (formal-itrsyn at the reduced size). The loads and column parity updates of
  // the block are mirrored in ld_row and ld_col, and the syndromes of the flips that leave for the
  // bitmap are summed in fl_row and fl_col, which start again at every handoff A. In the cycle after
  // each fold every SR and SC must equal the sum of the two. Tracking stops at a cut.
  localparam int Chunk = (CGF_GRID < 64) ? CGF_GRID : 64;
  localparam logic [CGF_SW-1:0] CparStep = {
    cgf_gf_alpha(5 * CGF_PAR), cgf_gf_alpha(3 * CGF_PAR), cgf_gf_alpha(CGF_PAR)
  };

  logic [CGF_SW-1:0] syn_tab[CGF_Q];
  initial begin : syn_table
    logic [CGF_SW-1:0] v;
    v = {CGF_M'(1), CGF_M'(1), CGF_M'(1)};
    for (int d = 0; d < CGF_Q; d++) begin
      syn_tab[d] = v;
      v = {cgf_gf_mul(v[CGF_S5_LSB+:CGF_M], cgf_gf_alpha(5)),
           cgf_gf_mul(v[CGF_S3_LSB+:CGF_M], cgf_gf_alpha(3)),
           cgf_gf_mul(v[CGF_S1_LSB+:CGF_M], cgf_gf_alpha(1))};
    end
  end

  logic syn_trk;
  logic syn_dec;
  logic fold_q;
  logic syn_chk_q;
  int syn_bad_q;
  logic [CGF_SW-1:0] ld_row[CGF_ROWS];
  logic [CGF_SW-1:0] ld_col[CGF_COLS];
  logic [CGF_SW-1:0] fl_row[CGF_ROWS];
  logic [CGF_SW-1:0] fl_col[CGF_COLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_trk <= 1'b0;
      syn_dec <= 1'b0;
      fold_q <= 1'b0;
    end else begin
      fold_q <= fold;
      if (syn_hand_a) begin
        syn_trk <= 1'b1;
        syn_dec <= 1'b0;
      end else begin
        if (kill) syn_trk <= 1'b0;
        if (start_c) syn_dec <= 1'b1;
      end
    end
  end

  // The check reads the sums before this edge adds to them, so they are updated in the same block
  always @(posedge clk) begin : syn_shadow
    int bad;
    int n;
    int x;
    syn_chk_q <= rst_n && syn_trk && syn_dec && fold_q;
    if (rst_n && syn_trk && syn_dec && fold_q) begin
      bad = 0;
      for (int r = 0; r < CGF_ROWS; r++) if (sr[r*CGF_SW+:CGF_SW] !== (ld_row[r] ^ fl_row[r])) bad++;
      for (int c = 0; c < CGF_COLS; c++) if (sc[c*CGF_SW+:CGF_SW] !== (ld_col[c] ^ fl_col[c])) bad++;
      syn_bad_q <= bad;
    end

    if (syn_hand_a) begin
      for (int r = 0; r < CGF_ROWS; r++) begin
        ld_row[r] = (r < CGF_HAND_A_ROWS) ? syn_row[r*CGF_SW+:CGF_SW] : '0;
        fl_row[r] = '0;
      end
      for (int c = 0; c < CGF_COLS; c++) begin
        ld_col[c] = (c < CGF_INFO_COLS) ? syn_col[c*CGF_SW+:CGF_SW] : '0;
        fl_col[c] = '0;
      end
    end else begin
      if (syn_hand_b) begin
        for (int r = CGF_HAND_A_ROWS; r < CGF_INFO_ROWS; r++) ld_row[r] = syn_row[r*CGF_SW+:CGF_SW];
        for (int c = CGF_INFO_COLS; c < CGF_COLS; c++) ld_col[c] = syn_col[c*CGF_SW+:CGF_SW];
      end
      if (syn_hand_c) begin
        for (int r = CGF_INFO_ROWS; r < CGF_ROWS; r++)
        ld_row[r] = syn_prow[(r-CGF_INFO_ROWS)*CGF_SW+:CGF_SW];
      end
      if (flip_valid) begin
        for (int k = 0; k < CGF_NSOLV; k++) begin
          n = int'(flip_group) * CGF_NSOLV + k;
          for (int w = 0; w < CGF_GRID; w += Chunk) begin
            if (flip_map[k*CGF_GRID+w+:Chunk] != '0) begin
              for (int b = 0; b < Chunk; b++) begin
                x = w + b;
                if (flip_map[k*CGF_GRID+x]) begin
                  if (flip_col && x < CGF_ROWS && n < CGF_COLS) begin
                    fl_col[n] = fl_col[n] ^ syn_tab[CGF_ROWS-1-x];
                    fl_row[x] = fl_row[x] ^ syn_tab[CGF_COLS-1-n];
                  end else if (!flip_col && n < CGF_ROWS && x < CGF_COLS) begin
                    fl_row[n] = fl_row[n] ^ syn_tab[CGF_COLS-1-x];
                    fl_col[x] = fl_col[x] ^ syn_tab[CGF_ROWS-1-n];
                  end
                end
              end
            end
          end
        end
      end
    end

    // A parity update after the loads of the same edge, on the columns they leave alone
    if (cpar_valid) begin
      for (int k = 0; k < CGF_CPAR_COLS; k++) begin
        n = int'(cpar_group) * CGF_CPAR_COLS + k;
        if (n < CGF_COLS && !(n < CGF_INFO_COLS ? syn_hand_a : syn_hand_b))
          ld_col[n] = {cgf_gf_mul(ld_col[n][CGF_S5_LSB+:CGF_M], CparStep[CGF_S5_LSB+:CGF_M]),
                       cgf_gf_mul(ld_col[n][CGF_S3_LSB+:CGF_M], CparStep[CGF_S3_LSB+:CGF_M]),
                       cgf_gf_mul(ld_col[n][CGF_S1_LSB+:CGF_M], CparStep[CGF_S1_LSB+:CGF_M])} ^
              cpar_upd[k*CGF_SW+:CGF_SW];
      end
    end
  end

  a_syn_inv :
  assert property (syn_chk_q |-> syn_bad_q == 0);

endmodule

bind cgf_itr cgf_itr_chk u_itr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .syn_hand_a(syn_hand_a),
    .syn_hand_b(syn_hand_b),
    .syn_hand_c(syn_hand_c),
    .state(itr_state_q),
    .busy(itr_busy),
    .kill(itr_kill),
    .start_c(itr_start_c),
    .finish(itr_finish),
    .iss(itr_iss_s0),
    .grp(itr_grp_s0),
    .hp(itr_hp_q),
    .fold(itr_fold_s16),
    .pend(itr_pend_q),
    .pre_valid(itr_pre_valid),
    .pre_pass(itr_pre_pass),
    .pre_group(itr_pre_group),
    .bch_in_valid(bch_in_valid),
    .bch_out_valid(bch_out_valid),
    .undo_valid(rvt_undo_valid),
    .undo_row(rvt_undo_row),
    .res_valid(itr_res_valid),
    .flip_valid(itr_flip_valid),
    .blk_start(itr_blk_start),
    .blk_done(itr_blk_done),
    .blk_decoded(itr_blk_decoded),
    .blk_uncorr(itr_blk_uncorr),
    .cut(itr_cut),
    .vld(itr_vld_q),
    .hp_upd(itr_hp_tag_q[2]),
    .hp_ev(itr_hp_tag_q[14]),
    .hp_fold(itr_hp_tag_q[16]),
    .ev_valid(itr_ev_valid_s14),
    .res_pass(itr_res_pass),
    .res_col(itr_res_col),
    .veto(rvt_veto),
    .flip_map(itr_flip_map),
    .flip_col(itr_flip_col),
    .flip_group(itr_flip_group),
    .syn_row(syn_row),
    .syn_col(syn_col),
    .syn_prow(syn_prow),
    .cpar_valid(syn_cpar_valid),
    .cpar_group(syn_cpar_group),
    .cpar_upd(syn_cpar_upd),
    .sr(u_state.itr_sr_q),
    .sc(u_state.itr_sc_q)
);
