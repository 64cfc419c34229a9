// Unit testbench for cgf_pm against its own count of every block, RS frame row, interval and SD/SF state
module tb_pm;

  localparam int Slots = 3;
  localparam int BlockBits = 1039214;
  localparam int RsRowBits = 32640;
  localparam int ResultLatency = 4;
  localparam int RowLatency = 5;
  localparam int BlockWords = 1912;
  localparam int RowLanes = 239;
  localparam int ClearRun = 3;
  localparam int QuietLength = 1000;
  localparam int QuietLimit = 12;
  localparam longint Max32 = 64'hFFFF_FFFF;

  typedef struct {
    int slot;
    longint ones;
    longint zeros;
    bit decoded;
    bit uncorr;
  } block_t;

  typedef struct {
    bit dec;
    longint ones;
    longint zeros;
    int symbols;
    int corr;
    int uncorr;
  } rs_row_t;

  typedef struct {
    longint ones;
    longint zeros;
    longint blocks;
    longint uncorr;
    longint rs_symbols;
    longint rs_corr;
    longint rs_uncorr;
    longint rs_rows;
  } counts_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pm_tick = 1'b0;
  logic buf_pm_start = 1'b0;
  logic [1:0] buf_pm_start_slot = '0;
  logic buf_pm_info_valid = 1'b0;
  logic [1:0] buf_pm_info_slot = '0;
  logic [511:0] buf_pm_info_data = '0;
  logic [511:0] buf_pm_info_mask = '0;
  logic buf_pm_rpar_valid = 1'b0;
  logic [1:0] buf_pm_rpar_slot = '0;
  logic [31:0] buf_pm_rpar_data = '0;
  logic [31:0] buf_pm_rpar_mask = '0;
  logic buf_pm_cpar_valid = 1'b0;
  logic [1:0] buf_pm_cpar_slot = '0;
  logic [31:0] buf_pm_cpar_data = '0;
  logic [31:0] buf_pm_cpar_mask = '0;
  logic buf_pm_done = 1'b0;
  logic [1:0] buf_pm_done_slot = '0;
  logic buf_pm_done_decoded = 1'b0;
  logic buf_pm_done_uncorr = 1'b0;
  logic [511:0] buf_pm_rs_mask = '0;
  logic [2:0] buf_pm_rs_split = 3'd4;
  logic buf_pm_rs_start = 1'b0;
  logic buf_pm_rs_end = 1'b0;
  logic buf_pm_rs_row = 1'b0;
  logic buf_pm_rs_row_dec = 1'b0;
  logic [7:0] buf_pm_rs_symbols = '0;
  logic [4:0] buf_pm_rs_corr = '0;
  logic [4:0] buf_pm_rs_uncorr = '0;
  logic [10:0] buf_pm_rs_fec_ones = '0;
  logic [10:0] buf_pm_rs_fec_zeros = '0;
  logic [31:0] csr_pm_sd_thr = '0;
  logic [31:0] csr_pm_sf_thr = '0;
  wire pm_lat_valid;
  wire [31:0] pm_lat_ones;
  wire [31:0] pm_lat_zeros;
  wire [31:0] pm_lat_blocks;
  wire [31:0] pm_lat_uncorr;
  wire [31:0] pm_lat_rs_symbols;
  wire [31:0] pm_lat_rs_corr;
  wire [31:0] pm_lat_rs_uncorr;
  wire [31:0] pm_lat_rs_rows;
  wire pm_sd;
  wire pm_sf;

  cgf_pm dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pm_tick            (pm_tick),
      .buf_pm_start       (buf_pm_start),
      .buf_pm_start_slot  (buf_pm_start_slot),
      .buf_pm_info_valid  (buf_pm_info_valid),
      .buf_pm_info_slot   (buf_pm_info_slot),
      .buf_pm_info_data   (buf_pm_info_data),
      .buf_pm_info_mask   (buf_pm_info_mask),
      .buf_pm_rpar_valid  (buf_pm_rpar_valid),
      .buf_pm_rpar_slot   (buf_pm_rpar_slot),
      .buf_pm_rpar_data   (buf_pm_rpar_data),
      .buf_pm_rpar_mask   (buf_pm_rpar_mask),
      .buf_pm_cpar_valid  (buf_pm_cpar_valid),
      .buf_pm_cpar_slot   (buf_pm_cpar_slot),
      .buf_pm_cpar_data   (buf_pm_cpar_data),
      .buf_pm_cpar_mask   (buf_pm_cpar_mask),
      .buf_pm_done        (buf_pm_done),
      .buf_pm_done_slot   (buf_pm_done_slot),
      .buf_pm_done_decoded(buf_pm_done_decoded),
      .buf_pm_done_uncorr (buf_pm_done_uncorr),
      .buf_pm_rs_mask     (buf_pm_rs_mask),
      .buf_pm_rs_split    (buf_pm_rs_split),
      .buf_pm_rs_start    (buf_pm_rs_start),
      .buf_pm_rs_end      (buf_pm_rs_end),
      .buf_pm_rs_row      (buf_pm_rs_row),
      .buf_pm_rs_row_dec  (buf_pm_rs_row_dec),
      .buf_pm_rs_symbols  (buf_pm_rs_symbols),
      .buf_pm_rs_corr     (buf_pm_rs_corr),
      .buf_pm_rs_uncorr   (buf_pm_rs_uncorr),
      .buf_pm_rs_fec_ones (buf_pm_rs_fec_ones),
      .buf_pm_rs_fec_zeros(buf_pm_rs_fec_zeros),
      .csr_pm_sd_thr      (csr_pm_sd_thr),
      .csr_pm_sf_thr      (csr_pm_sf_thr),
      .pm_lat_valid       (pm_lat_valid),
      .pm_lat_ones        (pm_lat_ones),
      .pm_lat_zeros       (pm_lat_zeros),
      .pm_lat_blocks      (pm_lat_blocks),
      .pm_lat_uncorr      (pm_lat_uncorr),
      .pm_lat_rs_symbols  (pm_lat_rs_symbols),
      .pm_lat_rs_corr     (pm_lat_rs_corr),
      .pm_lat_rs_uncorr   (pm_lat_rs_uncorr),
      .pm_lat_rs_rows     (pm_lat_rs_rows),
      .pm_sd              (pm_sd),
      .pm_sf              (pm_sf)
  );

  always #1 clk = ~clk;

  // Run controls
  int unsigned seed = 1;
  int intervals = 60;
  longint watchdog = 6_000_000;
  int errors = 0;

  cgf_first_fail #(.NAME("tb_pm")) first_fail (.clk(clk), .failed(errors != 0));

  longint cycle = 0;

  // Blocks in flight per slot, and results due at the monitor's output
  bit active[Slots];
  block_t sums[Slots];
  int info_left[Slots];
  int rpar_left[Slots];
  int cpar_left[Slots];
  longint last_info[Slots];
  longint done_at[Slots];
  longint blocks_done = 0;
  int next_slot = 0;
  block_t due_block[longint];
  int density = 0;

  // RS word stream: the readout position in a block, the frame row the last word ended in and
  // the lane sums of the rows being read, keyed by frame row
  bit rs_on = 1'b0;
  int rs_index = 0;
  int rs_last_row = -1;
  longint rs_row_ones[int];
  longint rs_row_zeros[int];
  rs_row_t due_row[longint];
  int rows_done = 0;
  int rows_split = 0;
  int rows_cut = 0;
  int rows_r5 = 0;

  // Interval model
  counts_t run;
  counts_t latched;
  longint bits_run = 0;
  bit [71:0] budget_sd = '0;
  bit [71:0] budget_sf = '0;
  bit any_run = 1'b0;
  bit sd_state = 1'b0;
  bit sf_state = 1'b0;
  int sd_clear = 0;
  int sf_clear = 0;
  longint lat_due = -1;
  longint eval_due = -1;
  counts_t lat_pending;
  bit sd_pending = 1'b0;
  bit sf_pending = 1'b0;
  longint last_tick = -100;
  longint quiet_until = 0;
  bit [31:0] thr_sd = '0;
  bit [31:0] thr_sf = '0;

  // Coverage of the rules
  int ticks = 0;
  int tick_with_block = 0;
  int tick_after_block = 0;
  int tick_with_rs = 0;
  int sd_declared = 0;
  int sd_cleared = 0;
  int sf_declared = 0;
  int sf_cleared = 0;
  int empty_intervals = 0;
  int saturated = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("FAIL: %s (cycle %0d)", message, cycle);
  endtask

  function automatic longint sat32(input longint value);
    return value > Max32 ? Max32 : value;
  endfunction

  function automatic bit over(input longint bits, input bit [71:0] budget);
    bit [71:0] scaled = 72'(bits) << 32;
    return scaled >= budget;
  endfunction

  function automatic bit [511:0] random_mask(input int percent);
    bit [511:0] mask = '0;
    for (int i = 0; i < 512; i++) mask[i] = ($urandom % 1000) < percent;
    return mask;
  endfunction

  function automatic bit [511:0] random_word();
    bit [511:0] word;
    for (int k = 0; k < 16; k++) word[32*k+:32] = $urandom;
    return word;
  endfunction

  function automatic bit [31:0] random_mask32(input int percent);
    bit [31:0] mask = '0;
    for (int i = 0; i < 32; i++) mask[i] = ($urandom % 1000) < percent;
    return mask;
  endfunction

  // RS fields of one readout word at rs_index. Lane j of info word i is block lane 4i+j, in frame
  // row (4i+j) / 239. The word starts a row when its first row differs from the last row of the
  // word before, and ends its first row when it holds that row's lane 238.
  task automatic drive_rs_word(input bit [511:0] data, input bit events_ok);
    bit [511:0] mask;
    int first_row;
    int split;
    bit start;
    bit row_end;
    first_row = 4 * rs_index / RowLanes;
    split = RowLanes * (first_row + 1) - 4 * rs_index;
    row_end = split <= 4;
    if (split > 4) split = 4;
    start = first_row != rs_last_row;
    mask  = rs_on ? random_mask(density) : '0;

    if (start) begin
      rs_row_ones[first_row]  = 0;
      rs_row_zeros[first_row] = 0;
      if (rs_last_row >= 0 && rs_row_ones.exists(rs_last_row)) rows_cut++;
    end
    if (split < 4) begin
      rs_row_ones[first_row+1]  = 0;
      rs_row_zeros[first_row+1] = 0;
    end
    for (int j = 0; j < 4; j++) begin
      int row = (4 * rs_index + j) / RowLanes;
      bit [127:0] lane_data = data[511-128*j-:128];
      bit [127:0] lane_mask = mask[511-128*j-:128];
      if (!rs_row_ones.exists(row)) begin
        rs_row_ones[row]  = 0;
        rs_row_zeros[row] = 0;
      end
      rs_row_ones[row] += $countones(lane_data & lane_mask);
      rs_row_zeros[row] += $countones(~lane_data & lane_mask);
    end

    buf_pm_rs_mask  <= mask;
    buf_pm_rs_split <= 3'(split);
    buf_pm_rs_start <= start;
    buf_pm_rs_end   <= row_end;
    buf_pm_rs_row   <= 1'b0;
    if (row_end) begin
      rs_row_t row;
      int fec_ones = $urandom % (density * 4 + 1);
      int fec_zeros = $urandom % (density * 4 + 1);
      bit sampled = ($urandom % 8) != 0;
      bit counted = rs_on && events_ok && sampled;
      row.dec = ($urandom % 6) != 0;
      row.symbols = $urandom % 129;
      row.corr = $urandom % 17;
      row.uncorr = row.dec ? $urandom % 17 : 16;
      if (!row.dec) begin
        row.symbols = 0;
        row.corr = 0;
        fec_ones = 0;
        fec_zeros = 0;
      end
      row.ones  = rs_row_ones[first_row] + fec_ones;
      row.zeros = rs_row_zeros[first_row] + fec_zeros;
      rs_row_ones.delete(first_row);
      rs_row_zeros.delete(first_row);
      buf_pm_rs_row <= counted;
      buf_pm_rs_row_dec <= row.dec;
      buf_pm_rs_symbols <= 8'(row.symbols);
      buf_pm_rs_corr <= 5'(row.corr);
      buf_pm_rs_uncorr <= 5'(row.uncorr);
      buf_pm_rs_fec_ones <= 11'(fec_ones);
      buf_pm_rs_fec_zeros <= 11'(fec_zeros);
      if (counted) begin
        due_row[cycle+RowLatency] = row;
        rows_done++;
        if (split < 4) rows_split++;
        if (!row.dec) rows_r5++;
      end
    end
    rs_last_row = (4 * rs_index + 3) / RowLanes;

    // Mostly in order, sometimes a jump to a random word, which cuts the row being read
    if (($urandom % 500) == 0) begin
      rs_index = $urandom % BlockWords;
    end else begin
      rs_index = (rs_index + 1) % BlockWords;
      if (rs_index == 0) rs_last_row = -1;
    end
  endtask

  // One cycle of block traffic: a new block start, one info word, one row and one column
  // parity compare and one done, each for a random slot in flight
  task automatic drive_blocks(input bit allow_done);
    int order[Slots];
    bit took_rpar = 1'b0;
    bit open_now;
    buf_pm_start <= 1'b0;
    buf_pm_info_valid <= 1'b0;
    buf_pm_rpar_valid <= 1'b0;
    buf_pm_cpar_valid <= 1'b0;
    buf_pm_done <= 1'b0;
    buf_pm_info_data <= random_word();
    buf_pm_rpar_data <= $urandom;
    buf_pm_cpar_data <= $urandom;

    // Every draw is taken before the condition that uses it. Inside && or a case selector, a
    // draw can be skipped or repeated depending on the build, which changes the whole run.
    open_now = ($urandom % 40) == 0;
    if (!active[next_slot] && cycle >= done_at[next_slot] + ResultLatency && open_now) begin
      active[next_slot] = 1'b1;
      sums[next_slot] = '{slot: next_slot, ones: 0, zeros: 0, decoded: 1'b0, uncorr: 1'b0};
      info_left[next_slot] = 20 + $urandom % 30;
      rpar_left[next_slot] = 20 + $urandom % 40;
      cpar_left[next_slot] = 20 + $urandom % 40;
      last_info[next_slot] = cycle;
      buf_pm_start <= 1'b1;
      buf_pm_start_slot <= 2'(next_slot);
      next_slot = (next_slot + 1) % Slots;
      return;
    end

    for (int i = 0; i < Slots; i++) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      int s;
      bit pick;
      bit [511:0] data;
      bit [511:0] mask;
      s = order[i];
      if (!active[s]) continue;
      pick = ($urandom % 2) == 0;
      if (info_left[s] > 0 && pick) begin
        data = random_word();
        mask = random_mask(density);
        buf_pm_info_valid <= 1'b1;
        buf_pm_info_slot  <= 2'(s);
        buf_pm_info_data  <= data;
        buf_pm_info_mask  <= mask;
        sums[s].ones += $countones(data & mask);
        sums[s].zeros += $countones(~data & mask);
        drive_rs_word(data, allow_done);
        info_left[s]--;
        last_info[s] = cycle;
        break;
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      int s;
      bit pick;
      bit [31:0] data;
      bit [31:0] mask;
      s = order[i];
      pick = ($urandom % 2) == 0;
      if (active[s] && rpar_left[s] > 0 && pick) begin
        data = $urandom;
        mask = random_mask32(density);
        buf_pm_rpar_valid <= 1'b1;
        buf_pm_rpar_slot  <= 2'(s);
        buf_pm_rpar_data  <= data;
        buf_pm_rpar_mask  <= mask;
        sums[s].ones += $countones(data & mask);
        sums[s].zeros += $countones(~data & mask);
        rpar_left[s]--;
        took_rpar = 1'b1;
        break;
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      int s;
      bit pick;
      bit [31:0] data;
      bit [31:0] mask;
      s = order[i];
      pick = ($urandom % 2) == 0;
      if (active[s] && info_left[s] == 0 && cpar_left[s] > 0 && pick) begin
        data = $urandom;
        mask = random_mask32(density);
        buf_pm_cpar_valid <= 1'b1;
        buf_pm_cpar_slot  <= 2'(s);
        buf_pm_cpar_data  <= data;
        buf_pm_cpar_mask  <= mask;
        sums[s].ones += $countones(data & mask);
        sums[s].zeros += $countones(~data & mask);
        cpar_left[s]--;
        break;
      end
    end

    // A block is done once everything is compared and its last info word is two cycles old.
    // The last column compare may come in the done cycle itself.
    if (!allow_done) return;
    foreach (order[i]) begin
      int s;
      block_t result;
      s = order[i];
      if (active[s] && info_left[s] == 0 && rpar_left[s] == 0 && cpar_left[s] == 0 &&
          cycle >= last_info[s] + 2 && !took_rpar) begin
        result = sums[s];
        result.decoded = ($urandom % 8) != 0;
        result.uncorr = ($urandom % 6) == 0;
        buf_pm_done <= 1'b1;
        buf_pm_done_slot <= 2'(s);
        buf_pm_done_decoded <= result.decoded;
        buf_pm_done_uncorr <= result.uncorr;
        due_block[cycle+ResultLatency] = result;
        active[s] = 1'b0;
        done_at[s] = cycle;
        blocks_done++;
        break;
      end
    end
  endtask

  // Model of the interval counters for the events of cycle c (the inputs that are set now
  // become visible in cycle c = cycle + 1)
  task automatic model_cycle(input longint c, input bit tick);
    counts_t inc = '{default: 0};
    longint inc_bits;
    bit [71:0] inc_sd = '0;
    bit [71:0] inc_sf = '0;
    bit event_any = 1'b0;
    if (due_block.exists(c) && due_block[c].decoded) begin
      inc.ones += due_block[c].ones;
      inc.zeros += due_block[c].zeros;
      inc.blocks++;
      if (due_block[c].uncorr) inc.uncorr++;
      inc_sd += 72'(thr_sd) * BlockBits;
      inc_sf += 72'(thr_sf) * BlockBits;
      event_any = 1'b1;
    end
    if (due_row.exists(c)) begin
      rs_row_t row = due_row[c];
      inc.ones += row.ones;
      inc.zeros += row.zeros;
      inc.rs_symbols += row.symbols;
      inc.rs_corr += row.corr;
      inc.rs_uncorr += row.uncorr;
      if (row.dec) begin
        inc.rs_rows++;
        inc_sd += 72'(thr_sd) * RsRowBits;
        inc_sf += 72'(thr_sf) * RsRowBits;
        event_any = 1'b1;
      end
    end
    inc_bits = inc.ones + inc.zeros;

    run.ones = sat32(run.ones + inc.ones);
    run.zeros = sat32(run.zeros + inc.zeros);
    run.blocks = sat32(run.blocks + inc.blocks);
    run.uncorr = sat32(run.uncorr + inc.uncorr);
    run.rs_symbols = sat32(run.rs_symbols + inc.rs_symbols);
    run.rs_corr = sat32(run.rs_corr + inc.rs_corr);
    run.rs_uncorr = sat32(run.rs_uncorr + inc.rs_uncorr);
    run.rs_rows = sat32(run.rs_rows + inc.rs_rows);
    bits_run += inc_bits;
    budget_sd += inc_sd;
    budget_sf += inc_sf;
    any_run |= event_any;

    if (!tick) return;
    ticks++;
    if (due_block.exists(c)) tick_with_block++;
    if (due_block.exists(c - 1)) tick_after_block++;
    if (due_row.exists(c)) tick_with_rs++;
    if (run.ones == Max32) saturated++;
    lat_pending = run;
    lat_due = c + 1;
    eval_due = c + 2;
    if (!any_run) begin
      empty_intervals++;
    end else begin
      if (over(bits_run, budget_sd)) begin
        if (!sd_state) sd_declared++;
        sd_state = 1'b1;
        sd_clear = 0;
      end else if (sd_state && ++sd_clear == ClearRun) begin
        sd_state = 1'b0;
        sd_clear = 0;
        sd_cleared++;
      end
      if (over(bits_run, budget_sf)) begin
        if (!sf_state) sf_declared++;
        sf_state = 1'b1;
        sf_clear = 0;
      end else if (sf_state && ++sf_clear == ClearRun) begin
        sf_state = 1'b0;
        sf_clear = 0;
        sf_cleared++;
      end
    end
    run = '{default: 0};
    bits_run = 0;
    budget_sd = '0;
    budget_sf = '0;
    any_run = 1'b0;
  endtask

  // Outputs of this cycle against the model
  task automatic check_outputs();
    if (cycle == lat_due) latched = lat_pending;
    if (pm_lat_ones !== 32'(latched.ones) || pm_lat_zeros !== 32'(latched.zeros) ||
        pm_lat_blocks !== 32'(latched.blocks) || pm_lat_uncorr !== 32'(latched.uncorr) ||
        pm_lat_rs_symbols !== 32'(latched.rs_symbols) || pm_lat_rs_corr !== 32'(latched.rs_corr) ||
        pm_lat_rs_uncorr !== 32'(latched.rs_uncorr) || pm_lat_rs_rows !== 32'(latched.rs_rows))
      fail($sformatf(
           "latched ones %0d zeros %0d blocks %0d uncorr %0d rs %0d/%0d/%0d/%0d, expected %0d %0d %0d %0d rs %0d/%0d/%0d/%0d",
           pm_lat_ones,
           pm_lat_zeros,
           pm_lat_blocks,
           pm_lat_uncorr,
           pm_lat_rs_symbols,
           pm_lat_rs_corr,
           pm_lat_rs_uncorr,
           pm_lat_rs_rows,
           latched.ones,
           latched.zeros,
           latched.blocks,
           latched.uncorr,
           latched.rs_symbols,
           latched.rs_corr,
           latched.rs_uncorr,
           latched.rs_rows
           ));
    if (pm_lat_valid !== (cycle == eval_due)) fail($sformatf("pm_lat_valid %b", pm_lat_valid));
    if (cycle == eval_due) begin
      sd_pending = sd_state;
      sf_pending = sf_state;
    end
    if (pm_sd !== sd_pending || pm_sf !== sf_pending)
      fail($sformatf("SD %b SF %b, expected %b %b", pm_sd, pm_sf, sd_pending, sf_pending));

    if (dut.rs_pm_valid !== due_row.exists(cycle)) begin
      fail($sformatf("RS row valid %b", dut.rs_pm_valid));
    end else if (due_row.exists(cycle)) begin
      rs_row_t want = due_row[cycle];
      if (dut.rs_pm_dec != want.dec || dut.rs_pm_ones != want.ones ||
          dut.rs_pm_zeros != want.zeros || dut.rs_pm_symbols != want.symbols ||
          dut.rs_pm_corr != want.corr || dut.rs_pm_uncorr != want.uncorr)
        fail($sformatf(
             "RS row dec %b ones %0d zeros %0d sym %0d corr %0d unc %0d, expected %b %0d %0d %0d %0d %0d",
             dut.rs_pm_dec,
             dut.rs_pm_ones,
             dut.rs_pm_zeros,
             dut.rs_pm_symbols,
             dut.rs_pm_corr,
             dut.rs_pm_uncorr,
             want.dec,
             want.ones,
             want.zeros,
             want.symbols,
             want.corr,
             want.uncorr
             ));
    end

    if (dut.pm_blk_valid_q !== due_block.exists(cycle)) begin
      fail($sformatf("block result valid %b", dut.pm_blk_valid_q));
    end else if (due_block.exists(cycle)) begin
      block_t want = due_block[cycle];
      if (dut.pm_blk_slot_q != want.slot || dut.pm_blk_ones_q != want.ones ||
          dut.pm_blk_zeros_q != want.zeros || dut.pm_blk_decoded_q != want.decoded ||
          dut.pm_blk_uncorr_q != want.uncorr)
        fail($sformatf(
             "block result slot %0d ones %0d zeros %0d dec %b unc %b, expected %0d %0d %0d %b %b",
             dut.pm_blk_slot_q,
             dut.pm_blk_ones_q,
             dut.pm_blk_zeros_q,
             dut.pm_blk_decoded_q,
             dut.pm_blk_uncorr_q,
             want.slot,
             want.ones,
             want.zeros,
             want.decoded,
             want.uncorr
             ));
    end
  endtask

  // One cycle: inputs for this cycle, the model's view of it, then the outputs at the falling edge
  task automatic step(input bit allow_done, input bit rs_enable, input int tick_kind,
                      input bit tick_ok, output bit tick);
    bit events_ok;

    @(posedge clk);
    cycle++;
    if (cycle > watchdog) begin
      fail("watchdog");
      $fatal(1, "FAIL: tb_pm watchdog at cycle %0d", cycle);
    end
    events_ok = allow_done && cycle >= quiet_until;
    rs_on = rs_enable;
    drive_blocks(events_ok);

    tick = 1'b0;
    if (tick_ok && cycle - last_tick >= 4) begin
      case (tick_kind)
        0: tick = due_block.exists(cycle);
        1: tick = due_block.exists(cycle - 1);
        2: tick = due_row.exists(cycle);
        default: tick = 1'b1;
      endcase
    end
    pm_tick <= tick;
    if (tick) last_tick = cycle;
    model_cycle(cycle, tick);

    @(negedge clk);
    check_outputs();
  endtask

  // One interval of a given load. Ticks are placed on a block result, on the cycle after
  // one, on an RS record or at random, and fall back to random after three lengths.
  task automatic run_interval(input int length, input int load, input bit rs_enable,
                              input int tick_kind);
    longint start = cycle;
    bit ticked = 1'b0;
    density = load;
    while (!ticked) begin
      int kind;
      kind = (cycle - start >= 3 * length) ? 3 : tick_kind;
      step(1'b1, rs_enable, kind, cycle - start >= length, ticked);
    end
  endtask

  // Thresholds change only while no event is near, so every event sees one value
  task automatic set_thresholds(input bit [31:0] sd, input bit [31:0] sf);
    bit tick;
    bit pending = 1'b1;
    while (pending) begin
      pending = 1'b0;
      foreach (due_block[c]) if (c >= cycle - 1) pending = 1'b1;
      foreach (due_row[c]) if (c >= cycle - 1) pending = 1'b1;
      step(1'b0, 1'b0, 3, 1'b0, tick);
    end
    csr_pm_sd_thr <= sd;
    csr_pm_sf_thr <= sf;
    thr_sd = sd;
    thr_sf = sf;
    quiet_until = cycle + 6;
  endtask

  // At least one interval without flips, and more until the model has cleared SD and SF. By the
  // clear rule that takes ClearRun intervals with an event after the last one over a threshold,
  // and the first quiet interval can still be over, because it takes the results of the blocks
  // already in flight.
  task automatic run_quiet();
    int passes = 0;
    while ((passes == 0 || sd_state || sf_state) && passes < QuietLimit) begin
      run_interval(QuietLength, 0, 1'b0, 3);
      passes++;
    end
    if (sd_state || sf_state) fail("SD or SF still declared after the quiet intervals");
  endtask

  // A whole RS frame row in every cycle with every count at its largest, long enough to
  // saturate the bit counters
  task automatic run_saturation();
    longint  cycles = (Max32 / 2047) + 10;
    rs_row_t row = '{dec: 1'b1, ones: 512 + 2047, zeros: 2047, symbols: 128, corr: 16, uncorr: 16};
    for (longint i = 0; i <= cycles + 8; i++) begin
      bit tick;
      tick = i == cycles;
      @(posedge clk);
      cycle++;

      // The last step's inputs are sampled at this edge, so they are replaced only now, like
      // every other input. Set before the edge, they would turn its info word into a counted row.
      if (i == 0) begin
        buf_pm_start <= 1'b0;
        buf_pm_rpar_valid <= 1'b0;
        buf_pm_cpar_valid <= 1'b0;
        buf_pm_done <= 1'b0;
        buf_pm_info_slot <= 2'd0;
        buf_pm_info_data <= '1;
        buf_pm_info_mask <= '0;
        buf_pm_rs_mask <= '1;
        buf_pm_rs_split <= 3'd4;
        buf_pm_rs_start <= 1'b1;
        buf_pm_rs_end <= 1'b1;
        buf_pm_rs_row <= 1'b1;
        buf_pm_rs_row_dec <= 1'b1;
        buf_pm_rs_symbols <= 8'd128;
        buf_pm_rs_corr <= 5'd16;
        buf_pm_rs_uncorr <= 5'd16;
        buf_pm_rs_fec_ones <= 11'h7FF;
        buf_pm_rs_fec_zeros <= 11'h7FF;
      end
      buf_pm_info_valid <= i < cycles;
      if (i < cycles) due_row[cycle+RowLatency] = row;
      pm_tick <= tick;
      model_cycle(cycle, tick);
      @(negedge clk);
      check_outputs();
      due_row.delete(cycle);
    end
    buf_pm_info_valid <= 1'b0;
    buf_pm_rs_row <= 1'b0;
    pm_tick <= 1'b0;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("intervals=%d", intervals));
    void'($urandom(seed));
    run = '{default: 0};
    latched = '{default: 0};
    lat_pending = '{default: 0};

    foreach (done_at[i]) done_at[i] = -100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    set_thresholds(32'h0041_8937, 32'h00C4_9BA5);

    // Loads in tenths of a percent of compared bits: 25% and 8% give about 6e-3 and 2e-3 of
    // the block's 1,039,214 code bits, above SF and above SD only
    for (int i = 0; i < intervals; i++) begin
      int kind;
      int pick;
      int load;
      int length;
      bit rs_enable;
      bit [31:0] sd;
      bit [31:0] sf;
      kind = $urandom % 4;
      pick = $urandom % 5;
      case (pick)
        0: load = 250;
        1: load = 80;
        2: load = 4;
        3: load = 0;
        default: load = 120;
      endcase
      if (i % 17 == 16) begin
        sf = $urandom % 32'h0200_0000;
        sd = $urandom % 32'h0100_0000;
        set_thresholds(sd, sf);
      end
      if (i % 17 == 0 && i > 0) set_thresholds(32'h0041_8937, 32'h00C4_9BA5);
      rs_enable = ($urandom % 3) == 0;
      length = 300 + $urandom % 1500;
      run_interval(length, load, rs_enable, kind);
      if (errors > 30) break;
    end
    run_quiet();
    run_interval(10, 0, 1'b0, 3);
    run_saturation();

    $display(
        "tb_pm: %0d blocks, %0d ticks (%0d on a block result, %0d the cycle after one, %0d on an RS record), %0d empty intervals",
        blocks_done, ticks, tick_with_block, tick_after_block, tick_with_rs, empty_intervals);
    $display(
        "tb_pm: SD declared %0d cleared %0d, SF declared %0d cleared %0d, %0d saturated intervals",
        sd_declared, sd_cleared, sf_declared, sf_cleared, saturated);
    $display(
        "tb_pm: %0d RS rows (%0d ending in a straddling word, %0d not RS decoded), %0d rows cut",
        rows_done, rows_split, rows_r5, rows_cut);
    if (tick_with_block == 0 || tick_after_block == 0 || tick_with_rs == 0)
      fail("a tick placement was never reached");
    if (sd_declared == 0 || sd_cleared == 0 || sf_declared == 0 || sf_cleared == 0)
      fail("SD or SF was never declared and cleared");
    if (saturated == 0) fail("the saturating interval was not reached");
    if (rows_split == 0 || rows_r5 == 0 || rows_cut == 0) fail("an RS row case was never reached");
    if (errors == 0) $display("PASS: tb_pm (seed %0d, %0d cycles)", seed, cycle);
    else $display("FAIL: tb_pm (seed %0d, %0d failed checks)", seed, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
