// Unit testbench of cgf_itr: handoffs from error patterns, invariant and reference decode at every boundary
module tb_itr;
  import itr_tb_pkg::*;

  localparam int BCH_LAT = 8;
  localparam int TAIL_CYCLES = 40;
  localparam int HALF_PASSES = 14;
  localparam int DECODE_CYCLES = TAIL_CYCLES + (HALF_PASSES - 1) * HP_CYCLES;
  localparam int VETO_LAG = 2;
  localparam int WATCHDOG = 400000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // DUT ports
  logic syn_hand_a = 0, syn_hand_b = 0, syn_hand_c = 0, syn_hand_ok = 0;
  logic [1:0] syn_hand_slot = 0;
  logic [COLS*SW-1:0] syn_col;
  logic [INFO_ROWS*SW-1:0] syn_row;
  logic [PAR*SW-1:0] syn_prow;
  logic syn_cpar_valid = 0;
  logic [GW-1:0] syn_cpar_group = 0;
  logic [CPAR_COLS*SW-1:0] syn_cpar_upd;
  logic bch_in_valid;
  logic [NSOLV*SW-1:0] bch_in_syn;
  logic [NSOLV*M-1:0] bch_in_len;
  logic bch_out_valid;
  logic [NSOLV-1:0] bch_out_fail;
  logic [NSOLV*2-1:0] bch_out_nerr;
  logic [NSOLV*3*M-1:0] bch_out_deg;
  logic [NSOLV*3-1:0] rvt_undo_valid = 0;
  logic [NSOLV*3*RW-1:0] rvt_undo_row = 0;
  logic [NSOLV-1:0] rvt_veto = 0;
  logic itr_pre_valid;
  logic [2:0] itr_pre_pass;
  logic [GW-1:0] itr_pre_group;
  logic itr_res_valid, itr_res_col;
  logic [2:0] itr_res_pass;
  logic [GW-1:0] itr_res_group;
  logic [NSOLV-1:0] itr_res_fail;
  logic [NSOLV*2-1:0] itr_res_nerr;
  logic [NSOLV*3*RW-1:0] itr_res_pos;
  logic itr_flip_valid, itr_flip_col, itr_flip_first;
  logic [GW-1:0] itr_flip_group;
  logic [1:0] itr_flip_slot;
  logic [NSOLV*GRID-1:0] itr_flip_map;
  logic itr_blk_start, itr_blk_done, itr_blk_decoded, itr_blk_uncorr;
  logic [1:0] itr_blk_slot;
  logic buf_rd_start = 0;
  logic [1:0] buf_rd_slot = 0;

  cgf_itr dut (
      .clk(clk),
      .rst_n(rst_n),
      .syn_hand_a(syn_hand_a),
      .syn_hand_b(syn_hand_b),
      .syn_hand_c(syn_hand_c),
      .syn_hand_slot(syn_hand_slot),
      .syn_hand_ok(syn_hand_ok),
      .syn_col(syn_col),
      .syn_row(syn_row),
      .syn_prow(syn_prow),
      .syn_cpar_valid(syn_cpar_valid),
      .syn_cpar_group(syn_cpar_group),
      .syn_cpar_upd(syn_cpar_upd),
      .bch_in_valid(bch_in_valid),
      .bch_in_syn(bch_in_syn),
      .bch_in_len(bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail(bch_out_fail),
      .bch_out_nerr(bch_out_nerr),
      .bch_out_deg(bch_out_deg),
      .rvt_undo_valid(rvt_undo_valid),
      .rvt_undo_row(rvt_undo_row),
      .rvt_veto(rvt_veto),
      .itr_pre_valid(itr_pre_valid),
      .itr_pre_pass(itr_pre_pass),
      .itr_pre_group(itr_pre_group),
      .itr_res_valid(itr_res_valid),
      .itr_res_col(itr_res_col),
      .itr_res_pass(itr_res_pass),
      .itr_res_group(itr_res_group),
      .itr_res_fail(itr_res_fail),
      .itr_res_nerr(itr_res_nerr),
      .itr_res_pos(itr_res_pos),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_col(itr_flip_col),
      .itr_flip_first(itr_flip_first),
      .itr_flip_group(itr_flip_group),
      .itr_flip_slot(itr_flip_slot),
      .itr_flip_map(itr_flip_map),
      .itr_blk_start(itr_blk_start),
      .itr_blk_done(itr_blk_done),
      .itr_blk_slot(itr_blk_slot),
      .itr_blk_decoded(itr_blk_decoded),
      .itr_blk_uncorr(itr_blk_uncorr),
      .buf_rd_start(buf_rd_start),
      .buf_rd_slot(buf_rd_slot)
  );

`ifdef ITR_REAL_BCH
  cgf_bch u_bch (
      .clk(clk),
      .rst_n(rst_n),
      .bch_in_valid(bch_in_valid),
      .bch_in_syn(bch_in_syn),
      .bch_in_len(bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail(bch_out_fail),
      .bch_out_nerr(bch_out_nerr),
      .bch_out_deg(bch_out_deg)
  );
`else
  itr_bch_model #(
      .LAT(BCH_LAT)
  ) u_bch (
      .clk(clk),
      .bch_in_valid(bch_in_valid),
      .bch_in_syn(bch_in_syn),
      .bch_in_len(bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail(bch_out_fail),
      .bch_out_nerr(bch_out_nerr),
      .bch_out_deg(bch_out_deg)
  );
`endif

`ifdef ITR_MODEL
  `include "cgf_model_dpi.svh"
`endif

  // C reference model of whole-block decoding, compared when no undo or veto is planned
  chandle model_dec;
  bit model_cmp;
  int model_uncorr, model_flips;

  function automatic void model_run();
`ifdef ITR_MODEL
    int ones, zeros;
    cgf_dpi_dec_clear(model_dec);
    foreach (err_map[k]) cgf_dpi_dec_add_error(model_dec, k / GRID, k % GRID);
    cgf_dpi_dec_run(model_dec, 0, 7, model_uncorr, ones, zeros);
    model_flips = ones + zeros;
`endif
  endfunction

  function automatic int model_mismatch(int boundary);
    int bad = 0;
`ifdef ITR_MODEL
    for (int r = 0; r < ROWS; r++)
    if (dut.u_state.itr_sr_q[SW*r+:SW] !== SW'(cgf_dpi_dec_snap_row(model_dec, boundary, r))) bad++;
    for (int c = 0; c < COLS; c++)
    if (dut.u_state.itr_sc_q[SW*c+:SW] !== SW'(cgf_dpi_dec_snap_col(model_dec, boundary, c))) bad++;
`endif
    return bad;
  endfunction

  // Cycle count, watchdog, error count
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $fatal(1, "FAIL tb_itr: watchdog at cycle %0d", cyc);
    end
  end

  cgf_first_fail #(.NAME("tb_itr")) first_fail (.clk(clk), .failed(errors != 0));

  // Error bitmap E, and E XOR flips as seen from the design and from the reference decode
  bit err_map[int];
  bit resid_rtl[int];
  bit resid_ref[int];
  bit monitor_on = 0;
  logic [1:0] cur_slot;

  function automatic void toggle(ref bit m[int], input int k);
    if (m.exists(k)) m.delete(k);
    else m[k] = 1;
  endfunction

  // Undo and veto plans, keyed by half-pass and column
  int undo_plan[int] [$];
  bit veto_plan[int];

  function automatic int plan_key(int hp, int c);
    return hp * GRID + c;
  endfunction

  // Expected results per half-pass, group and lane
  typedef struct {
    bit fail;
    int nerr;
    int pos[3];
  } lane_res_t;
  lane_res_t exp_res[int];
  int res_seen;

  function automatic void syndromes(ref bit m[int], output logic [SW-1:0] sr[ROWS],
                                    output logic [SW-1:0] sc[COLS]);
    foreach (sr[r]) sr[r] = 0;
    foreach (sc[c]) sc[c] = 0;
    foreach (m[k]) begin
      int r = k / GRID;
      int c = k % GRID;
      sr[r] ^= syn_deg(COLS - 1 - c);
      sc[c] ^= syn_deg(ROWS - 1 - r);
    end
  endfunction

  // One half-pass of plain whole-pass decoding with the planned undos and vetoes
  function automatic void ref_half_pass(int hp);
    logic [SW-1:0] sr[ROWS];
    logic [SW-1:0] sc[COLS];
    bit col = hp[0];
    int n = col ? COLS : ROWS;
    syndromes(resid_ref, sr, sc);
    for (int x = 0; x < GRID; x++) begin
      lane_res_t lr;
      logic [SW-1:0] s;
      bit fail;
      int nerr;
      int deg[3];
      int undo_rows[$];
      lr.fail = 0;
      lr.nerr = 0;
      lr.pos  = '{0, 0, 0};
      if (x < n) begin
        s = col ? sc[x] : sr[x];
        if (col && undo_plan.exists(plan_key(hp, x))) begin
          undo_rows = undo_plan[plan_key(hp, x)];
          for (int i = 0; i < undo_rows.size(); i++) begin
            s ^= syn_deg(ROWS - 1 - undo_rows[i]);
            toggle(resid_ref, key(undo_rows[i], x));
          end
        end
        bch_solve(s, col ? col_len(x) : row_len(x), fail, nerr, deg);
        lr.fail = fail;
        lr.nerr = nerr;
        for (int e = 0; e < nerr; e++) lr.pos[e] = (col ? ROWS - 1 : COLS - 1) - deg[e];
        if (!fail && !veto_plan.exists(plan_key(hp, x))) begin
          for (int e = 0; e < nerr; e++)
          toggle(resid_ref, col ? key(lr.pos[e], x) : key(x, lr.pos[e]));
        end
      end
      exp_res[hp*GRID+x] = lr;
    end
  endfunction

  // Invariant and reference comparison at a half-pass boundary
  function automatic void boundary_check(string where, int boundary);
    logic [SW-1:0] sr[ROWS];
    logic [SW-1:0] sc[COLS];
    int bad = 0;
    if (model_cmp) begin
      bad = model_mismatch(boundary);
      if (bad != 0) fail_msg($sformatf("%s: %0d syndromes differ from the C model", where, bad));
      bad = 0;
    end
    foreach (resid_rtl[k]) if (!resid_ref.exists(k)) bad++;
    foreach (resid_ref[k]) if (!resid_rtl.exists(k)) bad++;
    if (bad != 0)
      fail_msg($sformatf("%s: %0d flip positions differ from the reference decode", where, bad));
    syndromes(resid_rtl, sr, sc);
    bad = 0;
    for (int r = 0; r < ROWS; r++) if (dut.u_state.itr_sr_q[SW*r+:SW] !== sr[r]) bad++;
    for (int c = 0; c < COLS; c++) if (dut.u_state.itr_sc_q[SW*c+:SW] !== sc[c]) bad++;
    if (bad != 0)
      fail_msg($sformatf("%s: %0d syndromes differ from received XOR flips", where, bad));
  endfunction

  function automatic bit any_syndrome(ref bit m[int]);
    logic [SW-1:0] sr[ROWS];
    logic [SW-1:0] sc[COLS];
    syndromes(m, sr, sc);
    foreach (sr[r]) if (sr[r] != 0) return 1;
    foreach (sc[c]) if (sc[c] != 0) return 1;
    return 0;
  endfunction

  // Flip monitor
  int vz_edge_flips = 0;

  always @(negedge clk) begin
    if (rst_n && itr_flip_valid) begin
      if (!monitor_on) fail_msg("flip matrix outside a decode");
      if (itr_flip_slot !== cur_slot) fail_msg("flip matrix with the wrong slot");
      for (int k = 0; k < NSOLV; k++) begin
        logic [GRID-1:0] line;
        int lane, r, c;
        line = itr_flip_map[GRID*k+:GRID];
        if (line != 0) begin
          for (int x = 0; x < GRID; x++) begin
            if (line[x]) begin
              lane = int'(itr_flip_group) * NSOLV + k;
              r = itr_flip_col ? x : lane;
              c = itr_flip_col ? lane : x;
              if (!in_array(r, c)) fail_msg($sformatf("flip outside the array at (%0d,%0d)", r, c));
              else toggle(resid_rtl, key(r, c));
              if (itr_flip_col && r == 1 && c == VZ - 1) vz_edge_flips++;
            end
          end
        end
      end
    end
  end

  // Result stream against the reference decode, and the veto two cycles later
  logic [NSOLV-1:0] veto_d1 = 0;
  logic [NSOLV-1:0] veto_d2 = 0;
  always @(negedge clk) begin
    logic [NSOLV-1:0] veto_now;
    int hp, x;
    lane_res_t lr;
    veto_now = 0;
    if (rst_n && itr_res_valid && monitor_on) begin
      hp = 2 * (int'(itr_res_pass) - 1) + int'(itr_res_col);
      res_seen++;
      for (int k = 0; k < NSOLV; k++) begin
        x = int'(itr_res_group) * NSOLV + k;
        if (!exp_res.exists(hp * GRID + x)) begin
          fail_msg($sformatf("unexpected result hp %0d lane %0d", hp, x));
          continue;
        end
        lr = exp_res[hp*GRID+x];
        if (itr_res_fail[k] !== lr.fail || int'(itr_res_nerr[2*k+:2]) != lr.nerr)
          fail_msg($sformatf(
                   "result hp %0d index %0d: fail %0d nerr %0d, expected %0d %0d",
                   hp,
                   x,
                   itr_res_fail[k],
                   itr_res_nerr[2*k+:2],
                   lr.fail,
                   lr.nerr
                   ));
        for (int e = 0; e < 3; e++)
        if (int'(itr_res_pos[3*RW*k+RW*e+:RW]) != (e < lr.nerr ? lr.pos[e] : 0))
          fail_msg($sformatf(
                   "result hp %0d index %0d: position %0d is %0d, expected %0d",
                   hp,
                   x,
                   e,
                   itr_res_pos[3*RW*k+RW*e+:RW],
                   lr.pos[e]
                   ));
        if (veto_plan.exists(plan_key(hp, x))) veto_now[k] = 1;
      end
    end
    // Two cycles from the result to the veto
    veto_d1  <= veto_now;
    veto_d2  <= veto_d1;
    rvt_veto <= veto_d2;
  end

  // Block events
  int start_seen, done_seen, done_cycle;
  logic [1:0] done_slot;
  bit done_decoded, done_uncorr;
  always @(negedge clk) begin
    if (rst_n && itr_blk_start) start_seen++;
    if (rst_n && itr_blk_done) begin
      done_seen++;
      done_cycle   = cyc;
      done_slot    = itr_blk_slot;
      done_decoded = itr_blk_decoded;
      done_uncorr  = itr_blk_uncorr;
    end
  end

  // Handoff bus contents
  logic [SW-1:0] hand_sr [ROWS];
  logic [SW-1:0] hand_scp[COLS];
  logic [SW-1:0] hand_upd[COLS];

  function automatic void prepare_handoff();
    foreach (hand_sr[r]) hand_sr[r] = 0;
    foreach (hand_scp[c]) begin
      hand_scp[c] = 0;
      hand_upd[c] = 0;
    end
    foreach (err_map[k]) begin
      int r = k / GRID;
      int c = k % GRID;
      hand_sr[r] ^= syn_deg(COLS - 1 - c);
      if (r < INFO_ROWS) hand_scp[c] ^= syn_deg(INFO_ROWS - 1 - r);
      else hand_upd[c] ^= syn_deg(ROWS - 1 - r);
    end
  endfunction

  function automatic logic [SW-1:0] junk();
    return SW'($urandom);
  endfunction

  task automatic scramble_buses();
    for (int c = 0; c < COLS; c++) syn_col[SW*c+:SW] = junk();
    for (int r = 0; r < INFO_ROWS; r++) syn_row[SW*r+:SW] = junk();
    for (int p = 0; p < PAR; p++) syn_prow[SW*p+:SW] = junk();
    syn_cpar_upd   = {CPAR_COLS{junk()}};
    syn_cpar_group = GW'($urandom);
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Block options
  typedef struct {
    string name;
    bit ok_a, ok_b, ok_c;
    int cut_after_b;  // cut by buf_rd_start this many cycles after hand_b, or -1
    int cut_after_c;  // same, counted from hand_c
    bit cut_at_c;  // buf_rd_start in the cycle of hand_c, which is then rejected
    int reset_after_c;  // datapath reset this many cycles after hand_c, or -1
    int outcome;  // 0 compare only, 1 must end clean, 2 must end flagged
  } blk_opt_t;

  function automatic blk_opt_t opt(string name, int outcome = 0);
    blk_opt_t o;
    o.name = name;
    o.ok_a = 1;
    o.ok_b = 1;
    o.ok_c = 1;
    o.cut_after_b = -1;
    o.cut_after_c = -1;
    o.cut_at_c = 0;
    o.reset_after_c = -1;
    o.outcome = outcome;
    return o;
  endfunction

  int slot_count = 0;
  int models_compared = 0;

  task automatic run_block(blk_opt_t o);
    int b_cycle, c_cycle, starts0, dones0;
    bit decoded = o.ok_a && o.ok_b && o.ok_c;
    bit cut = 0;
    int undo_rows[$];
    int err0 = errors;
    logic [1:0] slot = 2'(slot_count % 3);
    slot_count++;

    prepare_handoff();
`ifdef ITR_MODEL
    model_cmp = decoded && undo_plan.size() == 0 && veto_plan.size() == 0;
    if (model_cmp) model_run();
`endif
    resid_rtl = err_map;
    resid_ref = err_map;
    exp_res.delete();
    res_seen = 0;
    cur_slot = slot;
    starts0  = start_seen;
    dones0   = done_seen;
    if (o.ok_a && o.ok_b) ref_half_pass(0);
    monitor_on = 1;

    // Handoff A: info columns and rows below 887
    scramble_buses();
    for (int c = 0; c < INFO_COLS; c++) syn_col[SW*c+:SW] = hand_scp[c];
    for (int r = 0; r < HAND_A_ROWS; r++) syn_row[SW*r+:SW] = hand_sr[r];
    syn_hand_slot = slot;
    syn_hand_ok = o.ok_a;
    syn_hand_a = 1;
    tick();
    syn_hand_a = 0;
    scramble_buses();
    tick(7);

    // Handoff B: row parity columns and the rest of the info rows
    for (int c = INFO_COLS; c < COLS; c++) syn_col[SW*c+:SW] = hand_scp[c];
    for (int r = HAND_A_ROWS; r < INFO_ROWS; r++) syn_row[SW*r+:SW] = hand_sr[r];
    syn_hand_ok = o.ok_a && o.ok_b;
    syn_hand_b = 1;
    b_cycle = cyc;
    tick();
    syn_hand_b = 0;
    scramble_buses();

    // Column parity updates, one group every other cycle
    for (int g = 0; g < CPAR_GROUPS; g++) begin
      tick();
      if (o.cut_after_b >= 0 && cyc - b_cycle >= o.cut_after_b && !cut) begin
        buf_rd_start = 1;
        buf_rd_slot = slot;
        cut = 1;
        tick();
        buf_rd_start = 0;
        if (itr_blk_done !== 1 || itr_blk_slot !== slot || !itr_blk_decoded || !itr_blk_uncorr)
          fail_msg($sformatf("%s: cut did not report done with decoded and uncorr", o.name));
      end
      syn_cpar_valid = 1;
      syn_cpar_group = GW'(g);
      for (int k = 0; k < CPAR_COLS; k++)
      syn_cpar_upd[SW*k+:SW] = (CPAR_COLS * g + k < COLS) ? hand_upd[CPAR_COLS*g+k] : '0;
      tick();
      syn_cpar_valid = 0;
      scramble_buses();
    end
    tick(40);

    if (cut) begin
      // Readout started before the last input word: the handoff C never comes
      tick(30);
      monitor_on = 0;
      if (done_seen != dones0 + 1)
        fail_msg($sformatf("%s: %0d done reports", o.name, done_seen - dones0));
      $display("  %-28s cut in row pass 1, %0d errors", o.name, errors - err0);
      return;
    end

    // Handoff C: column parity rows
    for (int p = 0; p < PAR; p++) syn_prow[SW*p+:SW] = hand_sr[INFO_ROWS+p];
    syn_hand_ok = decoded;
    syn_hand_c = 1;
    c_cycle = cyc;
    if (o.cut_at_c) begin
      buf_rd_start = 1;
      buf_rd_slot  = slot;
    end
    tick();
    syn_hand_c = 0;
    buf_rd_start = 0;
    scramble_buses();

    // The cut is reported first and the rejected block one cycle later
    if (o.cut_at_c) begin
      if (itr_blk_done !== 1 || itr_blk_slot !== slot || !itr_blk_decoded || !itr_blk_uncorr)
        fail_msg($sformatf("%s: cut did not report done with decoded and uncorr", o.name));
      tick();
      if (itr_blk_done !== 1 || itr_blk_slot !== slot || itr_blk_decoded !== 0)
        fail_msg($sformatf("%s: rejected block not reported one cycle after the cut", o.name));
      tick(DECODE_CYCLES);
      if (done_seen != dones0 + 2 || start_seen != starts0)
        fail_msg($sformatf(
                 "%s: start/done count %0d/%0d", o.name, start_seen - starts0, done_seen - dones0));
      monitor_on = 0;
      $display("  %-28s cut at hand_c, %0d errors", o.name, errors - err0);
      return;
    end

    if (!decoded) begin
      if (itr_blk_done !== 1 || itr_blk_decoded !== 0 || itr_blk_slot !== slot)
        fail_msg($sformatf("%s: not-ok block did not report done without decode", o.name));
      tick(DECODE_CYCLES + 40);
      if (done_seen != dones0 + 1 || start_seen != starts0)
        fail_msg($sformatf(
                 "%s: start/done count %0d/%0d", o.name, start_seen - starts0, done_seen - dones0));
      // A block dropped at handoff C has row pass 1 in its bitmap, which the buffer ignores
      if (!(o.ok_a && o.ok_b) && resid_rtl.size() != err_map.size())
        fail_msg($sformatf("%s: flips sent for a block that never started", o.name));
      monitor_on = 0;
      $display("  %-28s not decoded, %0d errors", o.name, errors - err0);
      return;
    end

    if (itr_blk_start !== 1 || itr_blk_slot !== slot)
      fail_msg($sformatf("%s: no itr_blk_start", o.name));

    // Half-pass boundaries, with the undo plan driven in the issue cycles of column passes
    for (int t = 1; t < DECODE_CYCLES; t++) begin
      int rel = t - TAIL_CYCLES;
      rvt_undo_valid = 0;
      rvt_undo_row   = 0;
      if (o.reset_after_c == t) begin
        rst_n = 0;
        monitor_on = 0;
        tick(3);
        rst_n = 1;
        tick();
        if (done_seen != dones0) fail_msg($sformatf("%s: done reported across a reset", o.name));
        $display("  %-28s reset in half-pass %0d, %0d errors", o.name, rel / HP_CYCLES + 1,
                 errors - err0);
        return;
      end
      if (o.cut_after_c == t) begin
        buf_rd_start = 1;
        buf_rd_slot  = slot;
        tick();
        buf_rd_start = 0;
        if (itr_blk_done !== 1 || itr_blk_slot !== slot || !itr_blk_decoded || !itr_blk_uncorr)
          fail_msg($sformatf("%s: cut did not report done with decoded and uncorr", o.name));
        tick(30);
        monitor_on = 0;
        $display("  %-28s cut in half-pass %0d, %0d errors", o.name, rel / HP_CYCLES + 1,
                 errors - err0);
        return;
      end
      if (rel >= 0 && rel % HP_CYCLES == 0) begin
        int hp = rel / HP_CYCLES + 1;
        boundary_check($sformatf("%s before half-pass %0d", o.name, hp), hp);
        ref_half_pass(hp);
      end
      if (rel >= 0 && rel % HP_CYCLES < GROUPS) begin
        int hp = rel / HP_CYCLES + 1;
        int g = rel % HP_CYCLES;
        if (hp[0]) begin
          for (int k = 0; k < NSOLV; k++) begin
            int x = g * NSOLV + k;
            if (undo_plan.exists(plan_key(hp, x))) begin
              undo_rows = undo_plan[plan_key(hp, x)];
              for (int i = 0; i < undo_rows.size(); i++) begin
                rvt_undo_valid[3*k+i] = 1;
                rvt_undo_row[3*RW*k+RW*i+:RW] = RW'(undo_rows[i]);
              end
            end
          end
        end
      end
      tick();
      if (t + 1 < DECODE_CYCLES && itr_blk_done === 1)
        fail_msg($sformatf("%s: early done at +%0d", o.name, t));
    end
    rvt_undo_valid = 0;

    // Done exactly DECODE_CYCLES after the handoff C strobe
    if (itr_blk_done !== 1 || cyc - c_cycle != DECODE_CYCLES)
      fail_msg($sformatf("%s: done not at hand_c + %0d", o.name, DECODE_CYCLES));
    boundary_check($sformatf("%s after column pass 7", o.name), HALF_PASSES);
    if (model_cmp) begin
      int flips = 0;
      int bad = 0;
      bit both[int];
      foreach (err_map[k]) both[k] = 1;
      foreach (resid_rtl[k]) both[k] = 1;
      foreach (both[k]) begin
        bit flipped = err_map.exists(k) != resid_rtl.exists(k);
        flips += flipped;
`ifdef ITR_MODEL
        if (int'(flipped) != cgf_dpi_dec_flip(model_dec, k / GRID, k % GRID)) bad++;
`endif
      end
      if (flips != model_flips || bad != 0 || itr_blk_uncorr !== model_uncorr[0])
        fail_msg($sformatf(
                 "%s: %0d flips and uncorr %0d, C model %0d and %0d, %0d positions differ",
                 o.name,
                 flips,
                 itr_blk_uncorr,
                 model_flips,
                 model_uncorr,
                 bad
                 ));
      models_compared++;
    end
    begin
      bit flagged = any_syndrome(resid_rtl);
      if (!itr_blk_decoded || itr_blk_uncorr !== flagged || itr_blk_slot !== slot)
        fail_msg($sformatf(
                 "%s: done decoded %0d uncorr %0d, expected 1 %0d",
                 o.name,
                 itr_blk_decoded,
                 itr_blk_uncorr,
                 flagged
                 ));
      if (o.outcome == 1 && (resid_rtl.size() != 0 || flagged))
        fail_msg($sformatf(
                 "%s: %0d residual errors on a correctable pattern", o.name, resid_rtl.size()));
      if (o.outcome == 2 && !flagged) fail_msg($sformatf("%s: pattern not flagged", o.name));
      if (res_seen != HALF_PASSES * GROUPS)
        fail_msg($sformatf(
                 "%s: %0d result groups, expected %0d", o.name, res_seen, HALF_PASSES * GROUPS));
      tick(20);
      monitor_on = 0;
      $display("  %-28s %5d errors in, %4d left, uncorr %0d, %0d check errors", o.name,
               err_map.size(), resid_rtl.size(), flagged, errors - err0);
    end
  endtask

  // Error patterns
  function automatic void add_err(int r, int c);
    if (in_array(r, c)) err_map[key(r, c)] = 1;
  endfunction

  function automatic void random_errors(int n, int row_cap);
    int per_row[ROWS];
    int placed = 0;
    foreach (per_row[r]) per_row[r] = 0;
    while (placed < n) begin
      int r = $urandom_range(ROWS - 1);
      int c = $urandom_range(COLS - 1);
      if (!in_array(r, c) || err_map.exists(key(r, c))) continue;
      if (row_cap > 0 && per_row[r] >= row_cap) continue;
      err_map[key(r, c)] = 1;
      per_row[r]++;
      placed++;
    end
  endfunction

  // A block of n random errors and nothing else, at most row_cap in a row unless row_cap is 0
  task automatic run_random(int n, int row_cap, blk_opt_t o);
    err_map.delete();
    random_errors(n, row_cap);
    run_block(o);
  endtask

  // Rows with five errors in columns that hold no other error
  function automatic void heavy_rows(int rows, int per_row, int first = 40, int step = 61);
    bit used_col[int];
    for (int i = 0; i < rows; i++) begin
      int r = first + step * i;
      for (int j = 0; j < per_row; j++) begin
        int c;
        do c = $urandom_range(VZ, COLS - 1); while (used_col.exists(c));
        used_col[c] = 1;
        add_err(r, c);
      end
    end
  endfunction

  int  error_counts[5] = '{1000, 2500, 4000, 5000, 6000};
  int  small_counts[6] = '{4, 10, 20, 40, 70, 100};
  real model_bers  [4] = '{1.0e-3, 3.0e-3, 4.0e-3, 5.0e-3};

  // A 4x4 pattern on which every row and every column solver fails, so nothing can ever flip
  function automatic void dead_pattern(int row_step = 250, int col_step = 210, int spread = 200);
    int rows[4], cols[4];
    bit dead;
    do begin
      logic [SW-1:0] s;
      bit fail;
      int nerr;
      int deg[3];
      dead = 1;
      foreach (rows[i]) rows[i] = 1 + row_step * i + $urandom_range(spread);
      foreach (cols[j]) cols[j] = VZ + col_step * j + $urandom_range(spread);
      foreach (rows[i]) begin
        s = 0;
        foreach (cols[j]) s ^= syn_deg(COLS - 1 - cols[j]);
        bch_solve(s, row_len(rows[i]), fail, nerr, deg);
        dead &= fail;
      end
      foreach (cols[j]) begin
        s = 0;
        foreach (rows[i]) s ^= syn_deg(ROWS - 1 - rows[i]);
        bch_solve(s, col_len(cols[j]), fail, nerr, deg);
        dead &= fail;
      end
    end while (!dead);
    foreach (rows[i]) foreach (cols[j]) add_err(rows[i], cols[j]);
  endfunction

  // Row 1 with (1, VZ-1) and three other errors on which its decode fails, each column holding only
  // its own error, so the columns correct them. Column VZ-1 then flips row 1 at degree ROWS-2, the top
  // degree of a column under a virtual zero.
  function automatic void vz_edge_pattern();
    int cols[4];
    logic [SW-1:0] s;
    bit fail;
    int nerr;
    int deg[3];
    cols[0] = VZ - 1;
    do begin
      s = syn_deg(COLS - 1 - cols[0]);
      for (int j = 1; j < 4; j++) begin
        cols[j] = VZ + 250 * (j - 1) + $urandom_range(249);
        s ^= syn_deg(COLS - 1 - cols[j]);
      end
      bch_solve(s, row_len(1), fail, nerr, deg);
    end while (!fail);
    err_map.delete();
    foreach (cols[j]) add_err(1, cols[j]);
  endfunction

  // Undos and vetoes at random in column passes, up to three undo rows per column
  function automatic void random_plans(int columns, int vetoes);
    for (int i = 0; i < columns; i++) begin
      int hp = 2 * $urandom_range(6) + 1;
      int c = $urandom_range(COLS - 1);
      int n = $urandom_range(1, 3);
      if (undo_plan.exists(plan_key(hp, c))) continue;
      for (int e = 0; e < n; e++) undo_plan[plan_key(hp, c)].push_back($urandom_range(ROWS - 1));
    end
    for (int i = 0; i < vetoes; i++)
    veto_plan[plan_key(2*$urandom_range(6)+1, $urandom_range(COLS-1))] = 1;
  endfunction

  initial begin
    blk_opt_t o;
    gf_init();
`ifdef ITR_MODEL
    model_dec = cgf_dpi_dec_new();
`endif
    syn_col = 0;
    syn_row = 0;
    syn_prow = 0;
    syn_cpar_upd = 0;
    void'($urandom(32'h17c0ffee));
    tick(5);
    rst_n = 1;
    tick(10);

`ifdef CGF_SMALL
    // Reduced build: one info row and column, so the patterns are placed anywhere in the array
    err_map.delete();
    run_block(opt("clean block", 1));

    run_random(30, 3, opt("at most 3 per row", 1));

    err_map.delete();
    heavy_rows(3, 5, 2, 5);
    random_errors(6, 2);
    run_block(opt("5-error rows"));

    err_map.delete();
    dead_pattern(4, 4, 2);
    run_block(opt("4x4 dead pattern", 2));

    err_map.delete();
    for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) add_err(9 + 2 * i, 2 + 4 * j);
    add_err(0, 0);
    add_err(0, COLS - 1);
    add_err(ROWS - 1, COLS - 1);
    add_err(ROWS - 1, 0);
    run_block(opt("parity corners", 1));

    o = opt("cut before hand_c");
    o.cut_after_b = 4;
    run_random(40, 0, o);
    err_map.delete();
    run_block(opt("clean after cut", 1));
    run_random(30, 3, opt("correctable after cut", 1));

    o = opt("not ok at hand_c");
    o.ok_c = 0;
    run_random(20, 3, o);
    o = opt("not ok at hand_b");
    o.ok_b = 0;
    run_random(20, 3, o);
    run_random(20, 3, opt("correctable after not ok", 1));

    o = opt("cut in column pass 3");
    o.cut_after_c = TAIL_CYCLES + 4 * HP_CYCLES + 2;
    run_random(60, 0, o);
    o = opt("reset in row pass 2");
    o.reset_after_c = TAIL_CYCLES + HP_CYCLES + 3;
    run_random(60, 0, o);
    run_random(30, 3, opt("correctable after reset", 1));

    o = opt("cut at hand_c");
    o.cut_at_c = 1;
    run_random(30, 3, o);
    run_random(30, 3, opt("correctable after cut at C", 1));

    err_map.delete();
    heavy_rows(2, 4, 3, 7);
    random_errors(10, 3);
    for (int k = 0; k < NSOLV; k++)
    for (int i = 0; i < 3; i++) undo_plan[plan_key(1, NSOLV+k)].push_back(1 + 5 * i + k);
    for (int k = 0; k < NSOLV; k += 2) undo_plan[plan_key(3, 2*NSOLV+k)].push_back(8 + k);
    foreach (err_map[e]) if (e / GRID == 3) veto_plan[plan_key(1, e%GRID)] = 1;
    for (int c = 0; c < COLS; c += 3) veto_plan[plan_key(13, c)] = 1;
    undo_plan[plan_key(13, 7)].push_back(12);
    run_block(opt("undo and veto"));
    undo_plan.delete();
    veto_plan.delete();

    // Random blocks, a quarter of them with random undos and vetoes
    for (int b = 0; b < 120; b++) begin
      err_map.delete();
      random_errors(small_counts[b%6], 0);
      if (b % 4 == 3) random_plans(12, 6);
      run_block(opt($sformatf("random %0d errors", small_counts[b%6])));
      undo_plan.delete();
      veto_plan.delete();
    end
`else
    err_map.delete();
    run_block(opt("clean block", 1));

    run_random(600, 3, opt("at most 3 per row", 1));

    err_map.delete();
    heavy_rows(12, 5);
    random_errors(200, 2);
    run_block(opt("5-error rows", 1));

    err_map.delete();
    dead_pattern();
    run_block(opt("4x4 dead pattern", 2));

    // Every row and column of this one miscorrects into a weight-49 codeword, which is not flagged
    err_map.delete();
    for (int i = 0; i < 4; i++) for (int j = 0; j < 4; j++) add_err(100 + 200 * i, 200 + 200 * j);
    run_block(opt("4x4 that miscorrects"));

    err_map.delete();
    for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) add_err(1000 + 5 * i, 5 + 7 * j);
    add_err(0, VZ);
    add_err(0, COLS - 1);
    add_err(ROWS - 1, COLS - 1);
    add_err(ROWS - 1, 0);
    run_block(opt("parity corners", 1));

    // Abandoned in row pass 1, then a clean and a correctable block
    o = opt("cut in row pass 1");
    o.cut_after_b = 30;
    run_random(1500, 0, o);
    err_map.delete();
    run_block(opt("clean after cut", 1));
    run_random(400, 3, opt("correctable after cut", 1));

    // Not ok at handoff C, after row pass 1 ran, and at handoff B
    o = opt("not ok at hand_c");
    o.ok_c = 0;
    run_random(300, 3, o);
    o = opt("not ok at hand_b");
    o.ok_b = 0;
    run_random(300, 3, o);
    run_random(300, 3, opt("correctable after not ok", 1));

    // Cut in a column pass, and reset in a row pass
    o = opt("cut in column pass 3");
    o.cut_after_c = TAIL_CYCLES + 4 * HP_CYCLES + 30;
    run_random(2500, 0, o);
    o = opt("reset in row pass 2");
    o.reset_after_c = TAIL_CYCLES + HP_CYCLES + 50;
    run_random(2500, 0, o);
    run_random(500, 3, opt("correctable after reset", 1));

    // Readout start of the block in the cycle of its handoff C, so C is rejected by the cut
    o = opt("cut at hand_c");
    o.cut_at_c = 1;
    run_random(400, 3, o);
    run_random(400, 3, opt("correctable after cut at C", 1));

    // A column flip at row 1 of column 153, under the last virtual zero, decoded as in the C model
    vz_edge_pattern();
    vz_edge_flips = 0;
    run_block(opt("row 1 under the last zero", 1));
    if (vz_edge_flips != 1)
      fail_msg($sformatf("%0d column flips at (1,%0d), expected 1", vz_edge_flips, VZ - 1));
`ifdef ITR_MODEL
    if (cgf_dpi_dec_flip(model_dec, 1, VZ - 1) != 1)
      fail_msg($sformatf("C model does not flip (1,%0d)", VZ - 1));
`endif

    // Random blocks at a few error counts
    foreach (error_counts[i]) begin
      run_random(error_counts[i], 0, opt($sformatf("random %0d errors", error_counts[i])));
    end

    // Undos and vetoes: a full group of 3 undos per column, mixed undos, vetoes in passes 1 and 7
    err_map.delete();
    heavy_rows(8, 4);
    random_errors(300, 3);
    for (int k = 0; k < NSOLV; k++)
    for (int i = 0; i < 3; i++) undo_plan[plan_key(1, 5*NSOLV+k)].push_back(1 + 300 * i + 7 * k);
    for (int k = 0; k < NSOLV; k += 2) undo_plan[plan_key(3, 10*NSOLV+k)].push_back(500 + k);
    foreach (err_map[e]) if (e / GRID == 40) veto_plan[plan_key(1, e%GRID)] = 1;
    for (int c = 0; c < COLS; c += 37) veto_plan[plan_key(13, c)] = 1;
    undo_plan[plan_key(13, 700)].push_back(12);
    run_block(opt("undo and veto"));
    undo_plan.delete();
    veto_plan.delete();

`ifdef ITR_MODEL
    // Seeded blocks of the C model's own channel at a few BERs
    foreach (model_bers[i]) begin
      for (int b = 0; b < 2; b++) begin
        int n;
        n = cgf_dpi_pattern(64'd1, b, model_bers[i]);
        err_map.delete();
        for (int e = 0; e < n; e++) begin
          int r, c;
          cgf_dpi_pattern_get(e, r, c);
          err_map[key(r, c)] = 1;
        end
        run_block(opt($sformatf("model BER %0.1e block %0d", model_bers[i], b)));
      end
    end
`endif

    run_random(300, 3, opt("correctable after undo", 1));
`endif

    tick(20);
    if (errors == 0) begin
      $display("PASS tb_itr: %0d blocks, %0d compared with the C model, %0d cycles", slot_count,
               models_compared, cyc);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_itr: %0d errors", errors);
    end
  end

endmodule
