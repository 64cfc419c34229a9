// Reduced-size testbench of cgf_rvt, driven with scheduler streams and checked against the reverting rules
module tb_rvt_small;
  import itr_tb_pkg::cyc;
  import itr_tb_pkg::errors;
  import itr_tb_pkg::fail_msg;
  import itr_tb_pkg::in_array;

  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  localparam int Undos = 3;
  localparam int Entries = CGF_NSOLV * Undos;
  localparam int MapBits = CGF_NSOLV * CGF_GRID;
  localparam int Passes = CGF_HALF_PASSES / 2;
  localparam int PreLead = 3;
  localparam int ResLat = 12;
  localparam int VetoLat = 14;
  localparam int FlipLat = 15;
  localparam int Watchdog = 200000;

  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  logic itr_pre_valid = 0;
  logic [2:0] itr_pre_pass = 0;
  logic [CGF_GW-1:0] itr_pre_group = 0;
  logic itr_res_valid = 0;
  logic itr_res_col = 0;
  logic [2:0] itr_res_pass = 0;
  logic [CGF_GW-1:0] itr_res_group = 0;
  logic [CGF_NSOLV-1:0] itr_res_fail = 0;
  logic [2*CGF_NSOLV-1:0] itr_res_nerr = 0;
  logic [Entries*CGF_RW-1:0] itr_res_pos = 0;
  logic itr_flip_valid = 0;
  logic itr_flip_col = 0;
  logic [CGF_GW-1:0] itr_flip_group = 0;
  logic [MapBits-1:0] itr_flip_map = 0;
  logic itr_blk_done = 0;
  logic [Entries-1:0] rvt_undo_valid;
  logic [Entries*CGF_RW-1:0] rvt_undo_row;
  logic [CGF_NSOLV-1:0] rvt_veto;
  logic [MapBits-1:0] rvt_flip_map;
  logic sts_flip_oob;
  logic rvt_blk_dead;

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
      .itr_flip_map(itr_flip_map),
      .itr_blk_done(itr_blk_done),
      .rvt_undo_valid(rvt_undo_valid),
      .rvt_undo_row(rvt_undo_row),
      .rvt_veto(rvt_veto),
      .rvt_flip_map(rvt_flip_map),
      .rvt_blk_dead(rvt_blk_dead),
      .sts_flip_oob(sts_flip_oob)
  );

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > Watchdog) $fatal(1, "FAIL tb_rvt_small: watchdog at cycle %0d", cyc);
  end

  cgf_first_fail #(.NAME("tb_rvt_small")) first_fail (.clk(clk), .failed(errors != 0));

  // Solver results of one group
  typedef struct {
    bit fail[CGF_NSOLV];
    int nerr[CGF_NSOLV];
    int pos[CGF_NSOLV][Undos];
  } result_t;

  // One cycle of scheduler streams
  typedef struct {
    bit pre;
    int pre_pass;
    int pre_group;
    bit res;
    bit res_col;
    int res_pass;
    int res_group;
    result_t result;
    bit flip;
    bit flip_col;
    int flip_group;
    logic [MapBits-1:0] flip_map;
    bit done;
  } slot_t;

  slot_t plan[int];

  // Reference state, from the reverting rules
  bit zero[CGF_GRID];
  bit mark[CGF_GRID];
  bit clean[CGF_GRID];
  bit clean_next[CGF_GRID];
  bit rec_valid[2][CGF_GRID][Undos];
  int rec_row[2][CGF_GRID][Undos];
  bit rec_written[2][CGF_GROUPS];

  // Dead-pattern rule state
  bit row_quiet[CGF_GRID];
  bit col_quiet[CGF_GRID];
  bit triple[CGF_GRID];
  bit row_hit[CGF_GRID];
  bit row_mixed[CGF_GRID];
  bit col_hit[CGF_GRID];
  bit col_mixed[CGF_GRID];
  bit dead;
  int dead_total = 0;
  int triple_total = 0;

  // Expected outputs, keyed by cycle
  logic [Entries-1:0] undo_expect[int];
  int undo_row_expect[int][Entries];
  logic [CGF_NSOLV-1:0] veto_expect[int];
  bit oob_expect;
  int oob_at;

  // Exercise counts
  int undo_total = 0;
  int veto_total = 0;
  int record_total = 0;
  int mark_total = 0;
  int blocks_run = 0;
  int state_checks = 0;

  function automatic void ref_clear_block();
    foreach (mark[r]) begin
      mark[r]  = 0;
      clean[r] = 0;
    end
  endfunction

  function automatic void ref_reset();
    foreach (zero[r]) begin
      zero[r] = 0;
      mark[r] = 0;
      clean[r] = 0;
      clean_next[r] = 0;
      row_quiet[r] = 0;
      col_quiet[r] = 0;
      triple[r] = 0;
      row_hit[r] = 0;
      row_mixed[r] = 0;
      col_hit[r] = 0;
      col_mixed[r] = 0;
    end
    dead = 0;
  endfunction

  // Dead-pattern rule on a group's results: a component quiet after its last pass, hit in the
  // crossing half-pass only by three-flip lanes onto quiet crossings, that reads zero again
  function automatic void ref_dead(slot_t s, logic [CGF_NSOLV-1:0] veto);
    bit found = 0;
    for (int k = 0; k < CGF_NSOLV; k++) begin
      int n = s.res_group * CGF_NSOLV + k;
      bit zero_in = !s.result.fail[k] && s.result.nerr[k] == 0;
      bit three = !s.result.fail[k] && s.result.nerr[k] == 3;
      if (s.res_pass != 1 && zero_in &&
          (s.res_col ? (col_quiet[n] && col_hit[n] && !col_mixed[n]) :
                       (row_quiet[n] && row_hit[n] && !row_mixed[n])))
        found = 1;
      for (int e = 0; e < Undos; e++)
      three &= s.res_col ? clean[s.result.pos[k][e]] : col_quiet[s.result.pos[k][e]];
      triple[n] = three && (s.res_col ? !veto[k] : s.res_pass != 1);
      triple_total += triple[n];
      if (s.res_col) begin
        col_hit[n] = 0;
        col_mixed[n] = 0;
        col_quiet[n] = !s.result.fail[k] && !veto[k];
      end else begin
        row_hit[n] = 0;
        row_mixed[n] = 0;
        row_quiet[n] = !s.result.fail[k];
      end
    end
    if (!s.res_col && s.res_pass == 1) dead = 0;
    else if (found) begin
      dead = 1;
      dead_total++;
    end
  endfunction

  // Random results: idle lanes succeed with no error, the others fail or find 0 to 3 errors
  function automatic result_t random_result(bit col, int group, int fail_pct);
    result_t res;
    for (int k = 0; k < CGF_NSOLV; k++) begin
      int lane = group * CGF_NSOLV + k;
      bit idle = col ? (lane >= CGF_COLS) : (lane >= CGF_ROWS);
      int span = col ? CGF_ROWS : CGF_COLS;
      res.fail[k] = 0;
      res.nerr[k] = 0;
      for (int e = 0; e < Undos; e++) res.pos[k][e] = 0;
      if (idle) continue;
      if ($urandom_range(99) < fail_pct) begin
        res.fail[k] = 1;
        continue;
      end
      res.nerr[k] = $urandom_range(Undos);
      begin
        int picked[$];
        while (picked.size() < res.nerr[k]) begin
          int p = $urandom_range(span - 1);
          bit seen = 0;
          foreach (picked[i]) if (picked[i] == p) seen = 1;
          if (!seen) picked.push_back(p);
        end
        picked.rsort();
        foreach (picked[e]) res.pos[k][e] = picked[e];
      end
    end
    return res;
  endfunction

  function automatic slot_t get_slot(int at);
    slot_t s;
    if (plan.exists(at)) return plan[at];
    s.pre  = 0;
    s.res  = 0;
    s.flip = 0;
    s.done = 0;
    return s;
  endfunction

  function automatic void add_pre(int at, int pass, int group);
    slot_t s = get_slot(at);
    s.pre = 1;
    s.pre_pass = pass;
    s.pre_group = group;
    plan[at] = s;
  endfunction

  function automatic void add_res(int at, bit col, int pass, int group, result_t res);
    slot_t s = get_slot(at);
    s.res = 1;
    s.res_col = col;
    s.res_pass = pass;
    s.res_group = group;
    s.result = res;
    plan[at] = s;
  endfunction

  // Flip matrix of a group with random bits, some of them outside the array when it has any
  function automatic void add_flip(int at, bit col, int group);
    slot_t s = get_slot(at);
    s.flip = 1;
    s.flip_col = col;
    s.flip_group = group;
    s.flip_map = '0;
    for (int n = 0; n < 6; n++) s.flip_map[$urandom_range(MapBits-1)] = 1;
    plan[at] = s;
  endfunction

  function automatic void add_done(int at);
    slot_t s = get_slot(at);
    s.done   = 1;
    plan[at] = s;
  endfunction

  // Schedule of one block from cycle start: row pass 1 and 13 half-passes. A cut drops every
  // stream event from its cycle on, as the scheduler does with the groups in flight.
  function automatic int plan_block(int start, int cut_at);
    int t;
    int last = start + CGF_DECODE_CYCLES;
    int fail_pct;
    for (int hp = 0; hp < CGF_HALF_PASSES; hp++) begin
      bit col = hp[0];
      int pass = hp / 2 + 1;
      fail_pct = col ? 15 : 30;
      for (int g = 0; g < CGF_GROUPS; g++) begin
        t = (hp == 0) ? start + 1 + g : start + CGF_TAIL_CYCLES + (hp - 1) * CGF_HP_CYCLES + g;
        if (col && (cut_at < 0 || t - PreLead < cut_at)) add_pre(t - PreLead, pass, g);
        if (cut_at < 0 || t + ResLat < cut_at)
          add_res(t + ResLat, col, pass, g, random_result(col, g, fail_pct));
        if (cut_at < 0 || t + FlipLat < cut_at) add_flip(t + FlipLat, col, g);
      end
    end
    if (cut_at >= 0) last = cut_at;
    add_done(last);
    return last;
  endfunction

  // Reference effects of one cycle's streams, applied in the cycle they are driven
  function automatic void ref_cycle(int at, slot_t s);
    if (s.pre) begin
      if (s.pre_group == 0) clean = clean_next;
      if (s.pre_pass != 1) begin
        logic [Entries-1:0] valid = '0;
        int par = (s.pre_pass - 1) % 2;
        for (int k = 0; k < CGF_NSOLV; k++) begin
          int c = s.pre_group * CGF_NSOLV + k;
          for (int e = 0; e < Undos; e++) begin
            undo_row_expect[at+PreLead][Undos*k+e] = rec_row[par][c][e];
            if (rec_valid[par][c][e] && mark[rec_row[par][c][e]]) valid[Undos*k+e] = 1;
          end
        end
        undo_expect[at+PreLead] = valid;
      end
    end

    if (s.res && !s.res_col) begin
      ref_dead(s, '0);
      if (s.res_pass == 1) begin
        foreach (clean[r]) clean[r] = 0;
      end
      if (s.res_group == 0) begin
        foreach (mark[r]) mark[r] = 0;
      end
      for (int k = 0; k < CGF_NSOLV; k++) begin
        int r = s.res_group * CGF_NSOLV + k;
        bit marked = (s.res_pass != 1) && s.result.fail[k] && clean[r];
        if (s.res_pass == 1) zero[r] = !s.result.fail[k] && s.result.nerr[k] == 0;
        mark[r] = marked;
        clean_next[r] = !s.result.fail[k] || marked;
        mark_total += marked;
      end
    end

    if (s.res && s.res_col) begin
      logic [CGF_NSOLV-1:0] veto = '0;
      int par = s.res_pass % 2;
      for (int k = 0; k < CGF_NSOLV; k++) begin
        int c = s.res_group * CGF_NSOLV + k;
        for (int e = 0; e < s.result.nerr[k]; e++) if (zero[s.result.pos[k][e]]) veto[k] = 1;
        if (s.res_pass != Passes) begin
          rec_written[par][s.res_group] = 1;
          for (int e = 0; e < Undos; e++) begin
            rec_row[par][c][e]   = s.result.pos[k][e];
            rec_valid[par][c][e] = !veto[k] && e < s.result.nerr[k] && clean[s.result.pos[k][e]];
            record_total += rec_valid[par][c][e];
          end
        end
      end
      veto_expect[at+VetoLat-ResLat] = veto;
      ref_dead(s, veto);
    end

    if (s.flip) begin
      for (int k = 0; k < CGF_NSOLV; k++) begin
        int lane = s.flip_group * CGF_NSOLV + k;
        for (int x = 0; x < CGF_GRID; x++) begin
          if (!s.flip_map[k*CGF_GRID+x]) continue;
          if (s.flip_col) begin
            row_hit[x] = 1;
            row_mixed[x] |= !triple[lane];
          end else begin
            col_hit[x] = 1;
            col_mixed[x] |= !triple[lane];
          end
        end
        for (int x = 0; x < CGF_GRID; x++) begin
          int r = s.flip_col ? x : lane;
          int c = s.flip_col ? lane : x;
          if (s.flip_map[k*CGF_GRID+x] && !in_array(r, c) && oob_at < 0) oob_at = at + 2;
        end
      end
    end

    if (s.done) ref_clear_block();
  endfunction

  function automatic logic [MapBits-1:0] in_array_map(bit col, int group);
    logic [MapBits-1:0] m = '0;
    for (int k = 0; k < CGF_NSOLV; k++) begin
      int lane = group * CGF_NSOLV + k;
      for (int x = 0; x < CGF_GRID; x++)
      m[k*CGF_GRID+x] = col ? in_array(x, lane) : in_array(lane, x);
    end
    return m;
  endfunction

  function automatic void check_state(string where);
    int bad = 0;
    for (int r = 0; r < CGF_GRID; r++) begin
      if (dut.rvt_zero_q[r] !== zero[r]) bad++;
      if (dut.rvt_mark_q[r] !== mark[r]) bad++;
      if (dut.rvt_clean_q[r] !== clean[r]) bad++;
    end
    if (bad != 0) fail_msg($sformatf("%s: %0d row state bits differ from the rules", where, bad));
    bad = 0;
    for (int n = 0; n < CGF_GRID; n++) begin
      if (dut.rvt_row_quiet_q[n] !== row_quiet[n] || dut.rvt_col_quiet_q[n] !== col_quiet[n]) bad++;
      if (dut.rvt_row_hit_q[n] !== row_hit[n] || dut.rvt_row_mixed_q[n] !== row_mixed[n]) bad++;
      if (dut.rvt_col_hit_q[n] !== col_hit[n] || dut.rvt_col_mixed_q[n] !== col_mixed[n]) bad++;
    end
    if (bad != 0) fail_msg($sformatf("%s: %0d dead-pattern state bits differ from the rules", where, bad));
    if (rvt_blk_dead !== dead) fail_msg($sformatf("%s: dead-pattern flag %0b, rules give %0b", where, rvt_blk_dead, dead));

    // Record store words written so far, entry 3k+e of a word as {valid, row}
    bad = 0;
    for (int par = 0; par < 2; par++) begin
      for (int g = 0; g < CGF_GROUPS; g++) begin
        logic [Entries*(CGF_RW+1)-1:0] word;
        if (!rec_written[par][g]) continue;
        word = dut.u_records.mem[par*CGF_GROUPS+g];
        for (int k = 0; k < CGF_NSOLV; k++) begin
          for (int e = 0; e < Undos; e++) begin
            logic [CGF_RW:0] entry = word[(Undos*k+e)*(CGF_RW+1)+:CGF_RW+1];
            int c = g * CGF_NSOLV + k;
            if (entry[CGF_RW] !== rec_valid[par][c][e]) bad++;
            else if (entry[CGF_RW] && int'(entry[CGF_RW-1:0]) != rec_row[par][c][e]) bad++;
          end
        end
      end
    end
    if (bad != 0) fail_msg($sformatf("%s: %0d record entries differ from the rules", where, bad));
    state_checks++;
  endfunction

  // Drive every planned cycle up to last, checking outputs on the falling edge
  task automatic run_plan(int first, int last, int reset_at);
    for (int at = first; at <= last; at++) begin
      slot_t s = get_slot(at);

      if (at == reset_at) begin
        itr_pre_valid = 0;
        itr_res_valid = 0;
        itr_flip_valid = 0;
        itr_blk_done = 0;
        rst_n = 0;
        @(negedge clk);
        @(negedge clk);
        ref_reset();
        oob_expect = 0;
        oob_at = -1;
        undo_expect.delete();
        veto_expect.delete();
        check_state("in reset");
        if (rvt_undo_valid !== '0 || rvt_veto !== '0 || sts_flip_oob !== 0 || rvt_blk_dead !== 0)
          fail_msg("outputs not cleared by reset");
        rst_n = 1;
        return;
      end

      itr_pre_valid = s.pre;
      itr_pre_pass  = 3'(s.pre_pass);
      itr_pre_group = CGF_GW'(s.pre_group);
      itr_res_valid = s.res;
      itr_res_col   = s.res_col;
      itr_res_pass  = 3'(s.res_pass);
      itr_res_group = CGF_GW'(s.res_group);
      for (int k = 0; k < CGF_NSOLV; k++) begin
        itr_res_fail[k] = s.res && s.result.fail[k];
        itr_res_nerr[2*k+:2] = s.res ? 2'(s.result.nerr[k]) : 2'd0;
        for (int e = 0; e < Undos; e++)
        itr_res_pos[(Undos*k+e)*CGF_RW+:CGF_RW] = s.res ? CGF_RW'(s.result.pos[k][e]) : '0;
      end
      itr_flip_valid = s.flip;
      itr_flip_col   = s.flip_col;
      itr_flip_group = CGF_GW'(s.flip_group);
      itr_flip_map   = s.flip ? s.flip_map : '0;
      itr_blk_done   = s.done;

      if (s.pre && s.pre_group == 0 && s.pre_pass > 1)
        check_state($sformatf("pass %0d", s.pre_pass));
      ref_cycle(at, s);

      // Registered outputs of this cycle
      begin
        logic [  Entries-1:0] undo = undo_expect.exists(at) ? undo_expect[at] : '0;
        logic [CGF_NSOLV-1:0] veto = veto_expect.exists(at) ? veto_expect[at] : '0;
        if (oob_at >= 0 && at >= oob_at) oob_expect = 1;
        if (rvt_undo_valid !== undo)
          fail_msg($sformatf("undo valid %h, rules give %h", rvt_undo_valid, undo));
        for (int n = 0; n < Entries; n++) begin
          if (undo[n] && rvt_undo_row[n*CGF_RW+:CGF_RW] !== CGF_RW'(undo_row_expect[at][n]))
            fail_msg($sformatf(
                     "undo %0d row %0d, rules give %0d",
                     n,
                     rvt_undo_row[n*CGF_RW+:CGF_RW],
                     undo_row_expect[at][n]
                     ));
        end
        if (rvt_veto !== veto) fail_msg($sformatf("veto %h, rules give %h", rvt_veto, veto));
        if (sts_flip_oob !== oob_expect)
          fail_msg($sformatf("sts_flip_oob %0b, expected %0b", sts_flip_oob, oob_expect));
        undo_total += $countones(undo);
        veto_total += $countones(veto);
        undo_expect.delete(at);
        veto_expect.delete(at);
      end

      @(negedge clk);

      // Combinational bounds, settled by the falling edge with the inputs still applied
      if (s.flip && rvt_flip_map !== (s.flip_map & in_array_map(s.flip_col, s.flip_group)))
        fail_msg($sformatf("bounds map differs at group %0d", s.flip_group));
    end
  endtask

  initial begin
    int seed;
    int start;
    int last;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ref_reset();
    oob_expect = 0;
    oob_at = -1;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // Whole blocks, a cut in column pass 3, a reset in row pass 3, and whole blocks again
    start = 10;
    for (int b = 0; b < 8; b++) begin
      int cut_at;
      int reset_at;
      cut_at   = (b == 3) ? start + CGF_TAIL_CYCLES + 4 * CGF_HP_CYCLES + 2 : -1;
      reset_at = (b == 5) ? start + CGF_TAIL_CYCLES + 3 * CGF_HP_CYCLES + 5 : -1;
      plan.delete();
      last = plan_block(start, cut_at);
      run_plan(start, last + 20, reset_at);
      if (reset_at < 0) check_state($sformatf("after block %0d", b));
      if (cut_at >= 0) $display("tb_rvt_small: block %0d cut at cycle %0d", b, cut_at);
      if (reset_at >= 0) $display("tb_rvt_small: block %0d reset at cycle %0d", b, reset_at);
      blocks_run++;
      start = last + 30;
    end

    $display(
        "tb_rvt_small: %0d blocks, %0d marks, %0d records, %0d undos, %0d vetoes, %0d state checks",
        blocks_run, mark_total, record_total, undo_total, veto_total, state_checks);
    $display("tb_rvt_small: %0d three-flip lanes onto quiet crossings, %0d groups that find a dead pattern",
             triple_total, dead_total);
    if (triple_total == 0 || dead_total == 0) fail_msg("dead-pattern rule not exercised");
    if (undo_total == 0 || veto_total == 0 || record_total == 0 || mark_total == 0)
      fail_msg("reverting not exercised: marks, records, undos and vetoes must all occur");
    if (errors == 0) begin
      $display("PASS tb_rvt_small: %0d by %0d array, %0d lanes", CGF_ROWS, CGF_COLS, CGF_NSOLV);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_rvt_small: %0d errors", errors);
    end
  end

endmodule
