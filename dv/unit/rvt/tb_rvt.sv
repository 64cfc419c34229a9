// Unit testbench of cgf_rvt, run with cgf_itr and its solvers against the C model with reverting on
module tb_rvt;
  import itr_tb_pkg::*;

  localparam int BCH_LAT = 8;
  localparam int TAIL_CYCLES = 40;
  localparam int HP_CYCLES = 88;
  localparam int HALF_PASSES = 14;
  localparam int PASSES = HALF_PASSES / 2;
  localparam int DECODE_CYCLES = TAIL_CYCLES + (HALF_PASSES - 1) * HP_CYCLES;
  localparam int WATCHDOG = 400000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  // Scheduler ports
  logic syn_hand_a = 0, syn_hand_b = 0, syn_hand_c = 0, syn_hand_ok = 0;
  logic [1:0] syn_hand_slot = 0;
  logic [COLS*30-1:0] syn_col;
  logic [INFO_ROWS*30-1:0] syn_row;
  logic [PAR*30-1:0] syn_prow;
  logic syn_cpar_valid = 0;
  logic [5:0] syn_cpar_group = 0;
  logic [CPAR_COLS*30-1:0] syn_cpar_upd;
  logic bch_in_valid;
  logic [16*30-1:0] bch_in_syn;
  logic [16*10-1:0] bch_in_len;
  logic bch_out_valid;
  logic [15:0] bch_out_fail;
  logic [31:0] bch_out_nerr;
  logic [479:0] bch_out_deg;
  logic [47:0] rvt_undo_valid;
  logic [479:0] rvt_undo_row;
  logic [15:0] rvt_veto;
  logic itr_pre_valid;
  logic [2:0] itr_pre_pass;
  logic [5:0] itr_pre_group;
  logic itr_res_valid, itr_res_col;
  logic [  2:0] itr_res_pass;
  logic [  5:0] itr_res_group;
  logic [ 15:0] itr_res_fail;
  logic [ 31:0] itr_res_nerr;
  logic [479:0] itr_res_pos;
  logic itr_flip_valid, itr_flip_col, itr_flip_first;
  logic [5:0] itr_flip_group;
  logic [1:0] itr_flip_slot;
  logic [16*1024-1:0] itr_flip_map;
  logic [16*1024-1:0] rvt_flip_map;
  logic itr_blk_start, itr_blk_done, itr_blk_decoded, itr_blk_uncorr;
  logic [1:0] itr_blk_slot;
  logic buf_rd_start = 0;
  logic [1:0] buf_rd_slot = 0;
  logic sts_flip_oob;
  logic rvt_blk_dead;

  // Bits XORed into the flip matrix on its way to cgf_rvt, for the bounds test
  logic [16*1024-1:0] inject_map = '0;
  wire [16*1024-1:0] rvt_in_map = itr_flip_map ^ (itr_flip_valid ? inject_map : '0);

  cgf_itr u_itr (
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

  cgf_rvt dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .itr_flip_group(itr_flip_group),
      .itr_flip_map(rvt_in_map),
      .itr_blk_done(itr_blk_done),
      .rvt_undo_valid(rvt_undo_valid),
      .rvt_undo_row(rvt_undo_row),
      .rvt_veto(rvt_veto),
      .rvt_flip_map(rvt_flip_map),
      .rvt_blk_dead(rvt_blk_dead),
      .sts_flip_oob(sts_flip_oob)
  );

`ifdef RVT_REAL_BCH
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

  `include "cgf_model_dpi.svh"

  // Cycle count, watchdog, errors
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "FAIL tb_rvt: watchdog at cycle %0d", cyc);
  end

  cgf_first_fail #(.NAME("tb_rvt")) first_fail (.clk(clk), .failed(errors != 0));

  // Error pattern, and the flips that reach the bitmap side
  bit err_map[int];
  bit flips[int];
  bit monitor_on = 0;

  chandle model_dec;
  int model_uncorr, model_ones, model_zeros;

  // Column-pass groups whose flip matrix holds 96 set bits
  int full_seen = 0;

  always @(negedge clk) begin
    if (rst_n && itr_flip_valid && monitor_on) begin
      if (itr_flip_col && $countones(itr_flip_map) == 3 * 2 * NSOLV) full_seen++;
      for (int k = 0; k < NSOLV; k++) begin
        logic [1023:0] line;
        line = rvt_flip_map[1024*k+:1024];
        if (line == 0) continue;
        for (int x = 0; x < GRID; x++) begin
          int lane, r, c;
          if (!line[x]) continue;
          lane = int'(itr_flip_group) * NSOLV + k;
          r = itr_flip_col ? x : lane;
          c = itr_flip_col ? lane : x;
          if (!in_array(r, c)) fail_msg($sformatf("flip outside the array at (%0d,%0d)", r, c));
          else if (flips.exists(key(r, c))) flips.delete(key(r, c));
          else flips[key(r, c)] = 1;
        end
      end
    end
  end

  // Undos in the issue cycles of column passes, keyed by pass and column
  int undo_seen[int][$];
  int undo_total = 0;
  int undo_lane_max = 0;
  int undo_stray = 0;
  logic [3:1] kill_d = '0;
  always @(negedge clk) begin
    kill_d <= {kill_d[2:1], u_itr.itr_kill};
    if (rst_n && monitor_on && |rvt_undo_valid) begin
      if (u_itr.itr_iss_s0 && u_itr.itr_hp_q[0]) begin
        int pass;
        pass = int'(u_itr.itr_hp_q[3:1]) + 1;
        for (int k = 0; k < NSOLV; k++) begin
          int c, n;
          c = int'(u_itr.itr_grp_s0) * NSOLV + k;
          n = 0;
          for (int e = 0; e < 3; e++) begin
            if (rvt_undo_valid[3*k+e]) begin
              undo_seen[pass*GRID+c].push_back(int'(rvt_undo_row[30*k+10*e+:10]));
              undo_total++;
              n++;
            end
          end
          if (n > undo_lane_max) undo_lane_max = n;
        end
      end else if (kill_d == 0) begin
        // Undos prepared for a group that a cut dropped are ignored by the scheduler
        undo_stray++;
      end
    end
  end

  // Vetoes two cycles after the result, keyed by pass and column
  bit veto_seen[int];
  int veto_total = 0;
  logic [5:0] res_grp_d1, res_grp_d2;
  logic [2:0] res_pass_d1, res_pass_d2;
  always @(negedge clk) begin
    if (rst_n && monitor_on && |rvt_veto) begin
      for (int k = 0; k < NSOLV; k++) begin
        if (rvt_veto[k]) begin
          veto_seen[int'(res_pass_d2)*GRID+int'(res_grp_d2)*NSOLV+k] = 1;
          veto_total++;
        end
      end
    end
    res_grp_d2  <= res_grp_d1;
    res_grp_d1  <= itr_res_group;
    res_pass_d2 <= res_pass_d1;
    res_pass_d1 <= itr_res_pass;
  end

  // Same-cycle read and write of the record store
  int store_both = 0;
  always @(negedge clk) begin
    if (rst_n && dut.rvt_rec_re_u0 && dut.rvt_rec_we_r1) store_both++;
  end

  // Reverting state against the model at the half-pass boundaries
  function automatic void check_row_state(string where, int pass);
    int bad_mark = 0;
    int bad_clean = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (int'(dut.rvt_mark_q[r]) != cgf_dpi_dec_mark(model_dec, pass, r)) bad_mark++;
      if (int'(dut.rvt_clean_q[r]) != cgf_dpi_dec_clean(model_dec, pass, r)) bad_clean++;
    end
    if (bad_mark != 0) fail_msg($sformatf("%s: %0d marks differ from the model", where, bad_mark));
    if (bad_clean != 0)
      fail_msg($sformatf("%s: %0d clean rows differ from the model", where, bad_clean));
  endfunction

  function automatic int check_records(string where, int pass);
    int bad = 0;
    int count = 0;
    for (int c = 0; c < COLS; c++) begin
      int rtl[$];
      int ref_rows[$];
      for (int e = 0; e < 3; e++) begin
        int m;
        m = cgf_dpi_dec_rec(model_dec, pass, c, e);
        if (m >= 0) ref_rows.push_back(m);
      end
      // The last column pass writes no records
      if (pass < PASSES) begin
        logic [527:0] word;
        word = dut.u_records.mem[{1'(pass%2), 6'(c/NSOLV)}];
        for (int e = 0; e < 3; e++) begin
          logic [10:0] entry;
          entry = word[11*(3*(c%NSOLV)+e)+:11];
          if (entry[10]) rtl.push_back(int'(entry[9:0]));
        end
      end
      count += rtl.size();
      rtl.sort();
      ref_rows.sort();
      if (rtl != ref_rows) bad++;
    end
    if (bad != 0)
      fail_msg($sformatf("%s: records of %0d columns differ from the model", where, bad));
    return count;
  endfunction

  function automatic void check_undos(string where, int pass);
    int bad = 0;
    for (int c = 0; c < COLS; c++) begin
      int rtl[$];
      int ref_rows[$];
      if (undo_seen.exists(pass * GRID + c)) rtl = undo_seen[pass*GRID+c];
      for (int e = 0; e < 3; e++) begin
        int m;
        m = cgf_dpi_dec_undo(model_dec, pass, c, e);
        if (m >= 0) ref_rows.push_back(m);
      end
      rtl.sort();
      ref_rows.sort();
      if (rtl != ref_rows) bad++;
    end
    if (bad != 0) fail_msg($sformatf("%s: undos of %0d columns differ from the model", where, bad));
  endfunction

  function automatic void check_vetoes(string where, int pass);
    int bad = 0;
    for (int c = 0; c < COLS; c++)
    if (int'(veto_seen.exists(pass * GRID + c)) != cgf_dpi_dec_vetoed(model_dec, pass, c)) bad++;
    if (bad != 0) fail_msg($sformatf("%s: %0d vetoed columns differ from the model", where, bad));
  endfunction

  function automatic void check_zero(string where);
    int bad = 0;
    for (int r = 0; r < ROWS; r++)
    if (int'(dut.rvt_zero_q[r]) != cgf_dpi_dec_load_zero(model_dec, r)) bad++;
    if (bad != 0)
      fail_msg($sformatf("%s: %0d rows zero at load differ from the model", where, bad));
  endfunction

  // Dead-pattern flag against the model's finds in half-passes 1 to the boundary's
  function automatic int model_dead(int half_passes);
    int n = 0;
    for (int hp = 1; hp <= half_passes; hp++) n += cgf_dpi_dec_dead(model_dec, hp);
    return n;
  endfunction

  function automatic void check_dead(string where, int half_passes);
    if (rvt_blk_dead !== (model_dead(half_passes) != 0))
      fail_msg($sformatf("%s: dead-pattern flag %0d, model found %0d", where, rvt_blk_dead,
                         model_dead(half_passes)));
  endfunction

  // Groups of the model's decode in which every lane undoes three rows and then flips three others.
  // The new flips are decoded from the column syndrome before the pass with the undos folded in.
  function automatic int model_full_groups();
    int groups = 0;
    for (int pass = 2; pass <= PASSES; pass++) begin
      for (int g = 0; g < COLS / NSOLV; g++) begin
        bit full = 1;
        for (int k = 0; k < NSOLV && full; k++) begin
          int c = g * NSOLV + k;
          int undone[3];
          int syn, nerr, fail;
          int deg[3];
          syn = cgf_dpi_dec_snap_col(model_dec, 2 * pass - 1, c);
          for (int e = 0; e < 3; e++) begin
            undone[e] = cgf_dpi_dec_undo(model_dec, pass, c, e);
            if (undone[e] < 0) full = 0;
            else syn ^= cgf_dpi_syn_of_degree(ROWS - 1 - undone[e]);
          end
          if (!full || syn == 0 || cgf_dpi_dec_snap_col(model_dec, 2 * pass, c) != 0) full = 0;
          else begin
            fail = cgf_dpi_bch_decode(syn, cgf_dpi_col_len(c), nerr, deg[0], deg[1], deg[2]);
            if (fail != 0 || nerr != 3) full = 0;
            for (int e = 0; e < 3 && full; e++)
            if (ROWS - 1 - deg[e] inside {undone[0], undone[1], undone[2]}) full = 0;
          end
        end
        groups += full;
      end
    end
    return groups;
  endfunction

  function automatic void check_syndromes(string where, int boundary);
    int bad = 0;
    for (int r = 0; r < ROWS; r++)
    if (u_itr.u_state.itr_sr_q[30*r+:30] !== 30'(cgf_dpi_dec_snap_row(model_dec, boundary, r)))
      bad++;
    for (int c = 0; c < COLS; c++)
    if (u_itr.u_state.itr_sc_q[30*c+:30] !== 30'(cgf_dpi_dec_snap_col(model_dec, boundary, c)))
      bad++;
    if (bad != 0) fail_msg($sformatf("%s: %0d syndromes differ from the model", where, bad));
  endfunction

  // Handoff buses
  logic [29:0] hand_sr [ROWS];
  logic [29:0] hand_scp[COLS];
  logic [29:0] hand_upd[COLS];

  function automatic void prepare_handoff();
    foreach (hand_sr[r]) hand_sr[r] = 0;
    foreach (hand_scp[c]) begin
      hand_scp[c] = 0;
      hand_upd[c] = 0;
    end
    foreach (err_map[k]) begin
      int r, c;
      r = k / GRID;
      c = k % GRID;
      hand_sr[r] ^= syn_deg(COLS - 1 - c);
      if (r < INFO_ROWS) hand_scp[c] ^= syn_deg(INFO_ROWS - 1 - r);
      else hand_upd[c] ^= syn_deg(ROWS - 1 - r);
    end
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  typedef struct {
    string name;
    int cut_at;  // buf_rd_start this many cycles after hand_c, or -1
    int reset_at;  // datapath reset this many cycles after hand_c, or -1
    int inject_at;  // out-of-bounds bits added to the flip matrix in this cycle, or -1
    bit inject_col;  // the injection meets a column-pass group 0, else a row-pass group 63
    int outcome;  // 0 compare only, 1 corrected, 2 flagged, 3 flagged by the dead-pattern rule alone
  } blk_opt_t;

  function automatic blk_opt_t opt(string name, int outcome = 0);
    blk_opt_t o;
    o.name = name;
    o.cut_at = -1;
    o.reset_at = -1;
    o.inject_at = -1;
    o.inject_col = 0;
    o.outcome = outcome;
    return o;
  endfunction

  function automatic int undo_count();
    int n = 0;
    foreach (undo_seen[k]) n += undo_seen[k].size();
    return n;
  endfunction

  int slot_count = 0;
  int decode_seen = -1;
  int records_total = 0;
  int blocks_compared = 0;
  int dead_blocks = 0;
  int model_full = 0;
  int full_total = 0;

  task automatic run_block(blk_opt_t o);
    int c_cycle;
    int err0 = errors;
    int recs = 0;
    logic [1:0] slot = 2'(slot_count % 3);
    slot_count++;

    cgf_dpi_dec_clear(model_dec);
    foreach (err_map[k]) cgf_dpi_dec_add_error(model_dec, k / GRID, k % GRID);
    cgf_dpi_dec_run(model_dec, 1, PASSES, model_uncorr, model_ones, model_zeros);
    prepare_handoff();
    flips.delete();
    undo_seen.delete();
    veto_seen.delete();
    full_seen = 0;
    monitor_on = 1;

    // Handoffs and column parity, as cgf_syn delivers them
    for (int c = 0; c < INFO_COLS; c++) syn_col[30*c+:30] = hand_scp[c];
    for (int r = 0; r < HAND_A_ROWS; r++) syn_row[30*r+:30] = hand_sr[r];
    syn_hand_slot = slot;
    syn_hand_ok = 1;
    syn_hand_a = 1;
    tick();
    syn_hand_a = 0;
    tick(7);
    for (int c = INFO_COLS; c < COLS; c++) syn_col[30*c+:30] = hand_scp[c];
    for (int r = HAND_A_ROWS; r < INFO_ROWS; r++) syn_row[30*r+:30] = hand_sr[r];
    syn_hand_b = 1;
    tick();
    syn_hand_b = 0;
    for (int g = 0; g < CPAR_GROUPS; g++) begin
      tick();
      syn_cpar_valid = 1;
      syn_cpar_group = 6'(g);
      for (int k = 0; k < CPAR_COLS; k++)
      syn_cpar_upd[30*k+:30] = (CPAR_COLS * g + k < COLS) ? hand_upd[CPAR_COLS*g+k] : 30'd0;
      tick();
      syn_cpar_valid = 0;
    end
    tick(40);
    for (int p = 0; p < PAR; p++) syn_prow[30*p+:30] = hand_sr[INFO_ROWS+p];
    syn_hand_c = 1;
    c_cycle = cyc;
    tick();
    syn_hand_c = 0;
    if (itr_blk_start !== 1) fail_msg($sformatf("%s: no itr_blk_start", o.name));

    for (int t = 1; t < DECODE_CYCLES; t++) begin
      int rel = t - TAIL_CYCLES;
      if (o.inject_at == t) begin
        dut.u_rvt_chk.oob_expected = 1;
        if (o.inject_col) begin
          // Column pass group 0: rows 1016 to 1023, and row 0 of column 3 (a virtual zero)
          for (int k = 0; k < NSOLV; k++) inject_map[1024*k+1016+(k%8)] = 1;
          inject_map[1024*3] = 1;
        end else begin
          // Row pass group 63: column 1023 of rows 1008 to 1015, and rows 1016 to 1023
          for (int k = 0; k < NSOLV; k++) inject_map[1024*k+(k<8?1023 : 100+k)] = 1;
        end
      end
      if (o.inject_at >= 0 && t == o.inject_at + 1) inject_map = '0;
      if (o.cut_at == t) begin
        buf_rd_start = 1;
        buf_rd_slot  = slot;
        tick();
        buf_rd_start = 0;
        tick(3);
        if (dut.rvt_mark_q != 0 || dut.rvt_clean_q != 0)
          fail_msg($sformatf("%s: marks or snapshot left after the cut", o.name));
        tick(30);
        monitor_on = 0;
        $display("  %-30s cut in half-pass %0d, %0d check errors", o.name, rel / HP_CYCLES + 1,
                 errors - err0);
        return;
      end
      if (o.reset_at == t) begin
        rst_n = 0;
        monitor_on = 0;
        tick(3);
        if (dut.rvt_mark_q != 0 || dut.rvt_clean_q != 0 || dut.rvt_zero_q != 0 ||
            dut.rvt_undo_valid != 0 ||
            dut.rvt_veto != 0 || sts_flip_oob !== 0 || rvt_blk_dead !== 0)
          fail_msg($sformatf("%s: reverting state survives reset", o.name));
        rst_n = 1;
        tick();
        $display("  %-30s reset in half-pass %0d, %0d check errors", o.name, rel / HP_CYCLES + 1,
                 errors - err0);
        return;
      end
      if (rel >= 0 && rel % HP_CYCLES == 0) begin
        int hp;
        string where;
        hp = rel / HP_CYCLES + 1;
        where = $sformatf("%s before half-pass %0d", o.name, hp);
        check_syndromes(where, hp);
        check_dead(where, hp);
        if (hp % 2 == 1) begin
          check_row_state(where, (hp + 1) / 2);
          if (hp == 1) check_zero(where);
        end else begin
          recs += check_records(where, hp / 2);
          check_undos(where, hp / 2);
          check_vetoes(where, hp / 2);
        end
      end
      tick();
    end

    if (itr_blk_done !== 1 || cyc - c_cycle != DECODE_CYCLES)
      fail_msg($sformatf("%s: done not at hand_c + %0d", o.name, DECODE_CYCLES));
    if (decode_seen < 0) decode_seen = cyc - c_cycle;
    else if (decode_seen != cyc - c_cycle) fail_msg($sformatf("%s: decode time moved", o.name));

    begin
      string where;
      int bad = 0;
      where = $sformatf("%s after column pass 7", o.name);
      check_syndromes(where, HALF_PASSES);
      recs += check_records(where, PASSES);
      check_undos(where, PASSES);
      check_vetoes(where, PASSES);
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          if (!in_array(r, c)) continue;
          if (int'(flips.exists(key(r, c))) != cgf_dpi_dec_flip(model_dec, r, c)) bad++;
        end
      end
      if (bad != 0 || flips.size() != model_ones + model_zeros)
        fail_msg($sformatf(
                 "%s: %0d flips, model %0d, %0d positions differ",
                 where,
                 flips.size(),
                 model_ones + model_zeros,
                 bad
                 ));
      check_dead(where, HALF_PASSES);
      model_full = model_full_groups();
      full_total += full_seen;
      if (full_seen != model_full)
        fail_msg($sformatf("%s: %0d column-pass groups with 96 set bits, model %0d", where, full_seen,
                           model_full));
      if ((itr_blk_uncorr | rvt_blk_dead) !== model_uncorr[0])
        fail_msg($sformatf("%s: uncorr %0d and dead %0d, model %0d", where, itr_blk_uncorr,
                           rvt_blk_dead, model_uncorr));
      if (o.outcome == 1 && (itr_blk_uncorr !== 0 || rvt_blk_dead !== 0 ||
                             flips.size() != err_map.size()))
        fail_msg($sformatf("%s: not corrected", where));
      if (o.outcome == 2 && (itr_blk_uncorr | rvt_blk_dead) !== 1)
        fail_msg($sformatf("%s: not flagged", where));
      if (o.outcome == 3 && (itr_blk_uncorr !== 0 || rvt_blk_dead !== 1))
        fail_msg($sformatf("%s: not flagged by the dead-pattern rule alone", where));
    end
    records_total += recs;
    blocks_compared++;
    tick(20);
    monitor_on = 0;
    if (rvt_blk_dead) dead_blocks++;
    $display(
        "  %-30s %5d errors, %5d flips, uncorr %0d, dead %0d, %4d records, %4d undos, %3d vetoes, %0d check errors",
        o.name, err_map.size(), flips.size(), itr_blk_uncorr, rvt_blk_dead, recs, undo_count(),
        veto_seen.size(), errors - err0);
  endtask

  function automatic void load_pattern(real ber, int block);
    int n;
    n = cgf_dpi_pattern(64'd1, block, ber);
    err_map.delete();
    for (int e = 0; e < n; e++) begin
      int r, c;
      cgf_dpi_pattern_get(e, r, c);
      err_map[key(r, c)] = 1;
    end
  endfunction

  // A 4x4 pattern on which every row and column decode fails
  function automatic void dead_pattern();
    int rows[4], cols[4];
    bit dead;
    do begin
      dead = 1;
      foreach (rows[i]) rows[i] = 1 + 250 * i + $urandom_range(200);
      foreach (cols[j]) cols[j] = VZ + 210 * j + $urandom_range(200);
      foreach (rows[i]) begin
        logic [29:0] s;
        bit fail;
        int nerr;
        int deg[3];
        s = 0;
        foreach (cols[j]) s ^= syn_deg(COLS - 1 - cols[j]);
        bch_solve(s, row_len(rows[i]), fail, nerr, deg);
        dead &= fail;
      end
      foreach (cols[j]) begin
        logic [29:0] s;
        bit fail;
        int nerr;
        int deg[3];
        s = 0;
        foreach (rows[i]) s ^= syn_deg(ROWS - 1 - rows[i]);
        bch_solve(s, col_len(cols[j]), fail, nerr, deg);
        dead &= fail;
      end
    end while (!dead);
    err_map.delete();
    foreach (rows[i]) foreach (cols[j]) err_map[key(rows[i], cols[j])] = 1;
  endfunction

  // Four errors in row 0 starting at column 154, next to the virtual zeros. The row decode must fail,
  // so the columns correct them, and (0, 154) is the first position a column pass may flip in row 0.
  function automatic void row_zero_pattern();
    int cols[4];
    logic [29:0] s;
    bit fail;
    int nerr;
    int deg[3];
    cols[0] = VZ;
    do begin
      s = syn_deg(COLS - 1 - cols[0]);
      for (int j = 1; j < 4; j++) begin
        cols[j] = VZ + 1 + 200 * (j - 1) + $urandom_range(199);
        s ^= syn_deg(COLS - 1 - cols[j]);
      end
      bch_solve(s, row_len(0), fail, nerr, deg);
    end while (!fail);
    err_map.delete();
    foreach (cols[j]) err_map[key(0, cols[j])] = 1;
  endfunction

  // A seeded 4x4 pattern (cgf_dead_patterns show -s 1 -k index) on seeded block index of a BER.
  // A background error on a pattern bit cancels it.
  function automatic void mixed_pattern(real ber, int index, int rows[4], int cols[4]);
    load_pattern(ber, index);
    foreach (rows[i])
    foreach (cols[j]) begin
      if (err_map.exists(key(rows[i], cols[j]))) err_map.delete(key(rows[i], cols[j]));
      else err_map[key(rows[i], cols[j])] = 1;
    end
  endfunction

  // Error pattern of a case file, one "row column" pair a line
  function automatic void load_case(string path);
    int fd, r, c;
    string line;
    err_map.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail_msg($sformatf("cannot open case file %s", path));
      return;
    end
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", r, c) != 2 || !in_array(r, c)) begin
        fail_msg($sformatf("%s: bad line %s", path, line));
        continue;
      end
      err_map[key(r, c)] = 1;
    end
    $fclose(fd);
    if (err_map.size() == 0) fail_msg($sformatf("case file %s holds no error", path));
  endfunction

  real bers[6] = '{3.0e-3, 3.4e-3, 3.76e-3, 4.0e-3, 4.2e-3, 4.4e-3};
  int blocks_per_ber = 2;
  string distinct_case;

  initial begin
    blk_opt_t o;
    gf_init();
    model_dec = cgf_dpi_dec_new();
    syn_col = 0;
    syn_row = 0;
    syn_prow = 0;
    syn_cpar_upd = 0;
    void'($urandom(32'h5eed0417));
    void'($value$plusargs("blocks=%d", blocks_per_ber));
    tick(5);
    rst_n = 1;
    tick(10);

    err_map.delete();
    run_block(opt("clean block"));

    foreach (bers[i]) begin
      for (int b = 0; b < blocks_per_ber; b++) begin
        load_pattern(bers[i], b);
        run_block(opt($sformatf("BER %0.2e block %0d", bers[i], b)));
      end
    end

    dead_pattern();
    run_block(opt("4x4 dead pattern", 2));

    row_zero_pattern();
    run_block(opt("row 0 by the columns", 1));

    // Dead patterns that close into a codeword under background errors, flagged by the
    // dead-pattern rule alone. The rule fires on rows in row pass 6 for pattern 97, and on columns
    // in column pass 5 for pattern 121 and in column pass 2 for pattern 184 at 1e-3.
    mixed_pattern(3.76e-3, 97, '{830, 435, 578, 420}, '{968, 256, 473, 689});
    run_block(opt("pattern 97 at 3.76e-3", 3));
    mixed_pattern(3.76e-3, 121, '{70, 606, 972, 885}, '{814, 426, 59, 503});
    run_block(opt("pattern 121 at 3.76e-3", 3));
    mixed_pattern(1.0e-3, 184, '{790, 443, 718, 114}, '{303, 186, 98, 632});
    run_block(opt("pattern 184 at 1e-3", 3));

    // Every lane of one column-pass group undoes three rows and flips three others, 96 set bits
    if (!$value$plusargs("distinct_case=%s", distinct_case)) fail_msg("no +distinct_case file given");
    else begin
      load_case(distinct_case);
      run_block(opt("96 flips in one group", 2));
      if (model_full == 0) fail_msg("the distinct-group case shows no such group in the model");
    end

    // A block cut in column pass 3 leaves no marks, and the next block decodes as the model does
    load_pattern(4.4e-3, 7);
    o = opt("cut in column pass 3");
    o.cut_at = TAIL_CYCLES + 4 * HP_CYCLES + 30;
    run_block(o);
    load_pattern(4.2e-3, 8);
    run_block(opt("BER 4.2e-3 after the cut"));

    // Out-of-bounds bits in row pass 4 group 63 and in column pass 2 group 0 are dropped
    load_pattern(3.76e-3, 9);
    o = opt("bounds in a row pass");
    o.inject_at = TAIL_CYCLES + 5 * HP_CYCLES + 63 + 15;
    run_block(o);
    if (sts_flip_oob !== 1) fail_msg("sts_flip_oob not set by a flip outside the array");
    load_pattern(3.76e-3, 10);
    o = opt("bounds in a column pass");
    o.inject_at = TAIL_CYCLES + 2 * HP_CYCLES + 15;
    o.inject_col = 1;
    run_block(o);
    if (dut.u_rvt_chk.oob_fired != 2)
      fail_msg($sformatf("bounds assertion fired %0d times, expected 2", dut.u_rvt_chk.oob_fired));
    dut.u_rvt_chk.oob_expected = 0;

    // Reset in row pass 3 clears the sticky status and the reverting state
    load_pattern(4.4e-3, 11);
    o = opt("reset in row pass 3");
    o.reset_at = TAIL_CYCLES + 3 * HP_CYCLES + 50;
    run_block(o);
    load_pattern(4.0e-3, 12);
    run_block(opt("BER 4.0e-3 after reset"));

    tick(20);
    $display(
        "tb_rvt: %0d undos (at most %0d in one column), %0d vetoes, %0d records, %0d cycles with a record read and write",
        undo_total, undo_lane_max, veto_total, records_total, store_both);
    $display("tb_rvt: %0d column-pass groups with 96 set bits", full_total);
    if (undo_total == 0 || veto_total == 0 || records_total == 0 || store_both == 0)
      fail_msg("reverting not exercised: undos, vetoes, records and store overlap must all occur");
    if (undo_stray != 0) fail_msg($sformatf("%0d cycles of undos without an issue", undo_stray));
    if (dead_blocks != 3) fail_msg($sformatf("%0d blocks flagged as dead patterns, expected 3", dead_blocks));
    if (errors == 0) begin
      $display("PASS tb_rvt: %0d blocks, %0d compared with the C model, decode %0d cycles",
               slot_count, blocks_compared, decode_seen);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_rvt: %0d errors", errors);
    end
  end

endmodule
