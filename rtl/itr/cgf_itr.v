// Iteration scheduler: runs the 14 half-passes of a block on the decoder syndromes held in cgf_itr_state.
// Row pass 1 is split around the last handoff, and every later half-pass takes exactly CGF_HP_CYCLES,
// so the block finishes CGF_DECODE_CYCLES after syn_hand_c whatever the errors. Each issued group flows
// through a fixed pipeline (read, undo, solver, result, veto, flip matrix, accumulator), and the
// crossing accumulators are folded into the other dimension once the last group has passed.
module cgf_itr (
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
    bch_in_valid,
    bch_in_syn,
    bch_in_len,
    bch_out_valid,
    bch_out_fail,
    bch_out_nerr,
    bch_out_deg,
    rvt_undo_valid,
    rvt_undo_row,
    rvt_veto,
    itr_pre_valid,
    itr_pre_pass,
    itr_pre_group,
    itr_res_valid,
    itr_res_col,
    itr_res_pass,
    itr_res_group,
    itr_res_fail,
    itr_res_nerr,
    itr_res_pos,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_first,
    itr_flip_group,
    itr_flip_slot,
    itr_flip_map,
    itr_blk_start,
    itr_blk_done,
    itr_blk_slot,
    itr_blk_decoded,
    itr_blk_uncorr,
    buf_rd_start,
    buf_rd_slot
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"
  `include "cgf_itr_lin.vh"

  localparam integer SlotW = $clog2(CGF_SLOTS);
  localparam integer ErrW = 2;
  localparam integer Undos = 3;
  localparam integer Events = 2 * Undos;
  localparam integer HpW = 4;
  localparam integer CntW = 7;
  localparam integer GroupBits = CGF_NSOLV * CGF_SW;

  // Pipeline stages, counted from the issue cycle (s0)
  localparam integer StBchIn = 3;
  localparam integer StBchOut = StBchIn + CGF_BCH_LAT;
  localparam integer StRes = StBchOut + 1;
  localparam integer VetoLag = 2;
  localparam integer StEv = StRes + VetoLag;
  localparam integer StMap = StEv + 1;
  localparam integer StAcc = StMap + 1;
  localparam integer Depth = StAcc;
  localparam integer PreLead = 3;
  localparam integer PreAheadInt = PreLead + 1;

  // Component lengths and the top degrees that turn a degree into a position
  localparam integer LenRowFirstInt = CGF_ROW_DEG_MAX - CGF_VZ;
  localparam integer LenColShortInt = CGF_COL_DEG_MAX - 1;
  localparam [CGF_M-1:0] LenRow = CGF_ROW_DEG_MAX[CGF_M-1:0];
  localparam [CGF_M-1:0] LenRowFirst = LenRowFirstInt[CGF_M-1:0];
  localparam [CGF_M-1:0] LenCol = CGF_COL_DEG_MAX[CGF_M-1:0];
  localparam [CGF_M-1:0] LenColShort = LenColShortInt[CGF_M-1:0];
  localparam [CGF_M*CGF_M-1:0] Pow2Mat = itr_pow_mat(2);
  localparam [CGF_M*CGF_M-1:0] Pow4Mat = itr_pow_mat(4);
  localparam [CGF_RW:0] RowLimit = CGF_ROWS[CGF_RW:0];
  localparam integer PosW = (CGF_RW > CGF_M) ? CGF_RW : CGF_M;
  localparam integer PosRowTopInt = CGF_ROW_DEG_MAX;
  localparam integer PosColTopInt = CGF_COL_DEG_MAX;

  // Sequencer counts
  localparam integer HiddenLastInt = CGF_RP1_HIDDEN - 1;
  localparam integer TailGroupsInt = CGF_GROUPS - CGF_RP1_HIDDEN;
  localparam integer TailLastInt = CGF_TAIL_CYCLES - 2;
  localparam integer HpLastInt = CGF_HP_CYCLES - 1;
  localparam integer HpFinalInt = CGF_HALF_PASSES - 1;
  localparam integer LastGroupInt = CGF_GROUPS - 1;
  localparam [CntW-1:0] CntHiddenLast = HiddenLastInt[CntW-1:0];
  localparam [CntW-1:0] CntTailGroups = TailGroupsInt[CntW-1:0];
  localparam [CntW-1:0] CntTailLast = TailLastInt[CntW-1:0];
  localparam [CntW-1:0] CntIssue = CGF_HP_ISSUE[CntW-1:0];
  localparam [CntW-1:0] CntHpLast = HpLastInt[CntW-1:0];
  localparam [CntW-1:0] CntHpCycles = CGF_HP_CYCLES[CntW-1:0];
  localparam [CntW-1:0] PreAhead = PreAheadInt[CntW-1:0];
  localparam [HpW-1:0] HpFinal = HpFinalInt[HpW-1:0];
  localparam [CGF_GW-1:0] GrpHidden = CGF_RP1_HIDDEN[CGF_GW-1:0];
  localparam [CGF_GW-1:0] GrpLast = LastGroupInt[CGF_GW-1:0];
  localparam [PosW-1:0] PosRowTop = PosRowTopInt[PosW-1:0];
  localparam [PosW-1:0] PosColTop = PosColTopInt[PosW-1:0];

  // Sequencer states
  localparam [2:0] StateIdle = 3'd0;
  localparam [2:0] StateHidden = 3'd1;
  localparam [2:0] StateWait = 3'd2;
  localparam [2:0] StateTail = 3'd3;
  localparam [2:0] StatePass = 3'd4;

  // The reduced build has no info rows to hide, so row pass 1 runs whole after handoff C
  localparam HasHidden = (CGF_RP1_HIDDEN > 0) ? 1'b1 : 1'b0;
  localparam [2:0] StateAfterB = HasHidden ? StateHidden : StateWait;

  input wire clk;
  input wire rst_n;

  input wire syn_hand_a;
  input wire syn_hand_b;
  input wire syn_hand_c;
  input wire [SlotW-1:0] syn_hand_slot;
  input wire syn_hand_ok;
  input wire [CGF_COLS*CGF_SW-1:0] syn_col;
  input wire [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input wire [CGF_PAR*CGF_SW-1:0] syn_prow;
  input wire syn_cpar_valid;
  input wire [CGF_GW-1:0] syn_cpar_group;
  input wire [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;

  output reg bch_in_valid;
  output reg [GroupBits-1:0] bch_in_syn;
  output reg [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  // The scheduler follows its own group tags so that a cut can drop groups in flight. The solver
  // valid is only cross-checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire bch_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CGF_NSOLV-1:0] bch_out_fail;
  input wire [CGF_NSOLV*ErrW-1:0] bch_out_nerr;
  input wire [CGF_NSOLV*Undos*CGF_M-1:0] bch_out_deg;

  input wire [CGF_NSOLV*Undos-1:0] rvt_undo_valid;
  input wire [CGF_NSOLV*Undos*CGF_RW-1:0] rvt_undo_row;
  input wire [CGF_NSOLV-1:0] rvt_veto;

  output reg itr_pre_valid;
  output reg [2:0] itr_pre_pass;
  output reg [CGF_GW-1:0] itr_pre_group;

  output reg itr_res_valid;
  output reg itr_res_col;
  output reg [2:0] itr_res_pass;
  output reg [CGF_GW-1:0] itr_res_group;
  output reg [CGF_NSOLV-1:0] itr_res_fail;
  output reg [CGF_NSOLV*ErrW-1:0] itr_res_nerr;
  output reg [CGF_NSOLV*Undos*CGF_RW-1:0] itr_res_pos;

  output reg itr_flip_valid;
  output reg itr_flip_col;
  output reg itr_flip_first;
  output reg [CGF_GW-1:0] itr_flip_group;
  output reg [SlotW-1:0] itr_flip_slot;
  output wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;

  output reg itr_blk_start;
  output reg itr_blk_done;
  output reg [SlotW-1:0] itr_blk_slot;
  output reg itr_blk_decoded;
  output reg itr_blk_uncorr;
  input wire buf_rd_start;
  input wire [SlotW-1:0] buf_rd_slot;

  // Sequencer
  reg [2:0] itr_state_q;
  reg [CntW-1:0] itr_cnt_q;
  reg [HpW-1:0] itr_hp_q;
  reg [SlotW-1:0] itr_slot_q;
  reg itr_ok_q;
  reg itr_iss_s0;
  reg [CGF_GW-1:0] itr_grp_s0;

  wire itr_busy = (itr_state_q != StateIdle);
  wire itr_decoding = (itr_state_q == StateTail) || (itr_state_q == StatePass);
  wire itr_cut_hand = ((syn_hand_a || syn_hand_b) && itr_busy) || (syn_hand_c && itr_decoding);
  wire itr_cut_rd = buf_rd_start && itr_busy && (buf_rd_slot == itr_slot_q);
  wire itr_cut = itr_cut_hand || itr_cut_rd;
  wire itr_start_b = syn_hand_b && syn_hand_ok && itr_ok_q && (syn_hand_slot == itr_slot_q);
  wire itr_start_c = syn_hand_c && syn_hand_ok && itr_ok_q && (syn_hand_slot == itr_slot_q) &&
      (itr_state_q == StateWait) && !itr_cut;
  wire itr_reject_c = syn_hand_c && !itr_start_c;
  wire itr_kill = itr_cut || (itr_reject_c && itr_busy);
  wire itr_finish = (itr_state_q == StatePass) && (itr_cnt_q == CntHpLast) && (itr_hp_q == HpFinal);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_state_q <= StateIdle;
      itr_cnt_q <= {CntW{1'b0}};
      itr_hp_q <= {HpW{1'b0}};
      itr_slot_q <= {SlotW{1'b0}};
      itr_ok_q <= 1'b0;
      itr_iss_s0 <= 1'b0;
      itr_grp_s0 <= {CGF_GW{1'b0}};
    end else begin
      itr_iss_s0 <= 1'b0;

      case (itr_state_q)
        StateHidden: begin
          if (itr_cnt_q == CntHiddenLast) begin
            itr_state_q <= StateWait;
          end else begin
            itr_cnt_q  <= itr_cnt_q + 1'b1;
            itr_iss_s0 <= 1'b1;
            itr_grp_s0 <= itr_cnt_q[CGF_GW-1:0] + 1'b1;
          end
        end
        StateTail: begin
          itr_cnt_q <= itr_cnt_q + 1'b1;
          if (itr_cnt_q + 1'b1 < CntTailGroups) begin
            itr_iss_s0 <= 1'b1;
            itr_grp_s0 <= itr_cnt_q[CGF_GW-1:0] + GrpHidden + 1'b1;
          end
          if (itr_cnt_q == CntTailLast) begin
            itr_state_q <= StatePass;
            itr_cnt_q <= {CntW{1'b0}};
            itr_hp_q <= 4'd1;
            itr_iss_s0 <= 1'b1;
            itr_grp_s0 <= {CGF_GW{1'b0}};
          end
        end
        StatePass: begin
          itr_cnt_q <= itr_cnt_q + 1'b1;
          if (itr_cnt_q + 1'b1 < CntIssue) begin
            itr_iss_s0 <= 1'b1;
            itr_grp_s0 <= itr_cnt_q[CGF_GW-1:0] + 1'b1;
          end
          if (itr_cnt_q == CntHpLast) begin
            itr_cnt_q <= {CntW{1'b0}};
            if (itr_finish) begin
              itr_state_q <= StateIdle;
            end else begin
              itr_hp_q   <= itr_hp_q + 1'b1;
              itr_iss_s0 <= 1'b1;
              itr_grp_s0 <= {CGF_GW{1'b0}};
            end
          end
        end
        default: ;
      endcase

      // Handoff strobes and cuts override the schedule
      if (syn_hand_a) begin
        itr_slot_q <= syn_hand_slot;
        itr_ok_q   <= syn_hand_ok;
      end
      if (syn_hand_b && !itr_start_b) itr_ok_q <= 1'b0;

      if (itr_kill) begin
        itr_state_q <= StateIdle;
        itr_iss_s0  <= 1'b0;
      end

      if (itr_start_b) begin
        itr_state_q <= StateAfterB;
        itr_cnt_q <= {CntW{1'b0}};
        itr_hp_q <= {HpW{1'b0}};
        itr_iss_s0 <= HasHidden;
        itr_grp_s0 <= {CGF_GW{1'b0}};
      end else if (itr_start_c) begin
        itr_state_q <= StateTail;
        itr_cnt_q   <= {CntW{1'b0}};
        itr_iss_s0  <= 1'b1;
        itr_grp_s0  <= GrpHidden;
      end
    end
  end

  // Column-pass groups are announced PreLead cycles before their issue, so that cgf_rvt can read
  // its record store and marks in time. The look-ahead runs one cycle further to register it.
  reg [CntW-1:0] itr_ahead_cnt;
  reg [HpW-1:0] itr_ahead_hp;
  reg itr_ahead_ok;

  always @* begin
    itr_ahead_cnt = itr_cnt_q + PreAhead;
    itr_ahead_hp  = itr_hp_q;
    itr_ahead_ok  = 1'b0;
    if (itr_state_q == StatePass) begin
      if (itr_ahead_cnt >= CntHpCycles) begin
        itr_ahead_cnt = itr_ahead_cnt - CntHpCycles;
        itr_ahead_hp  = itr_hp_q + 1'b1;
      end
      itr_ahead_ok = (itr_ahead_cnt < CntIssue) && (itr_ahead_hp <= HpFinal) && itr_ahead_hp[0];
    end else if (itr_state_q == StateTail && itr_ahead_cnt > CntTailLast) begin
      itr_ahead_cnt = itr_ahead_cnt - CntTailLast - 1'b1;
      itr_ahead_hp  = 4'd1;
      itr_ahead_ok  = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_pre_valid <= 1'b0;
      itr_pre_pass  <= 3'd0;
      itr_pre_group <= {CGF_GW{1'b0}};
    end else begin
      itr_pre_valid <= itr_ahead_ok && !itr_kill;
      itr_pre_pass  <= itr_ahead_hp[HpW-1:1] + 1'b1;
      itr_pre_group <= itr_ahead_cnt[CGF_GW-1:0];
    end
  end

  // Pipeline tags: valid, group and half-pass of every stage
  reg [Depth:1] itr_vld_q;
  reg [CGF_GW-1:0] itr_grp_tag_q[1:Depth];
  reg [HpW-1:0] itr_hp_tag_q[1:Depth];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_vld_q <= {Depth{1'b0}};
    end else if (itr_kill) begin
      itr_vld_q <= {Depth{1'b0}};
    end else begin
      itr_vld_q <= {itr_vld_q[Depth-1:1], itr_iss_s0};
    end
  end

  always @(posedge clk) begin : tag_pipe
    integer t;
    itr_grp_tag_q[1] <= itr_grp_s0;
    itr_hp_tag_q[1]  <= itr_hp_q;
    for (t = 2; t <= Depth; t = t + 1) begin
      itr_grp_tag_q[t] <= itr_grp_tag_q[t-1];
      itr_hp_tag_q[t]  <= itr_hp_tag_q[t-1];
    end
  end

  function automatic itr_lane_idle;
    input col;
    input [CGF_GW-1:0] grp;
    input integer lane;
    begin
      itr_lane_idle = (grp * CGF_NSOLV + lane) >= (col ? CGF_COLS : CGF_ROWS);
    end
  endfunction

  // Undo positions, sampled in the issue cycle and carried to the matrix stage
  reg [CGF_NSOLV*Undos-1:0] itr_undo_vld_q[1:StEv];
  reg [CGF_NSOLV*Undos*CGF_RW-1:0] itr_undo_row_q[1:StEv];

  always @(posedge clk) begin : undo_pipe
    integer u;
    integer t;
    for (u = 0; u < CGF_NSOLV * Undos; u = u + 1) begin
      itr_undo_vld_q[1][u] <= rvt_undo_valid[u] && itr_iss_s0 && itr_hp_q[0] &&
          ({1'b0, rvt_undo_row[u*CGF_RW+:CGF_RW]} < RowLimit);
    end
    itr_undo_row_q[1] <= rvt_undo_row;
    for (t = 2; t <= StEv; t = t + 1) begin
      itr_undo_vld_q[t] <= itr_undo_vld_q[t-1];
      itr_undo_row_q[t] <= itr_undo_row_q[t-1];
    end
  end

  // Undo locator alpha^d, one table lookup per undo
  reg [CGF_NSOLV*Undos*CGF_M-1:0] itr_undo_x_s2;

  always @(posedge clk) begin : undo_locator
    integer u;
    reg [CGF_RW-1:0] row;
    reg [CGF_M-1:0] deg;
    for (u = 0; u < CGF_NSOLV * Undos; u = u + 1) begin
      row = itr_undo_row_q[1][u*CGF_RW+:CGF_RW];
      deg = LenCol - row;
      itr_undo_x_s2[u*CGF_M+:CGF_M] <= cgf_gf_exp_tab(deg);
    end
  end

  // Solver input: stored syndrome plus undo contributions {x^5, x^3, x}
  wire [GroupBits-1:0] itr_rd_syn_s2;
  reg [GroupBits-1:0] itr_in_syn_s2;
  reg [CGF_NSOLV*CGF_M-1:0] itr_in_len_s2;

  always @* begin : solver_in
    integer k;
    integer e;
    integer u;
    reg [CGF_M-1:0] x;
    reg [CGF_SW-1:0] undo_syn;
    itr_in_syn_s2 = itr_rd_syn_s2;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      for (e = 0; e < Undos; e = e + 1) begin
        u = k * Undos + e;
        x = itr_undo_x_s2[u*CGF_M+:CGF_M];
        undo_syn = {
          cgf_gf_mul(x, itr_apply_m(x, Pow4Mat)), cgf_gf_mul(x, itr_apply_m(x, Pow2Mat)), x
        };
        if (itr_undo_vld_q[2][u])
          itr_in_syn_s2[k*CGF_SW+:CGF_SW] = itr_in_syn_s2[k*CGF_SW+:CGF_SW] ^ undo_syn;
      end
      if (itr_hp_tag_q[2][0])
        itr_in_len_s2[k*CGF_M+:CGF_M] = (itr_grp_tag_q[2] * CGF_NSOLV + k < CGF_VZ) ?
            LenColShort : LenCol;
      else itr_in_len_s2[k*CGF_M+:CGF_M] = (itr_grp_tag_q[2] == 0 && k == 0) ? LenRowFirst : LenRow;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bch_in_valid <= 1'b0;
    else bch_in_valid <= itr_vld_q[2] && !itr_kill;
  end

  always @(posedge clk) begin
    bch_in_syn <= itr_in_syn_s2;
    bch_in_len <= itr_in_len_s2;
  end

  // Results as array positions
  wire itr_col_out = itr_hp_tag_q[StBchOut][0];
  reg [CGF_NSOLV-1:0] itr_fail_s11;
  reg [CGF_NSOLV*ErrW-1:0] itr_nerr_s11;
  reg [CGF_NSOLV*Undos*CGF_RW-1:0] itr_pos_s11;

  always @* begin : solver_out
    integer k;
    integer e;
    integer u;
    reg [PosW-1:0] pos;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      if (itr_lane_idle(itr_col_out, itr_grp_tag_q[StBchOut], k)) begin
        itr_fail_s11[k] = 1'b0;
        itr_nerr_s11[k*ErrW+:ErrW] = {ErrW{1'b0}};
      end else begin
        itr_fail_s11[k] = bch_out_fail[k];
        itr_nerr_s11[k*ErrW+:ErrW] = bch_out_fail[k] ? {ErrW{1'b0}} : bch_out_nerr[k*ErrW+:ErrW];
      end
      for (e = 0; e < Undos; e = e + 1) begin
        u   = k * Undos + e;
        pos = (itr_col_out ? PosColTop : PosRowTop) - bch_out_deg[u*CGF_M+:CGF_M];
        if (e < itr_nerr_s11[k*ErrW+:ErrW]) itr_pos_s11[u*CGF_RW+:CGF_RW] = pos[CGF_RW-1:0];
        else itr_pos_s11[u*CGF_RW+:CGF_RW] = {CGF_RW{1'b0}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) itr_res_valid <= 1'b0;
    else itr_res_valid <= itr_vld_q[StBchOut] && !itr_kill;
  end

  always @(posedge clk) begin
    itr_res_col   <= itr_col_out;
    itr_res_pass  <= itr_hp_tag_q[StBchOut][HpW-1:1] + 1'b1;
    itr_res_group <= itr_grp_tag_q[StBchOut];
    itr_res_fail  <= itr_fail_s11;
    itr_res_nerr  <= itr_nerr_s11;
    itr_res_pos   <= itr_pos_s11;
  end

  // Hold the results until the veto arrives
  reg [CGF_NSOLV*ErrW-1:0] itr_nerr_q[StRes+1:StEv];
  reg [CGF_NSOLV*Undos*CGF_RW-1:0] itr_pos_q[StRes+1:StEv];

  always @(posedge clk) begin : res_pipe
    integer t;
    itr_nerr_q[StRes+1] <= itr_res_nerr;
    itr_pos_q[StRes+1]  <= itr_res_pos;
    for (t = StRes + 2; t <= StEv; t = t + 1) begin
      itr_nerr_q[t] <= itr_nerr_q[t-1];
      itr_pos_q[t]  <= itr_pos_q[t-1];
    end
  end

  // Flip events: undos first, then the solver's own flips unless vetoed
  wire itr_ev_valid_s14 = itr_vld_q[StEv] && !itr_kill;
  wire itr_ev_col_s14 = itr_hp_tag_q[StEv][0];
  reg [CGF_NSOLV*Events-1:0] itr_ev_en_s14;
  reg [CGF_NSOLV*Events*CGF_RW-1:0] itr_ev_pos_s14;
  reg [CGF_NSOLV-1:0] itr_clr_lane_s14;

  always @* begin : events
    integer k;
    integer e;
    integer u;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      itr_clr_lane_s14[k] = (itr_nerr_q[StEv][k*ErrW+:ErrW] != 0) && !rvt_veto[k];
      for (e = 0; e < Undos; e = e + 1) begin
        u = k * Undos + e;
        itr_ev_en_s14[k*Events+e] = itr_undo_vld_q[StEv][u];
        itr_ev_pos_s14[(k*Events+e)*CGF_RW+:CGF_RW] = itr_undo_row_q[StEv][u*CGF_RW+:CGF_RW];
        itr_ev_en_s14[k*Events+Undos+e] = itr_clr_lane_s14[k] &&
            (e < itr_nerr_q[StEv][k*ErrW+:ErrW]);
        itr_ev_pos_s14[(k*Events+Undos+e)*CGF_RW+:CGF_RW] = itr_pos_q[StEv][u*CGF_RW+:CGF_RW];
      end
    end
  end

  // Flip matrix out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) itr_flip_valid <= 1'b0;
    else itr_flip_valid <= itr_ev_valid_s14;
  end

  always @(posedge clk) begin
    itr_flip_col   <= itr_ev_col_s14;
    itr_flip_first <= (itr_hp_tag_q[StEv] == 0);
    itr_flip_group <= itr_grp_tag_q[StEv];
    itr_flip_slot  <= itr_slot_q;
  end

  // Fold after the last group's accumulator step
  wire itr_fold_s16 = itr_vld_q[StAcc] && (itr_grp_tag_q[StAcc] == GrpLast) && !itr_kill;
  wire [CGF_GRID*CGF_SW-1:0] itr_acc_q;
  wire itr_nonzero_q;

  cgf_itr_flip u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .itr_ev_valid_s14(itr_ev_valid_s14),
      .itr_ev_first_s14(itr_grp_tag_q[StEv] == 0),
      .itr_ev_en_s14(itr_ev_en_s14),
      .itr_ev_pos_s14(itr_ev_pos_s14),
      .itr_flip_map(itr_flip_map),
      .itr_acc_q(itr_acc_q)
  );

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
      .itr_rd_col_s0(itr_hp_q[0]),
      .itr_rd_grp_s0(itr_grp_s0),
      .itr_rd_syn_s2(itr_rd_syn_s2),
      .itr_upd_valid_s2(itr_vld_q[2] && itr_hp_tag_q[2][0] && !itr_kill),
      .itr_upd_grp_s2(itr_grp_tag_q[2]),
      .itr_upd_syn_s2(itr_in_syn_s2),
      .itr_clr_valid_s14(itr_ev_valid_s14),
      .itr_clr_col_s14(itr_ev_col_s14),
      .itr_clr_grp_s14(itr_grp_tag_q[StEv]),
      .itr_clr_lane_s14(itr_clr_lane_s14),
      .itr_fold_row_s16(itr_fold_s16 && !itr_hp_tag_q[StAcc][0]),
      .itr_fold_col_s16(itr_fold_s16 && itr_hp_tag_q[StAcc][0]),
      .itr_acc_q(itr_acc_q),
      .itr_nonzero_q(itr_nonzero_q)
  );

  // Block start and done. A rejected handoff can meet a cut, so its report waits one cycle.
  reg itr_pend_q;
  reg [SlotW-1:0] itr_pend_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_blk_start <= 1'b0;
      itr_blk_done <= 1'b0;
      itr_blk_slot <= {SlotW{1'b0}};
      itr_blk_decoded <= 1'b0;
      itr_blk_uncorr <= 1'b0;
      itr_pend_q <= 1'b0;
      itr_pend_slot_q <= {SlotW{1'b0}};
    end else begin
      itr_blk_start <= 1'b0;
      itr_blk_done <= 1'b0;
      itr_pend_q <= 1'b0;
      if (itr_cut) begin
        itr_blk_done <= 1'b1;
        itr_blk_slot <= itr_slot_q;
        itr_blk_decoded <= 1'b1;
        itr_blk_uncorr <= 1'b1;
      end else if (itr_finish) begin
        itr_blk_done <= 1'b1;
        itr_blk_slot <= itr_slot_q;
        itr_blk_decoded <= 1'b1;
        itr_blk_uncorr <= itr_nonzero_q;
      end else if (itr_pend_q) begin
        itr_blk_done <= 1'b1;
        itr_blk_slot <= itr_pend_slot_q;
        itr_blk_decoded <= 1'b0;
        itr_blk_uncorr <= 1'b0;
      end

      if (itr_start_c) begin
        itr_blk_start <= 1'b1;
        itr_blk_slot  <= syn_hand_slot;
      end else if (itr_reject_c) begin
        if (itr_cut || itr_finish || itr_pend_q) begin
          itr_pend_q <= 1'b1;
          itr_pend_slot_q <= syn_hand_slot;
        end else begin
          itr_blk_done <= 1'b1;
          itr_blk_slot <= syn_hand_slot;
          itr_blk_decoded <= 1'b0;
          itr_blk_uncorr <= 1'b0;
        end
      end
    end
  end

endmodule
