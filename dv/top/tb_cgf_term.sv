// Terminal top testbench: client traffic looped from tx_line through the model channel to rx_line
module tb_cgf_term;
  import cgf_top_pkg::*;

  localparam int START_FILL = 256;
  localparam int RESET_CYCLES = 16;
  localparam int REQ_HISTORY = 64;
  localparam longint BLOCK_KEY = 1 << 20;

  typedef enum int {
    CLASS_DECODED,
    CLASS_RAW,
    CLASS_EITHER,
    CLASS_LOST
  } block_class_e;

  typedef struct {
    longint due;
    longint n;
  } pending_t;

  typedef struct {
    int out_words;
    int flagged;
    int oof_words;
    int status;
    longint dut_flips;
    longint model_flips;
    longint residual;
    longint model_residual;
    int model_flagged;
    longint last_in;
    longint first_out;
    int model_uncorr;
    int model_ones;
    int model_zeros;
  } block_stats_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic [11:0] paddr = '0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  logic rx_line_valid = 1'b0;
  logic [511:0] rx_line_data = '0;
  logic tx_line_req = 1'b0;
  wire tx_line_valid;
  wire [511:0] tx_line_data;

  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  logic [511:0] s_axis_tdata = '0;
  logic [0:0] s_axis_tuser = '0;
  wire m_axis_tvalid;
  wire [511:0] m_axis_tdata;
  wire [2:0] m_axis_tuser;

  logic cfg_inj_rand_en = 1'b0;
  logic [15:0] cfg_inj_rand_thr = '0;
  logic cfg_inj_mask_en = 1'b0;
  logic [7:0] cfg_inj_mask_mfas = '0;
  logic [7:0] cfg_inj_mask_word = '0;
  logic [511:0] cfg_inj_mask = '0;
  logic pm_tick = 1'b0;
  wire [31:0] sts_inj_count;
  wire sts_tx_underrun;
  wire [15:0] sts_tx_discard;
  wire sts_oof;
  wire sts_lof;
  wire sts_oom;
  wire sts_flip_oob;
  logic cfg_fec_mode = 1'b0;
  logic [5:0] cfg_fec_lead = '0;
  logic cfg_fec_commit = 1'b0;
  logic cfg_fec_bypass = 1'b0;
  wire sts_fec_mode_tx;
  wire sts_fec_mode_rx;
  wire sts_fec_pending;
  wire [31:0] sts_rs_corrected;
  wire [31:0] sts_rs_uncorrectable;

  // The first clock edge comes after rst_n falls, so every flop leaves its random state through reset
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  cgf_term_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .presetn          (presetn),
      .pm_tick          (pm_tick),
      .rx_line_valid    (rx_line_valid),
      .rx_line_data     (rx_line_data),
      .tx_line_req      (tx_line_req),
      .tx_line_valid    (tx_line_valid),
      .tx_line_data     (tx_line_data),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tuser     (m_axis_tuser),
      .psel             (psel),
      .penable          (penable),
      .paddr            (paddr),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq)
  );

  // Datapath status inside the top, which the tests follow cycle by cycle
  assign sts_inj_count = dut.u_core.sts_inj_count;
  assign sts_tx_underrun = dut.u_core.sts_tx_underrun;
  assign sts_tx_discard = dut.u_core.sts_tx_discard;
  assign sts_oof = dut.u_core.sts_oof;
  assign sts_lof = dut.u_core.sts_lof;
  assign sts_oom = dut.u_core.sts_oom;
  assign sts_flip_oob = dut.u_core.sts_flip_oob;
  assign sts_fec_mode_tx = dut.u_core.sts_fec_mode_tx;
  assign sts_fec_mode_rx = dut.u_core.sts_fec_mode_rx;
  assign sts_fec_pending = dut.u_core.sts_fec_pending;
  assign sts_rs_corrected = dut.u_core.sts_rs_corrected;
  assign sts_rs_uncorrectable = dut.u_core.sts_rs_uncorrectable;

  // Run controls
  string test_name = "top";
  longint unsigned seed = 1;
  placement_e placement = PLACE_SPREAD;
  longint unsigned place_seed = 1;
  int jitter = 0;
  int offset = 0;
  int last_block = 2;
  longint watchdog = 0;
  real ber = 0.0;
  longint ber_seed = 1;
  int ber_first = 1;
  int ber_last = -1;
  int pattern_base = 0;
  string case_file = "";
  int case_block = 1;
  int lof_block = -1;
  // With lof_test the FAS stays errored until LOF is declared and its interrupt checked
  bit lof_test = 1'b0;
  longint burst_start = -1;
  int burst_length = 0;
  int client_drop = 0;
  longint reset_word = -1;
  // The far end drops drop_frames frames at its line word drop_word, so the receive MFAS jumps. The
  // receive line then comes from the far end in the mode of far_rs.
  longint drop_word = -1;
  int drop_frames = 0;
  bit far_end = 1'b0;
  // Some word of the received frames next to the jump must carry a correction of the aligned model
  bit expect_fixed_near = 1'b0;
  // Far-end restart: restart_words idle words on the receive line after frame 3 of restart_block, so the
  // receiver re-frames at another phase of the gearbox period. That block and the next are lost.
  int restart_block = -1;
  int restart_words = 0;
  int restart_sent = 0;
  longint restart_cycle = -1;
  bit restart_blind = 1'b0;
  longint restart_ignored = 0;
  int latency_before = -1;
  // Receive line idle for whole gearbox periods from frame 6 of a block (block, periods). The block's
  // span then outgrows the decode budget, so its readout starts before the decode has finished.
  localparam int PAUSE_WORD = 6 * CGF_FRAME_WORDS;
  int pause_block[2] = '{-1, -1};
  int pause_periods[2] = '{0, 0};
  bit pause_done[2] = '{1'b0, 1'b0};
  int pause_left = 0;
  // Register reset alone at this transmit line word, rst_n and presetn together at reset_word, and
  // the line loopback from the start
  longint preset_word = -1;
  // A second register reset alone at this transmit line word, after the first
  longint preset_word_b = -1;
  bit both_resets = 1'b0;
  bit line_loop = 1'b0;
  bit client_loop = 1'b0;
  // A far end already running RS feeds rx_line instead of our own transmitter, so the receiver joins RS
  // on the d = 63 announcement of its first agreed block
  bit far_rs = 1'b0;
  // A far end from the model in super-FEC feeds rx_line, and every word of a decoded block must be
  // the far end's client word
  bit far_sfec = 1'b0;
  longint sent_compared = 0;
  bit mode_reset = 1'b0;
  // reset_word counts receive line words, and the modes the datapath holds through rst_n alone
  bit reset_rx = 1'b0;
  int held_tx_mode = 0;
  int held_rx_mode = 0;
  int held_rx_prev = 0;
  int held_r5_words = 0;
  int held_r5_flagged = 0;
  int expect_flagged = -1;
  bit expect_clean = 1'b0;
  bit verbose = 1'b0;
  // Model rule set, 1 for the default reverting rules and 0 for none (CGF_RVT_* of the model)
  int reverting = 1;
  // Reverting events that the directed case must show in the model
  bit expect_full_group = 1'b0;
  bit expect_turnover = 1'b0;
  bit expect_last_veto = 1'b0;
  bit expect_undo = 1'b0;
  bit expect_differs = 1'b0;
  // Jitter as an offset sweeping between -J and +J instead of a draw per word
  bit jitter_wander = 1'b0;
  // Receive spans stretched by 2J: every block's word 0 at -J and its last input word at +J
  bit jitter_stretch = 1'b0;
  // No flip is ever out of bounds, so the sticky status must stay low
  longint flip_oob_cycles = 0;
  int print_limit = 100;
  // With a bit offset, time each info word from the line word that completes its aligned word instead
  // of the one that holds its first lane (a diagnostic switch, not used by the committed tests)

  // FEC mode requests (block, mode, lead), bypass over receive blocks, errored announcement bytes per block
  localparam int COMMIT_SLOT = 600;
  localparam int STATUS_SLOT = 100;
  localparam int STATUS_WORD = 1000;
  localparam int R5_WORDS = 1076;
  localparam int FROW_BYTES = CGF_ROW_LANES * CGF_LANE / 8;
  localparam int WORD_BYTES = CGF_WORD / 8;
  localparam int RS_WAYS = 16;
  int commit_block[4];
  int commit_mode[4];
  int commit_lead[4];
  bit commit_done[4];
  int commit_refused = 0;
  int expect_refused = 0;
  int ann_last_value = -1;
  int ann_last_frames = 0;
  int bypass_first = -1;
  int bypass_last = -1;
  int ann_errors = 0;
  int expect_switches = -1;
  bit expect_rs_8_9 = 1'b0;
  cgf_rng ann_rng;
  bit ann_hit[CGF_BLK_FRAMES];
  int ann_sent[longint];
  int ann_errored = 0;
  int tx_block_mode[longint];
  longint fec_rx_word = -1;
  int rx_mode_last = 0;
  int rx_switches = 0;
  int mode_checks = 0;
  longint first_rs_block = -1;
  int r5_flagged = 0;
  int r5_after_flagged = 0;
  bit fec_tally = 1'b0;
  int cw_errors[longint];

  // Directed case, array positions
  int case_row[$];
  int case_col[$];
  // Directed line errors, in line bits from the start of line_case_block
  string line_case_file = "";
  int line_case_block = -1;
  longint line_case_bits[$];
  int expect_miscorrect = 0;

  // Stimulus and models
  cgf_gearbox tx_gearbox;
  cgf_gearbox rx_gearbox;
  cgf_rng filler_rng;
  chandle model_tx;
  chandle model_rx;
  chandle raw_rx;
  chandle chan;

  longint cycle = 0;
  int epoch = 0;
  longint reset_cycle = 0;
  longint release_cycle = -1;
  int errors = 0;

  // Transmit side
  longint tx_slot = 0;
  longint tx_words = 0;
  bit req_history[REQ_HISTORY];
  longint first_accept = -1;
  longint first_tready = -1;
  longint xfer_cycle[longint];
  bit [511:0] sent_data[longint];
  bit [511:0] dut_tx_words[$];
  bit [511:0] model_tx_words[$];
  longint tx_compared = 0;
  int enc_latency = -1;
  longint enc_words = 0;
  longint tx_answered = 0;
  bit underrun_seen = 1'b0;

  // Channel
  bit [511:0] error_mask[longint];
  bit [511:0] link[$];
  longint injected = 0;

  // Receive side
  bit rx_locked = 1'b0;
  longint rx_words = 0;
  bit [511:0] rx_prev = '0;
  pending_t pending[$];
  bit acquiring = 1'b1;
  bit late_lock_reported = 1'b0;
  bit [511:0] exp_data[longint];
  bit exp_uncorr[longint];
  bit [511:0] raw_data[longint];
  longint model_words = 0;
  longint raw_words = 0;

  // Results
  block_stats_t stats[longint];
  longint words_checked = 0;
  longint words_oof_acquire = 0;
  longint words_lost_reset = 0;
  int latency_ref = -1;
  int latency_min = 1 << 30;
  int latency_max = -1;
  int latency_blocks = 0;
  longint release_to_accept = -1;

  // Every block result of the monitor is compared with the errors put on that block's code bits by
  // the channel and the injector, split by received value, and with the model's flip counts
  bit pm_check = 1'b0;
  int pm_tick_period = 0;
  chandle pm_errors;
  bit [15:0] inj_state = 16'hACE1;
  longint inj_words = 0;
  longint inj_bits = 0;
  bit [511:0] pm_received[$];
  bit [511:0] inj_expect[$];
  longint pm_result_cycle = -1;
  longint pm_last_out_cycle = -1;
  int pm_delay_min = 1 << 30;
  int pm_delay_max = -1;
  longint pm_last_out = -1;
  bit pm_taken[longint];
  int pm_results = 0;
  int pm_compared = 0;
  longint pm_ones = 0;
  longint pm_zeros = 0;
  longint pm_blk_ones = 0;
  longint pm_blk_zeros = 0;
  longint pm_blk_count = 0;
  longint pm_lat_ones_sum = 0;
  longint pm_lat_zeros_sum = 0;
  longint pm_lat_blocks_sum = 0;
  int pm_ticks = 0;

  // Each RS event of the monitor belongs to the next frame row of an RS block, in order
  bit pm_rs_check = 1'b0;
  int pm_rs_next = 0;
  int pm_rs_rows = 0;
  int pm_rs_undecoded = 0;
  bit pm_rs_event_dec = 1'b0;
  int pm_rs_heavy = 0;
  longint pm_rs_ones = 0;
  longint pm_rs_zeros = 0;
  longint pm_rs_symbols = 0;
  longint pm_rs_corr = 0;
  longint pm_rs_uncorr = 0;
  int pm_rs_block_rows[longint];
  int pm_rs_block_bad[longint];

  // Interval counts rebuilt from the events at the monitor, in the order of the PM registers, and the
  // SD and SF states that the model's corrected bits give
  localparam int PM_COUNTS = 8;
  localparam longint SFEC_CODE_BITS = 1039214;
  localparam longint RS_FROW_BITS = 32640;
  localparam logic [31:0] SD_THR_RESET = 32'h0041_8937;
  localparam logic [31:0] SF_THR_RESET = 32'h00C4_9BA5;
  longint pm_open[PM_COUNTS];
  longint pm_closed[PM_COUNTS];
  longint pm_open_bits = 0;
  longint pm_open_code = 0;
  int pm_intervals = 0;
  logic [31:0] sd_thr = SD_THR_RESET;
  logic [31:0] sf_thr = SF_THR_RESET;
  bit expect_sd_sf = 1'b0;
  bit ref_sd = 1'b0;
  bit ref_sf = 1'b0;
  int ref_sd_below = 0;
  int ref_sf_below = 0;
  int sd_changes[2];
  int sf_changes[2];


  // Word-level failures stop printing after print_limit, run-level ones always print
  task automatic fail(input string message, input bit loud = 1'b0);
    errors++;
    if (loud || errors <= print_limit)
      $display("FAIL: %s (%s, cycle %0d)", message, test_name, cycle);
  endtask

  function automatic longint key_of(input longint block);
    return longint'(epoch) * BLOCK_KEY + block;
  endfunction

  // Block 0 of a run or of the traffic after a reset is where the aligner acquires the frame, so it may
  // pass raw or decoded. The block hit by the FAS corruption is never decoded, and the next one may start
  // before the aligner is back in frame. Every other block must be decoded and match the model.
  function automatic block_class_e class_of(input longint block);
    if (block == 0) return CLASS_EITHER;
    if (paused(block)) return CLASS_RAW;
    if (restart_block >= 0 && (block == restart_block || block == restart_block + 1)) return CLASS_LOST;
    if (lof_test && block >= lof_block) begin
      // The frame after the first good FAS is in sync but out of multiframe
      longint resync_block = lof_restore_frame < 0 ? block : (lof_restore_frame + 1) / CGF_BLK_FRAMES;
      if (block <= resync_block) return CLASS_RAW;
      if (block == resync_block + 1) return CLASS_EITHER;
    end
    if (lof_block >= 0 && block == lof_block) return CLASS_RAW;
    if (lof_block >= 0 && block == lof_block + 1) return CLASS_EITHER;
    return CLASS_DECODED;
  endfunction

  function automatic int pause_cycles(input longint block);
    foreach (pause_block[i]) if (pause_block[i] >= 0 && block == pause_block[i]) return pause_periods[i] * CGF_GB_PERIOD;
    return 0;
  endfunction

  function automatic bit paused(input longint block);
    return pause_cycles(block) > 0;
  endfunction

  task automatic pause_args();
    string text;
    if ($value$plusargs("pause_a=%s", text) && $sscanf(text, "%d,%d", pause_block[0], pause_periods[0]) != 2)
      $fatal(1, "FAIL: +pause_a needs <block>,<periods>");
    if ($value$plusargs("pause_b=%s", text) && $sscanf(text, "%d,%d", pause_block[1], pause_periods[1]) != 2)
      $fatal(1, "FAIL: +pause_b needs <block>,<periods>");
    foreach (pause_block[i])
      if (pause_block[i] == 0 || pause_periods[i] < 0) $fatal(1, "FAIL: pause in block 0 or of a negative length");
    if (!$test$plusargs("watchdog=")) watchdog += pause_cycles(pause_block[0]) + pause_cycles(pause_block[1]);
  endtask

  task automatic touch_stats(input longint key);
    block_stats_t fresh;
    if (stats.exists(key)) return;
    fresh = '{default: 0};
    fresh.last_in = -1;
    fresh.first_out = -1;
    fresh.model_uncorr = -1;
    stats[key] = fresh;
  endtask

  // Plusargs
  task automatic read_args();
    string text;
    read_run_args(test_name, seed, placement, place_seed, last_block, ber, ber_seed, ber_first, ber_last, reset_word,
                  preset_word);
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("preset_word_b=%d", preset_word_b));
    void'($value$plusargs("pattern_base=%d", pattern_base));
    if ($value$plusargs("case=%s", text)) case_file = text;
    if ($value$plusargs("line_case=%s", text)) line_case_file = text;
    void'($value$plusargs("line_case_block=%d", line_case_block));
    void'($value$plusargs("expect_miscorrect=%d", expect_miscorrect));
    void'($value$plusargs("case_block=%d", case_block));
    void'($value$plusargs("lof_block=%d", lof_block));
    lof_test = $test$plusargs("lof_test") && lof_block >= 0;
    void'($value$plusargs("burst_start=%d", burst_start));
    void'($value$plusargs("burst_length=%d", burst_length));
    void'($value$plusargs("client_drop=%d", client_drop));
    void'($value$plusargs("restart_block=%d", restart_block));
    void'($value$plusargs("restart_words=%d", restart_words));
    both_resets = $test$plusargs("both_resets");
    line_loop = $test$plusargs("line_loop");
    client_loop = $test$plusargs("client_loop");
    far_rs = $test$plusargs("far_rs");
    if ($value$plusargs("drop=%s", text) && $sscanf(text, "%d,%d", drop_word, drop_frames) != 2)
      $fatal(1, "FAIL: drop %s is not word,frames", text);
    far_sfec = $test$plusargs("far_sfec");
    far_end = far_rs || far_sfec || drop_word >= 0;
    expect_fixed_near = $test$plusargs("expect_fixed_near");
    if (drop_word >= 0 && (offset != 0 || client_loop || line_loop || restart_block >= 0 || reset_word >= 0))
      $fatal(1, "FAIL: drop runs alone, without offset, loopback, restart or reset");
    mode_reset = $test$plusargs("mode_reset");
    reset_rx = $test$plusargs("reset_rx");
    void'($value$plusargs("expect_flagged=%d", expect_flagged));
    expect_clean = $test$plusargs("expect_clean");
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("reverting=%d", reverting));
    expect_full_group = $test$plusargs("expect_full_group");
    expect_turnover = $test$plusargs("expect_turnover");
    expect_last_veto = $test$plusargs("expect_last_veto");
    expect_undo = $test$plusargs("expect_undo");
    expect_differs = $test$plusargs("expect_differs");
    jitter_wander = $test$plusargs("jitter_wander");
    jitter_stretch = $test$plusargs("jitter_stretch");
    void'($value$plusargs("print_limit=%d", print_limit));
    read_fec_args();
    fec_tally = commit_block[0] >= 0 || far_rs;
    if (offset < 0 || offset > 511) $fatal(1, "FAIL: offset %0d outside 0..511", offset);
    if (jitter > CGF_JITTER) $fatal(1, "FAIL: jitter %0d above CGF_JITTER", jitter);
    if (!$value$plusargs("watchdog=%d", watchdog))
      watchdog = (longint'(last_block) + 5) * CGF_BLK_WORDS * CGF_GB_PERIOD / CGF_GB_WORDS
          + 4 * CGF_D_RX + (reset_word >= 0 ? 2 * CGF_D_RX + reset_word * 2 : 0);
  endtask

  task automatic read_case();
    int fd;
    int row;
    int col;
    string line;
    if (case_file == "") return;
    fd = $fopen(case_file, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open case file %s", case_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", row, col) == 2) begin
        case_row.push_back(row);
        case_col.push_back(col);
      end
    end
    $fclose(fd);
    if (case_row.size() == 0) $fatal(1, "FAIL: case file %s holds no positions", case_file);
  endtask

  task automatic read_line_case();
    int fd;
    longint line_bit;
    string line;
    if (line_case_file == "") return;
    fd = $fopen(line_case_file, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open case file %s", line_case_file);
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d", line_bit) == 1) line_case_bits.push_back(line_bit);
    end
    $fclose(fd);
    if (line_case_bits.size() == 0) $fatal(1, "FAIL: case file %s holds no line bits", line_case_file);
  endtask

  // The case alone through the reference decoder, so a change of the model rules that takes away the
  // events a test was built for fails the test instead of leaving it checking nothing
  task automatic check_case();
    int flagged;
    if (case_file == "") return;
    cgf_top_case_clear();
    foreach (case_row[i]) cgf_top_case_add(case_row[i], case_col[i]);
    flagged = cgf_top_case_run(reverting);
    $display(
        "%s case: %0d undos, %0d tentative records, %0d full groups, %0d record turnovers, %0d vetoes in the last pass, %0d marks, %0d flips, flagged %0d, differs with reverting off %0d",
        test_name, cgf_top_case_events(CASE_UNDOS), cgf_top_case_events(CASE_RECORDS),
        cgf_top_case_events(CASE_FULL_GROUPS), cgf_top_case_events(CASE_TURNOVERS),
        cgf_top_case_events(CASE_LAST_VETOES), cgf_top_case_events(CASE_MARKS),
        cgf_top_case_events(CASE_FLIPS), flagged, cgf_top_case_events(CASE_DIFFERS));
    if (expect_full_group && cgf_top_case_events(CASE_FULL_GROUPS) == 0)
      fail("case has no column group with three undos and three new flips in every lane", 1'b1);
    if (expect_turnover && cgf_top_case_events(CASE_TURNOVERS) == 0)
      fail("case has no group whose new records are written while its old ones are undone", 1'b1);
    if (expect_last_veto && cgf_top_case_events(CASE_LAST_VETOES) == 0)
      fail("case has no column vetoed in the last column pass", 1'b1);
    if (expect_undo && cgf_top_case_events(CASE_UNDOS) == 0) fail("case has no undo", 1'b1);
    if (expect_differs && cgf_top_case_events(CASE_DIFFERS) == 0)
      fail("case decodes the same with reverting off", 1'b1);
  endtask

  // Fresh models for a run or for the traffic after a reset
  task automatic start_epoch();
    if (model_tx != null) cgf_dpi_tx_free(model_tx);
    if (model_rx != null) cgf_dpi_rx_free(model_rx);
    if (raw_rx != null) cgf_top_raw_free(raw_rx);
    if (chan != null) cgf_dpi_chan_free(chan);
    model_tx = cgf_dpi_tx_new();
    model_rx = cgf_dpi_rx_new(reverting, 7);
    if (epoch > 0 && !both_resets) begin
      cgf_dpi_tx_hold(model_tx, held_tx_mode);
      cgf_dpi_rx_hold(model_rx, held_rx_mode, held_rx_prev);
    end
    raw_rx = cgf_top_raw_new();
    align_start();
    pm_epoch();
    chan = cgf_dpi_chan_new(seed, 0.0);
    if (burst_start >= 0 && burst_length > 0)
      cgf_dpi_chan_burst(chan, burst_start, burst_length, 1);

    tx_slot  = 0;
    tx_words = 0;
    foreach (req_history[i]) req_history[i] = 1'b0;
    first_accept = -1;
    first_tready = -1;
    xfer_cycle.delete();
    sent_data.delete();
    dut_tx_words.delete();
    model_tx_words.delete();
    underrun_seen = 1'b0;
    error_mask.delete();
    link.delete();
    rx_locked = 1'b0;
    rx_words  = 0;
    words_lost_reset += pending.size();
    pending.delete();
    acquiring = 1'b1;
    late_lock_reported = 1'b0;
    exp_data.delete();
    exp_uncorr.delete();
    raw_data.delete();
    model_words = 0;
    raw_words   = 0;
  endtask

  // Receive side of the regenerator model on the receive line (cgf_top_dpi.c). It has its own aligner,
  // so it follows a jump of the receive MFAS, which the position model above cannot.
  import "DPI-C" function chandle cgf_top_align_new(
    input int reverting,
    input int iterations
  );
  import "DPI-C" function void cgf_top_align_free(input chandle align);
  import "DPI-C" function int cgf_top_align_push(
    input chandle align,
    input bit [511:0] line,
    output int in_frame,
    output int in_mf
  );
  import "DPI-C" function int cgf_top_align_pop(
    input chandle align,
    output bit [511:0] data,
    output bit sof,
    output bit uncorr,
    output bit oof,
    output bit nosync
  );

  chandle align_rx = null;
  bit [511:0] align_prev = '0;
  bit [511:0] model_held = '0;
  bit align_in_mf = 1'b0;
  bit align_synced = 1'b0;
  longint align_oom[$];
  int align_oom_count = 0;

  // Drop tests: the aligned model's words and flags by info word, and what the comparison found
  bit [511:0] al_data[longint];
  bit [3:0] al_flags[longint];
  longint al_words = 0;
  longint al_checked = 0;
  longint al_fixed_near = 0;
  longint al_oof_split = 0;
  longint al_oof_first_lane = 0;

  task automatic align_start();
    if (align_rx != null) cgf_top_align_free(align_rx);
    align_rx = null;
    if (!line_check) align_rx = cgf_top_align_new(reverting, 7);
    align_prev = '0;
    model_held = '0;
    align_in_mf = 1'b0;
    align_synced = 1'b0;
    align_oom.delete();
    al_data.delete();
    al_flags.delete();
    al_words = 0;
  endtask

  // A link word on its way into the models. The aligned model takes it as rx_line will carry it. Until
  // the first block start in frame and in multiframe, the position model is told the sync of each
  // block start, so that it holds the previous block mode as the design does after a reset. At a bit
  // offset the aligner completes a frame word only with the next line word, so there the position
  // model takes each word one word late.
  task automatic rx_model_push(input bit [511:0] cur);
    int sync = 0;
    longint index = tx_words;
    bit [511:0] word = cur;
    if (align_rx != null) begin
      int in_frame;
      int in_mf;
      bit [511:0] seen = offset == 0 ? cur : (align_prev << (CGF_WORD - offset)) | (cur >> offset);
      bit [511:0] data;
      bit sof;
      bit uncorr;
      bit oof;
      bit nosync;
      sync = cgf_top_align_push(align_rx, seen, in_frame, in_mf);
      align_prev = cur;
      if (align_in_mf && in_mf == 0) begin
        align_oom.push_back(index);
        align_oom_count++;
      end
      align_in_mf = in_mf != 0;
      while (cgf_top_align_pop(align_rx, data, sof, uncorr, oof, nosync) != 0) begin
        al_data[al_words]  = data;
        al_flags[al_words] = {nosync, oof, uncorr, sof};
        al_words++;
      end
    end
    if (offset > 0) begin
      word = model_held;
      model_held = cur;
      if (index == 0) return;
      index--;
    end
    if (align_rx != null && !align_synced && index % CGF_BLK_WORDS == 0) begin
      cgf_dpi_rx_start_sync(model_rx, sync);
      if (sync != 0) begin
        align_synced = 1'b1;
        if (epoch > 0)
          $display("%s first block start in frame and in multiframe after the reset: block %0d", test_name,
                   index / CGF_BLK_WORDS);
        else $display("%s first block start in frame and in multiframe: block %0d", test_name, index / CGF_BLK_WORDS);
      end
      if (sync != 0 && drop_word < 0) begin
        cgf_top_align_free(align_rx);
        align_rx = null;
      end
    end
    cgf_dpi_rx_push(model_rx, word);
  endtask

  // Errors of one block, placed at their line bits
  task automatic add_error(input longint bit_pos);
    longint word = bit_pos / CGF_WORD;
    bit [511:0] mask = '0;
    mask[CGF_WORD-1-int'(bit_pos%CGF_WORD)] = 1'b1;
    if (error_mask.exists(word)) error_mask[word] ^= mask;
    else error_mask[word] = mask;
    injected++;
  endtask

  task automatic add_block_errors(input longint block);
    longint base = block * BLOCK_LINE_BITS;
    if (ber > 0.0 && block >= ber_first && block <= ber_last) begin
      int count = cgf_top_block_errors(ber_seed, int'(block - ber_first) + pattern_base, ber);
      for (int i = 0; i < count; i++) add_error(base + cgf_top_block_error_bit(i));
    end
    if (block == line_case_block) foreach (line_case_bits[i]) add_error(base + line_case_bits[i]);
    if (block == case_block) begin
      foreach (case_row[i]) begin
        longint line_bit = cgf_top_line_bit(case_row[i], case_col[i]);
        if (line_bit < 0)
          $fatal(1, "FAIL: case position (%0d, %0d) is not a code bit", case_row[i], case_col[i]);
        add_error(base + line_bit);
      end
    end
  endtask

  // Transmit line word through the channel and into the models
  task automatic channel_word(input bit [511:0] line);
    bit [511:0] hit;
    bit [511:0] data;
    bit sof;
    bit uncorr;
    longint frame = tx_words / CGF_FRAME_WORDS;

    if (tx_words % CGF_BLK_WORDS == 0) add_block_errors(tx_words / CGF_BLK_WORDS);
    injected += cgf_dpi_chan_apply(chan, line, hit);
    if (error_mask.exists(tx_words)) begin
      hit ^= error_mask[tx_words];
      error_mask.delete(tx_words);
    end

    // Six bad FAS in a row from frame 1 of the block
    if (lof_test && lof_stage >= LOF_RESTORE && lof_restore_frame < 0 && tx_words % CGF_FRAME_WORDS == 0 &&
        frame > CGF_BLK_FRAMES * lof_block + 6)
      lof_restore_frame = frame;
    if (lof_block >= 0 && tx_words % CGF_FRAME_WORDS == 0 && frame >= CGF_BLK_FRAMES * lof_block + 1 &&
        (frame <= CGF_BLK_FRAMES * lof_block + 6 || (lof_test && lof_restore_frame < 0)))
    begin
      hit[511-:CGF_FAS_BITS] = ~hit[511-:CGF_FAS_BITS];
      injected += CGF_FAS_BITS;
    end

    fec_channel(line, hit);
    rx_model_push(hit);
    cgf_top_raw_push(raw_rx, hit);
    while (cgf_dpi_rx_pop(
        model_rx, data, sof, uncorr
    ) != 0) begin
      longint block = model_words / CGF_BLK_INFO_WORDS;
      if (model_words % CGF_BLK_INFO_WORDS == 0) begin
        int blk_uncorr;
        int ones;
        int zeros;
        touch_stats(key_of(block));
        if (cgf_dpi_rx_result(model_rx, int'(block), blk_uncorr, ones, zeros) != 0)
          fail($sformatf("model has no result for block %0d", block));
        stats[key_of(block)].model_uncorr = blk_uncorr;
        stats[key_of(block)].model_ones   = ones;
        stats[key_of(block)].model_zeros  = zeros;
      end
      if (sof != (model_words % CGF_FRAME_INFO_WORDS == 0))
        fail($sformatf("model frame start at word %0d", model_words));
      exp_data[model_words]   = data;
      exp_uncorr[model_words] = uncorr;
      model_words++;
    end
    while (cgf_top_raw_pop(
        raw_rx, data
    ) != 0) begin
      raw_data[raw_words] = data;
      raw_words++;
    end
    if (!line_check) link.push_back(hit);
    if (far_end) cgf_top_pm_push(pm_errors, line, hit);
    else pm_received.push_back(hit);
  endtask

  // Client loopback state: the far-end transmitter, the receive words in output order and the
  // place in them of the next word the framer must take
  chandle far_tx = null;
  longint far_slot = 0;
  int far_block_mode[longint];
  bit [512:0] rx_history[$];
  longint rx_history_base = 0;
  longint loop_next = -1;
  longint loop_words = 0;
  bit loop_xfer_prev = 1'b0;

  longint far_words = 0;

  function automatic bit [511:0] far_line();
    if (far_tx == null) begin
      far_tx = cgf_dpi_tx_new();
      if (far_rs) cgf_dpi_tx_hold(far_tx, 1);
    end
    if (drop_word >= 0 && far_words == drop_word)
      for (int k = 0; k < drop_frames * CGF_FRAME_WORDS; k++) void'(far_next());
    far_words++;
    return far_next();
  endfunction

  function automatic bit [511:0] far_next();
    bit [511:0] line;
    while (cgf_dpi_tx_pop(far_tx, line) == 0) begin
      bit [511:0] word = client_word(seed + 404, far_slot);
      int slot = int'(far_slot % CGF_FRAME_INFO_WORDS);
      void'(cgf_dpi_tx_push(far_tx, word, slot == 0));
      if (far_slot % CGF_BLK_INFO_WORDS == 0) far_block_mode[far_slot/CGF_BLK_INFO_WORDS] = cgf_dpi_tx_mode(far_tx);
      if (slot == 0) word[511-:56] = {CGF_FAS, 8'(far_slot / CGF_FRAME_INFO_WORDS)};
      if (slot == 0) word[CGF_WORD-1-8*CGF_ANN_BYTE-:8] = 8'(cgf_dpi_tx_announce(far_tx));
      // After a drop the far end's slots no longer line up with the received words
      if (drop_word < 0) sent_data[far_slot] = word;
      far_slot++;
    end
    return line;
  endfunction

  // A slot of the framer in client loopback. Once a frame-start word from the receive side is in
  // slot 0, every slot must carry the next receive word, so the loop runs at full rate.
  task automatic loop_slot(input bit [511:0] word, input int slot);
    bit [511:0] mask = '1;
    mask[511-:56] = '0;
      if (slot == 0) mask[CGF_WORD-1-8*CGF_ANN_BYTE-:8] = '0;
    if (loop_next < 0 && slot == 0 && (word & mask) != 0) begin
      foreach (rx_history[i])
        if (rx_history[i][512] && (rx_history[i][511:0] & mask) == (word & mask)) begin
          loop_next = rx_history_base + i;
          break;
        end
    end
    if (loop_next < 0) return;
    if (loop_next - rx_history_base >= rx_history.size()) begin
      fail($sformatf("client loopback slot %0d ahead of the receive words", tx_slot));
      return;
    end
    begin
      bit [512:0] want = rx_history[loop_next-rx_history_base];
      if (want[512] != (slot == 0) || (want[511:0] & (slot == 0 ? mask : '1)) != (word & (slot == 0 ? mask : '1)))
        fail($sformatf("client loopback slot %0d does not carry receive word %0d", tx_slot, loop_next));
    end
    loop_next++;
    loop_words++;
    while (rx_history.size() > 0 && rx_history_base < loop_next - 1) begin
      void'(rx_history.pop_front());
      rx_history_base++;
    end
  endtask

  // Client loopback set once the datapath runs (loop_switch). The client offers its frame-start word
  // from power-up and holds it, LOOP_CTRL is written to 2 eight cycles after the release, and the line
  // sends no request up to the first gearbox period that opens eight cycles after CLIENT reaches the
  // datapath. The held word must never reach a slot.
  localparam int LOOP_SWITCH_WAIT = 8;
  bit loop_switch = $test$plusargs("client_loop") && $test$plusargs("loop_switch");
  bit loop_requests_on = 1'b0;
  longint loop_switch_seen = -1;

  task automatic loop_switch_step();
    if (!loop_switch || loop_requests_on) return;
    if (release_cycle >= 0 && cycle == release_cycle + LOOP_SWITCH_WAIT)
      void'(apb_push(1'b1, REG_LOOP_CTRL, 32'h2));
    if (loop_switch_seen < 0 && dut.u_core.loop_client_en) loop_switch_seen = cycle;
    if (loop_switch_seen >= 0 && cycle >= loop_switch_seen + LOOP_SWITCH_WAIT && tx_gearbox.period_start() &&
        tx_gearbox.next_cycle == cycle + 1)
      loop_requests_on = 1'b1;
  endtask

  task automatic loop_port_ignored(input bit [511:0] word);
    bit [511:0] mask = '1;
    mask[511-:56] = '0;
    mask[CGF_WORD-1-8*CGF_ANN_BYTE-:8] = '0;
    if ((word & mask) == (client_word(seed, 0) & mask))
      fail($sformatf("client loopback slot %0d carries the s_axis word", tx_slot));
  endtask

  // Transmit side: requests, client transfers, line words
  task automatic sample_tx();
    bit [511:0] model_line;

    req_history[cycle%REQ_HISTORY] = tx_line_req && rst_n;
    if (!rst_n || (mode_reset && epoch > 0)) return;

    if (client_loop) begin
      if (dut.u_core.txf_info_valid && !loop_xfer_prev) underrun_seen = 1'b1;
      loop_xfer_prev = dut.u_core.loop_s_tvalid && dut.u_core.loop_s_tready;
      if (dut.u_core.txf_info_valid) begin
        int slot = int'(tx_slot % CGF_FRAME_INFO_WORDS);
        if (first_tready < 0) first_tready = cycle - 1;
        xfer_cycle[tx_slot] = cycle - 1;
        void'(cgf_dpi_tx_push(model_tx, dut.u_core.txf_info_data, slot == 0));
        fec_tx_pushed(tx_slot);
        loop_slot(dut.u_core.txf_info_data, slot);
        loop_port_ignored(dut.u_core.txf_info_data);
        tx_slot++;
      end
    end else if (s_axis_tready) begin
      bit [511:0] word = s_axis_tvalid ? s_axis_tdata : '0;
      int slot = int'(tx_slot % CGF_FRAME_INFO_WORDS);
      if (first_tready < 0) first_tready = cycle;
      if (s_axis_tvalid) begin
        if (s_axis_tuser[0] != (slot == 0))
          fail($sformatf("driver offered slot %0d with a wrong frame start", tx_slot));
        xfer_cycle[tx_slot] = cycle;
      end else begin
        underrun_seen = 1'b1;
        int_event(6, cycle - INT_SLACK, cycle + INT_SLACK + 2);
      end
      void'(cgf_dpi_tx_push(model_tx, word, slot == 0));
      fec_tx_pushed(tx_slot);
      if (slot == 0) word[511-:56] = {CGF_FAS, 8'(tx_slot / CGF_FRAME_INFO_WORDS)};
      if (slot == 0) word[CGF_WORD-1-8*CGF_ANN_BYTE-:8] = 8'(ann_sent[tx_slot/CGF_FRAME_INFO_WORDS]);
      if (!far_end) sent_data[tx_slot] = word;
      tx_slot++;
    end

    if (tx_line_valid) begin
      longint req_cycle = cycle - CGF_D_TX;
      int lane;
      int slot = frame_word_slot(int'(tx_words % CGF_FRAME_WORDS), lane);
      // A word nobody asked for is reported and kept off the line, so later words stay in step
      if (req_cycle < 0 || !req_history[req_cycle%REQ_HISTORY]) begin
        fail("tx_line_valid with no request CGF_D_TX cycles earlier");
        return;
      end
      if (first_accept < 0) begin
        first_accept = req_cycle;
        release_to_accept = req_cycle - release_cycle;
        if (first_tready != first_accept)
          fail($sformatf(
               "first accepted request at cycle %0d but first s_axis_tready at %0d",
               first_accept,
               first_tready
               ));
      end
      if (slot >= 0) begin
        longint n = (tx_words / CGF_FRAME_WORDS) * CGF_FRAME_INFO_WORDS + slot;
        if (xfer_cycle.exists(n)) begin
          int latency = int'(cycle - xfer_cycle[n]);
          if (enc_latency < 0) enc_latency = latency;
          if (latency != enc_latency)
            fail($sformatf(
                 "encoder latency %0d for slot %0d, earlier words took %0d", latency, n, enc_latency
                 ));
          if (latency > ENC_LATENCY_LIMIT)
            fail($sformatf("encoder latency %0d above %0d", latency, ENC_LATENCY_LIMIT));
          enc_words++;
          xfer_cycle.delete(n);
        end
      end
      dut_tx_words.push_back(tx_line_data);
      inj_expect.push_back(inj_word());
      channel_word(client_loop || far_end ? far_line() : tx_line_data);
      if (line_loop) loop_rx(cycle);
      tx_words++;
      tx_answered++;
    end else if (first_accept >= 0 && cycle - CGF_D_TX >= first_accept &&
                 req_history[(cycle-CGF_D_TX)%REQ_HISTORY]) begin
      fail($sformatf("request at cycle %0d got no line word", cycle - CGF_D_TX));
    end

    // Framed line words against the model transmitter
    while (cgf_dpi_tx_pop(model_tx, model_line) != 0) model_tx_words.push_back(model_line);
    while (dut_tx_words.size() > 0 && model_tx_words.size() > 0) begin
      bit [511:0] seen = dut_tx_words.pop_front();
      bit [511:0] want = model_tx_words.pop_front();
      bit [511:0] inj = inj_expect.size() > 0 ? inj_expect.pop_front() : '0;
      if (pm_received.size() > 0) cgf_top_pm_push(pm_errors, want, pm_received.pop_front());
      if (seen != (want ^ inj))
        fail($sformatf(
             "tx line word %0d differs from the model, first at bit %0d",
             tx_compared,
             first_diff(
                 seen, want ^ inj
             )
             ));
      tx_compared++;
    end
  endtask

  // One output word against the model's corrected word and the raw received word
  task automatic check_word(input longint n, input bit [511:0] data, input bit [2:0] user);
    longint block = n / CGF_BLK_INFO_WORDS;
    longint key = key_of(block);
    block_class_e kind = class_of(block);
    bit decoded_ok;
    bit raw_ok;
    int want = 0;

    touch_stats(key);
    if (restart_blind && block > restart_block + 1) begin
      restart_blind = 1'b0;
      latency_before = latency_ref;
      latency_ref = -1;
      latency_min = 1 << 30;
      latency_max = -1;
    end
    if (!exp_data.exists(n) || !raw_data.exists(n)) begin
      fail($sformatf("no model expectation for info word %0d", n));
      return;
    end
    if (user[0] != (n % CGF_FRAME_INFO_WORDS == 0))
      fail($sformatf("info word %0d frame start flag %0b", n, user[0]));
    if (user[2] && !user[1]) fail($sformatf("info word %0d out of frame but not flagged", n));

    decoded_ok = data == exp_data[n] && user[1] == exp_uncorr[n];
    raw_ok = data == raw_data[n] && user[1];
    if (drop_word >= 0) check_aligned(n, data, user);
    else case (kind)
      CLASS_DECODED: begin
        if (user[2]) fail($sformatf("info word %0d of block %0d out of frame", n, block));
        if (!decoded_ok)
          fail($sformatf(
               "info word %0d of block %0d: flag %0b (model %0b), %0d bits differ from the model, %0d from the raw word",
               n,
               block,
               user[1],
               exp_uncorr[n],
               $countones(
                   data ^ exp_data[n]
               ),
               $countones(
                   data ^ raw_data[n]
               )
               ));
      end
      CLASS_RAW: begin
        if (!raw_ok)
          fail($sformatf(
               "info word %0d of undecoded block %0d: flag %0b, first difference from raw at bit %0d",
               n,
               block,
               user[1],
               first_diff(
                   data, raw_data[n]
               )
               ));
      end
      default: begin
        if (decoded_ok && !raw_ok) want = 1;
        if (raw_ok && !decoded_ok) want = 2;
        if (!decoded_ok && !raw_ok)
          fail($sformatf(
               "info word %0d of block %0d matches neither the decoded nor the raw word", n, block
               ));
        if (want != 0 && stats[key].status != 0 && stats[key].status != want)
          fail($sformatf("block %0d mixes decoded and raw words at info word %0d", block, n));
        if (want != 0) stats[key].status = want;
      end
    endcase

    stats[key].out_words++;
    if (user[1]) stats[key].flagged++;
    fec_word(n, user[1]);
    if (user[2]) stats[key].oof_words++;
    stats[key].dut_flips += $countones(data ^ raw_data[n]);
    stats[key].model_flips += $countones(exp_data[n] ^ raw_data[n]);
    if (exp_uncorr[n]) stats[key].model_flagged++;
    if (sent_data.exists(n)) begin
      stats[key].residual += $countones(data ^ sent_data[n]);
      stats[key].model_residual += $countones(exp_data[n] ^ sent_data[n]);
      if (kind == CLASS_DECODED) sent_compared++;
    end else if (far_sfec && kind == CLASS_DECODED) fail($sformatf("no far-end word for info word %0d", n));
    words_checked++;

    if (n % CGF_BLK_INFO_WORDS == CGF_BLK_INFO_WORDS - 1) begin
      pm_last_out = key;
      pm_last_out_cycle = cycle;
      if (drop_word < 0) int_block_out(block, key);
    end
    if (n % CGF_BLK_INFO_WORDS == 0) begin
      stats[key].first_out = cycle;
      if (drop_word < 0) fec_block_out(block);
      // The paused block's words keep their delay, so its latency drops by exactly the pause
      if (stats[key].last_in >= 0 && paused(block)) begin
        if (jitter == 0 && latency_ref >= 0 && cycle - stats[key].last_in != latency_ref - pause_cycles(block))
          fail($sformatf("block %0d latency %0d with a pause of %0d cycles, expected %0d", block,
                         cycle - stats[key].last_in, pause_cycles(block), latency_ref - pause_cycles(block)));
      end else if (stats[key].last_in >= 0) begin
        int latency = int'(cycle - stats[key].last_in);
        latency_blocks++;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        if (latency_ref < 0) latency_ref = latency;
        if (latency > LATENCY_LIMIT)
          fail($sformatf("block %0d latency %0d above %0d", block, latency, LATENCY_LIMIT));
        if (jitter == 0 && latency != latency_ref)
          fail($sformatf(
               "block %0d latency %0d, earlier blocks took %0d", block, latency, latency_ref));
        if (jitter > 0 && latency_max - latency_min > 4 * jitter)
          fail($sformatf("block latency spread %0d..%0d wider than 4J", latency_min, latency_max));
        if (jitter_stretch && latency != stretch_latency())
          fail($sformatf("block %0d latency %0d with its span stretched by 2J, expected %0d", block, latency,
                         stretch_latency()));
      end
    end
  endtask

  // After a receive MFAS jump the design's blocks no longer start where the position model's do, so
  // every word is checked against the aligned model: data, not-corrected flag and, where the two
  // readings of the interface page agree, the out-of-frame flag. That flag follows the aligner at the
  // word's first lane by the port table and every lane's sync by the buffer stream, and where the two
  // differ we only count which one the design follows.
  task automatic check_aligned(input longint n, input bit [511:0] data, input bit [2:0] user);
    bit [3:0] flags;
    int frame = int'(n / CGF_FRAME_INFO_WORDS);
    int jump = int'(drop_word / CGF_FRAME_WORDS);
    if (!al_data.exists(n)) begin
      fail($sformatf("no aligned model word for info word %0d", n));
      return;
    end
    flags = al_flags[n];
    al_checked++;
    if (flags[0] != user[0] || flags[0] != (n % CGF_FRAME_INFO_WORDS == 0))
      fail($sformatf("info word %0d: frame start %0b, aligned model %0b", n, user[0], flags[0]));
    if (data != al_data[n] || user[1] != flags[1])
      fail($sformatf(
           "info word %0d (received frame %0d, block %0d): flag %0b (model %0b), %0d bits differ from the aligned model, %0d from the raw word",
           n, frame, n / CGF_BLK_INFO_WORDS, user[1], flags[1], $countones(data ^ al_data[n]),
           $countones(data ^ raw_data[n])));
    if (flags[2] == flags[3] && user[2] != flags[2])
      fail($sformatf("info word %0d: out of frame %0b, aligned model %0b", n, user[2], flags[2]));
    if (flags[2] != flags[3]) begin
      al_oof_split++;
      if (user[2] == flags[2]) al_oof_first_lane++;
    end
    if (frame >= jump - 2 && frame < jump + 10 && al_data[n] != raw_data[n]) al_fixed_near++;
  endtask

  // Line mode: the receive side of the regenerator model takes every line word the design takes, from
  // the first word after reset, so every m_axis word is checked against it in order and in time, with
  // acquisition, slips and restarts. The far end comes from cgf_top_far.c.
  typedef struct {
    bit [511:0] data;
    int flags;
    int index;
    int block;
    longint line;
    longint due;
    int fixed;
  } line_word_t;

  typedef struct {
    int block;
    int first_mfas;
    int uncorr;
    int ones;
    int zeros;
    longint out_cycle;
  } line_block_t;

  bit line_check = 1'b0;
  int far_mfas = -1;
  chandle far_line_h = null;
  chandle line_chan = null;
  chandle line_rx = null;
  int far_drop_frame = -1;
  int far_drop_count = 0;
  int far_drop_b_frame = -1;
  int far_drop_b_count = 0;
  // FEC mode of the far end from its frame 0, and a change it asks for at one of its blocks
  int far_fec = 0;
  int far_request_block = -1;
  int far_request_mode = 0;
  int far_request_lead = 0;
  int restart_frame[4] = '{-1, -1, -1, -1};
  int restart_bit[4];
  int restart_mfas[4];
  int restart_phase[4];
  int restarts = 0;
  real line_ber = 0.0;
  int line_ber_frame = 0;
  bit clean_fas = 1'b0;
  longint line_frames = 0;
  int expect_refused_min = 0;
  int expect_decoded_min = 0;
  int expect_first_mfas = -1;
  int line_tick_delay = -1;

  longint line_words = 0;
  longint line_cycle[longint];
  line_word_t line_exp[$];
  longint line_last_due = -1;
  longint line_last_line = -1;
  longint line_checked_line = -1;
  longint line_checked = 0;
  longint line_flagged = 0;
  longint line_oof_split = 0;
  longint line_oof_first_lane = 0;
  int line_blocks = 0;
  int line_block_words[int];
  int line_block_flagged[int];
  int line_block_bad[int];
  int line_block_mfas[int];
  int line_block_slot[int];
  int line_block_decoded[int];
  int line_refused = 0;
  int line_decoded = 0;
  line_block_t line_pm_exp[$];
  line_block_t line_pm_done[$];
  int line_pm_compared = 0;
  bit line_in_frame = 1'b0;
  bit line_in_mf = 1'b0;
  int line_frame_losses = 0;
  int line_mf_losses = 0;
  int line_hits = 0;
  longint line_tick_at = -1;
  int line_tick_tags[4] = '{-1, -1, -1, -1};
  bit line_tick_done = 1'b0;
  localparam int LINE_TICK_REGS[4] = '{'h100, 'h104, 'h108, 'h10C};

  // FEC_CTRL.BYPASS set bypass_after cycles after the block start of MFAS bypass_on and cleared as long
  // after the one of MFAS bypass_off. The model's aligner takes the bypass of the last FEC_CTRL write done
  // at every block start. The design takes it a few cycles later, so no write may land within
  // BYPASS_GUARD cycles of a block start.
  localparam int BYPASS_GUARD = 16;
  int bypass_on_mfas = -1;
  int bypass_off_mfas = -1;
  int bypass_after = 200;
  longint bypass_set_at = -1;
  longint bypass_clear_at = -1;
  bit line_bypass = 1'b0;
  longint line_starts[$];
  longint fec_ctrl_done[$];
  int line_block_model_words[int];
  int line_block_fixed[int];
  int line_block_fixed_equal[int];
  int line_block_bad_unflagged[int];

  // Two blocks in a row without a slot, from the one of MFAS noslot_mfas. The first must be an RS block
  // after an RS block, out of bypass, with words the model corrects. The second must be in noslot_mode
  // and noslot_bypass.
  int noslot_mfas = -1;
  int noslot_mode = -1;
  int noslot_bypass = -1;

  task automatic line_args();
    string text;
    string names[4] = '{"far_restart_a=%s", "far_restart_b=%s", "far_restart_c=%s", "far_restart_d=%s"};
    line_check = $value$plusargs("far_mfas=%d", far_mfas);
    if (!line_check) return;
    if ($value$plusargs("far_drop=%s", text) && $sscanf(text, "%d,%d", far_drop_frame, far_drop_count) != 2)
      $fatal(1, "FAIL: far_drop %s is not frame,frames", text);
    if ($value$plusargs("far_drop_b=%s", text) && $sscanf(text, "%d,%d", far_drop_b_frame, far_drop_b_count) != 2)
      $fatal(1, "FAIL: far_drop_b %s is not frame,frames", text);
    void'($value$plusargs("far_fec=%d", far_fec));
    if ($value$plusargs("far_request=%s", text) &&
        $sscanf(text, "%d,%d,%d", far_request_block, far_request_mode, far_request_lead) != 3)
      $fatal(1, "FAIL: far_request %s is not block,mode,lead", text);
    if ($value$plusargs("bypass_mfas=%s", text) && $sscanf(text, "%d,%d", bypass_on_mfas, bypass_off_mfas) != 2)
      $fatal(1, "FAIL: bypass_mfas %s is not on,off", text);
    void'($value$plusargs("bypass_after=%d", bypass_after));
    if ($value$plusargs("noslot_pair=%s", text) && $sscanf(text, "%d,%d,%d", noslot_mfas, noslot_mode, noslot_bypass) != 3)
      $fatal(1, "FAIL: noslot_pair %s is not mfas,mode,bypass", text);
    foreach (names[i])
      if ($value$plusargs(names[i], text)) begin
        if ($sscanf(text, "%d,%d,%d,%d", restart_frame[i], restart_bit[i], restart_mfas[i], restart_phase[i]) != 4)
          $fatal(1, "FAIL: far restart %s is not frame,bit,mfas,phase", text);
        restarts++;
      end
    void'($value$plusargs("line_ber=%f", line_ber));
    void'($value$plusargs("line_ber_frame=%d", line_ber_frame));
    clean_fas = $test$plusargs("clean_fas");
    void'($value$plusargs("line_frames=%d", line_frames));
    void'($value$plusargs("expect_refused_min=%d", expect_refused_min));
    void'($value$plusargs("expect_decoded_min=%d", expect_decoded_min));
    void'($value$plusargs("expect_first_mfas=%d", expect_first_mfas));
    void'($value$plusargs("tick_after_first=%d", line_tick_delay));
    if (line_frames <= 0) $fatal(1, "FAIL: the line mode needs +line_frames");
    if (drop_word >= 0 || restart_block >= 0 || reset_word >= 0 || preset_word >= 0 || line_loop || client_loop ||
        far_rs || commit_block[0] >= 0 || pm_check || lof_block >= 0 || jitter > 0 || pause_block[0] >= 0)
      $fatal(1, "FAIL: the line mode runs its own far end alone");
    if (clean_fas && restarts > 0) $fatal(1, "FAIL: clean_fas keeps the FAS of the first far end only");
    if (far_drop_b_count > 0 && far_drop_count == 0) $fatal(1, "FAIL: far_drop_b needs far_drop");
    if (bypass_on_mfas >= 0 && bypass_after < 2 * BYPASS_GUARD)
      $fatal(1, "FAIL: bypass_after %0d too near the block start", bypass_after);
    // FEC_CTRL keeps its reset value (LEAD 32) up to the bypass writes
    if (bypass_on_mfas >= 0) cfg_fec_lead = 6'd32;
    if (!$test$plusargs("watchdog="))
      watchdog = (line_frames + 40) * CGF_FRAME_WORDS * CGF_GB_PERIOD / CGF_GB_WORDS + 2 * CGF_D_RX;
    if (line_tick_delay >= 0) begin
      int_event(4, 0, NEVER, 1'b0);
      int_event(5, 0, NEVER, 1'b0);
    end
    // The receive mode follows the far end here, and RS frame rows count uncorrectable codewords
    if (far_fec != 0 || far_request_lead > 0) begin
      int_event(10, 0, NEVER, 1'b0);
      int_event(11, 0, NEVER, 1'b0);
    end
  endtask

  task automatic line_start();
    far_line_h = cgf_top_far_new_fec(seed + 404, far_mfas, far_fec, far_request_block, far_request_mode,
                                     far_request_lead);
    if (far_line_h == null) $fatal(1, "FAIL: far end from frame %0d in mode %0d refused", far_mfas, far_fec);
    if (far_drop_count > 0 && cgf_top_far_drop(far_line_h, far_drop_frame, far_drop_count) != 0)
      $fatal(1, "FAIL: far-end drop %0d,%0d refused", far_drop_frame, far_drop_count);
    if (far_drop_b_count > 0 && cgf_top_far_drop(far_line_h, far_drop_b_frame, far_drop_b_count) != 0)
      $fatal(1, "FAIL: far-end drop %0d,%0d refused", far_drop_b_frame, far_drop_b_count);
    for (int i = 0; i < restarts; i++)
      if (cgf_top_far_restart(far_line_h, restart_frame[i], restart_bit[i], restart_mfas[i], restart_phase[i]) != 0)
        $fatal(1, "FAIL: far-end restart %0d refused", i);
    line_chan = cgf_dpi_chan_new(seed + 505, 0.0);
    line_rx = cgf_top_align_new(reverting, 7);
  endtask

  // Next far-end word on rx_line: channel errors from frame line_ber_frame on, the FAS kept clean, and
  // the bit offset. The far end starts with the first word the datapath takes.
  bit [511:0] line_prev = '0;

  function automatic bit [511:0] line_rx_word();
    bit [511:0] sent;
    bit [511:0] hit;
    bit [511:0] word;
    cgf_top_far_word(far_line_h, sent);
    if (line_ber > 0.0 && line_words == longint'(line_ber_frame) * CGF_FRAME_WORDS)
      cgf_dpi_chan_set_ber(line_chan, line_ber);
    injected += cgf_dpi_chan_apply(line_chan, sent, hit);
    if (clean_fas && line_words % CGF_FRAME_WORDS == 0) hit[511-:CGF_FAS_BITS] = sent[511-:CGF_FAS_BITS];
    word = offset == 0 ? hit : (line_prev << (CGF_WORD - offset)) | (hit >> offset);
    line_prev = hit;
    return word;
  endfunction

  // A word on rx_line that the datapath takes, into the model
  task automatic line_push(input bit [511:0] word, input longint at);
    int in_frame;
    int in_mf;
    int shift;
    int hits;
    int frame_word;
    int mfas;
    bit [511:0] data;
    int flags;
    int index;
    int block;
    longint line;
    int fixed;
    line_cycle[line_words] = at;
    cgf_top_align_bypass(line_rx, line_bypass);
    void'(cgf_top_align_push(line_rx, word, in_frame, in_mf));
    cgf_top_align_state(line_rx, in_frame, in_mf, shift, hits, frame_word, mfas);
    if (frame_word == 0 && mfas % CGF_BLK_FRAMES == 0) line_block_start(at + CGF_RXA_LAT, mfas, line_words);
    // The status follows its line word by CGF_RXA_LAT, and the register side takes a few cycles more
    if (line_in_frame && in_frame == 0) begin
      line_frame_losses++;
      int_event(0, at, at + CGF_RXA_LAT + CGF_GB_PERIOD);
    end
    if (line_in_mf && in_mf == 0) begin
      line_mf_losses++;
      int_event(2, at, at + CGF_RXA_LAT + CGF_GB_PERIOD);
    end
    line_in_frame = in_frame != 0;
    line_in_mf = in_mf != 0;
    line_hits = hits;
    line_words++;

    while (cgf_top_align_pop_word(line_rx, data, flags, index, block, line, fixed) != 0) begin
      line_word_t e;
      if (!line_cycle.exists(line)) $fatal(1, "FAIL: model word from line word %0d, which is not kept", line);
      e.data = data;
      e.flags = flags;
      e.index = index;
      e.block = block;
      e.line = line;
      e.fixed = fixed;
      if (line_block_model_words.exists(block)) line_block_model_words[block]++;
      else line_block_model_words[block] = 1;
      e.due = line_cycle[line] + CGF_D_RX;
      if (e.due <= line_last_due) fail($sformatf("model words out of order at line word %0d", line), 1'b1);
      line_last_due = e.due;
      line_last_line = line;
      line_exp.push_back(e);
    end
    while (line_cycle.size() > 0 && line_cycle.first(line) && line < line_words - 4 * CGF_BLK_WORDS)
      line_cycle.delete(line);

    // Blocks whose words are all out of the model
    forever begin
      int first_mfas;
      int slot;
      int decoded;
      int uncorr;
      int ones;
      int zeros;
      if (cgf_top_align_block(line_rx, line_blocks, first_mfas, slot, decoded, uncorr, ones, zeros) != 0) break;
      line_block_mfas[line_blocks] = first_mfas;
      line_block_slot[line_blocks] = slot;
      line_block_decoded[line_blocks] = decoded;
      if (first_mfas >= 0 && slot < 0) line_refused++;
      if (decoded != 0) begin
        line_block_t b;
        b.block = line_blocks;
        b.first_mfas = first_mfas;
        b.uncorr = uncorr;
        b.ones = ones;
        b.zeros = zeros;
        b.out_cycle = -1;
        line_pm_exp.push_back(b);
        line_decoded++;
      end
      line_blocks++;
    end
  endtask

  // A block start of the model's aligner, at the cycle the design's aligner gives it
  task automatic line_block_start(input longint at, input int mfas, input longint word);
    foreach (fec_ctrl_done[i])
      if (fec_ctrl_done[i] > at - BYPASS_GUARD && fec_ctrl_done[i] < at + BYPASS_GUARD)
        fail($sformatf("FEC_CTRL written in cycle %0d, too near the block start of MFAS %0d in cycle %0d",
                       fec_ctrl_done[i], mfas, at), 1'b1);
    line_starts.push_back(at);
    if (mfas == bypass_on_mfas && bypass_set_at < 0) bypass_set_at = at + bypass_after;
    else if (mfas == bypass_off_mfas && bypass_set_at >= 0 && bypass_clear_at < 0) bypass_clear_at = at + bypass_after;
    else return;
    $display("%s block start of MFAS %0d at line word %0d in cycle %0d", test_name, mfas, word, at);
  endtask

  task automatic line_bypass_step();
    if (cycle == bypass_set_at) cfg_fec_bypass <= 1'b1;
    if (cycle == bypass_clear_at) cfg_fec_bypass <= 1'b0;
  endtask

  task automatic line_fec_ctrl_written(input bit bypass);
    if (!line_check) return;
    foreach (line_starts[i])
      if (line_starts[i] > cycle - BYPASS_GUARD && line_starts[i] < cycle + BYPASS_GUARD)
        fail($sformatf("FEC_CTRL written in cycle %0d, too near the block start in cycle %0d", cycle, line_starts[i]),
             1'b1);
    fec_ctrl_done.push_back(cycle);
    line_bypass = bypass;
    if (bypass_on_mfas >= 0) $display("%s FEC_CTRL.BYPASS %0b written in cycle %0d", test_name, bypass, cycle);
  endtask

  function automatic int line_pm_find(input int block);
    foreach (line_pm_exp[i]) if (line_pm_exp[i].block == block) return i;
    return -1;
  endfunction

  // One m_axis word against the model: data, not-corrected flag, frame start, and the out-of-frame flag
  // where the port table and the buffer stream agree (see check_aligned)
  task automatic line_sample();
    line_word_t e;
    while (line_exp.size() > 0 && line_exp[0].due < cycle) begin
      e = line_exp.pop_front();
      fail($sformatf("info word %0d of model block %0d not output at cycle %0d", e.index, e.block, e.due));
    end
    if (!m_axis_tvalid || !rst_n) return;
    if (line_exp.size() == 0 || line_exp[0].due != cycle) begin
      fail("m_axis word with no model word due in this cycle");
      return;
    end
    e = line_exp.pop_front();
    line_checked++;
    line_checked_line = e.line;
    if (!line_block_words.exists(e.block)) begin
      line_block_words[e.block] = 0;
      line_block_flagged[e.block] = 0;
      line_block_bad[e.block] = 0;
      line_block_bad_unflagged[e.block] = 0;
      line_block_fixed[e.block] = 0;
      line_block_fixed_equal[e.block] = 0;
    end
    line_block_words[e.block]++;
    if (m_axis_tuser[1]) begin
      line_block_flagged[e.block]++;
      line_flagged++;
    end
    if (e.fixed > 0) begin
      line_block_fixed[e.block]++;
      if (m_axis_tdata == e.data) line_block_fixed_equal[e.block]++;
    end
    if (m_axis_tuser[0] != e.flags[0] || m_axis_tdata != e.data || m_axis_tuser[1] != e.flags[1]) begin
      line_block_bad[e.block]++;
      if (!m_axis_tuser[1]) line_block_bad_unflagged[e.block]++;
      fail($sformatf(
           "info word %0d of model block %0d: frame start %0b flag %0b (model %0b %0b), %0d bits differ from the model",
           e.index, e.block, m_axis_tuser[0], m_axis_tuser[1], e.flags[0], e.flags[1],
           $countones(m_axis_tdata ^ e.data)));
    end
    if (e.flags[2] == e.flags[3] && m_axis_tuser[2] != e.flags[2])
      fail($sformatf("info word %0d of model block %0d: out of frame %0b, model %0b", e.index, e.block,
                     m_axis_tuser[2], e.flags[2]));
    if (e.flags[2] != e.flags[3]) begin
      line_oof_split++;
      if (m_axis_tuser[2] == e.flags[2]) line_oof_first_lane++;
    end
    words_checked++;

    // Word 1911: the block's result is due 1,156 cycles later, and the first decoded block may set the tick
    if (e.index == CGF_BLK_INFO_WORDS - 1) begin
      int i = line_pm_find(e.block);
      if (i >= 0) begin
        line_pm_exp[i].out_cycle = cycle;
        if (line_pm_exp[i].uncorr != 0)
          int_event(3, cycle + UNCORR_DELAY - INT_SLACK, cycle + UNCORR_DELAY + INT_SLACK + 1);
        if (line_tick_delay >= 0 && line_tick_at < 0) begin
          line_tick_at = cycle + line_tick_delay;
          int_event(12, line_tick_at, line_tick_at + 7);
        end
      end else begin
        int_event(3, cycle - 4 * CGF_BLK_INFO_WORDS, cycle + UNCORR_DELAY + INT_SLACK + 1, 1'b0);
      end
    end
  endtask

  // Every decoded block result of the monitor against the next block the model decoded
  task automatic line_pm();
    line_block_t b;
    int ones;
    int zeros;
    if (!dut.u_core.u_pm.pm_blk_valid_q || !dut.u_core.u_pm.pm_blk_decoded_q) return;
    ones  = int'(dut.u_core.u_pm.pm_blk_ones_q);
    zeros = int'(dut.u_core.u_pm.pm_blk_zeros_q);
    if (line_pm_exp.size() == 0 || line_pm_exp[0].out_cycle < 0) begin
      fail($sformatf("monitor result of a decoded block (ones %0d zeros %0d) with no decoded block of the model read out",
                     ones, zeros), 1'b1);
      return;
    end
    b = line_pm_exp.pop_front();
    line_pm_done.push_back(b);
    line_pm_compared++;
    if (ones != b.ones || zeros != b.zeros || dut.u_core.u_pm.pm_blk_uncorr_q != (b.uncorr != 0))
      fail($sformatf("model block %0d (MFAS %0d): corrected ones %0d zeros %0d uncorrectable %0b, model %0d %0d %0d",
                     b.block, b.first_mfas, ones, zeros, dut.u_core.u_pm.pm_blk_uncorr_q, b.ones, b.zeros, b.uncorr),
           1'b1);
  endtask

  // The tick after the first decoded block, then the PM registers of the interval it closes, which
  // holds the results of the decoded blocks read out 1,156 cycles before it
  task automatic line_tick_step();
    if (line_tick_at < 0 || line_tick_done) return;
    if (cycle == line_tick_at + 16)
      foreach (LINE_TICK_REGS[i]) line_tick_tags[i] = apb_push(1'b0, LINE_TICK_REGS[i], '0);
    if (line_tick_tags[3] >= 0 && apb.data.exists(line_tick_tags[3])) begin
      longint want[4] = '{0, 0, 0, 0};
      logic [31:0] seen[4];
      foreach (line_pm_done[i])
        if (line_pm_done[i].out_cycle + UNCORR_DELAY <= line_tick_at) begin
          want[0] += line_pm_done[i].ones;
          want[1] += line_pm_done[i].zeros;
          want[2]++;
          want[3] += line_pm_done[i].uncorr != 0;
        end
      foreach (line_pm_exp[i])
        if (line_pm_exp[i].out_cycle >= 0 && line_pm_exp[i].out_cycle + UNCORR_DELAY <= line_tick_at)
          fail($sformatf("model block %0d due in the interval without a monitor result", line_pm_exp[i].block), 1'b1);
      foreach (seen[i]) seen[i] = apb.data[line_tick_tags[i]];
      line_tick_done = 1'b1;
      $display("%s PM registers after the tick at cycle %0d: ones %0d zeros %0d blocks %0d uncorrectable %0d, model %0d %0d %0d %0d",
               test_name, line_tick_at, seen[0], seen[1], seen[2], seen[3], want[0], want[1], want[2], want[3]);
      if (want[2] == 0) fail("no decoded block in the interval before the tick", 1'b1);
      foreach (seen[i])
        if (longint'(seen[i]) != want[i])
          fail($sformatf("PM register 0x%03x is %0d after the tick, model %0d", LINE_TICK_REGS[i], seen[i], want[i]),
               1'b1);
    end
  endtask

  // Every word up to line_frames is out, and every decoded block read out by then has had its result
  function automatic bit line_done();
    if (line_checked_line < line_frames * CGF_FRAME_WORDS) return 1'b0;
    if (line_tick_delay >= 0 && !line_tick_done) return 1'b0;
    foreach (line_pm_exp[i])
      if (line_pm_exp[i].out_cycle >= 0 && cycle < line_pm_exp[i].out_cycle + UNCORR_DELAY + 4) return 1'b0;
    return 1'b1;
  endfunction

  task automatic line_report();
    $display("%s line: %0d line words into the model, %0d far-end restarts, %0d hunt hits, frame lost %0d and multiframe lost %0d times",
             test_name, line_words, restarts, line_hits, line_frame_losses, line_mf_losses);
    foreach (line_block_mfas[b])
      if (line_block_mfas[b] >= 0 && line_block_words.exists(b))
        $display("  model block %0d: MFAS %0d, slot %0d, %s, %0d words out, %0d flagged, %0d differ from the model",
                 b, line_block_mfas[b], line_block_slot[b],
                 line_block_decoded[b] != 0 ? "decoded" : "not decoded", line_block_words[b], line_block_flagged[b],
                 line_block_bad[b]);
    $display("%s words: %0d checked against the model, %0d flagged, %0d blocks decoded and %0d refused a slot in the model, %0d monitor results compared",
             test_name, line_checked, line_flagged, line_decoded, line_refused, line_pm_compared);
    $display("%s out-of-frame flag: %0d words where the first lane and the word's sync give different values, %0d of them as the first lane",
             test_name, line_oof_split, line_oof_first_lane);
    if (line_hits < restarts + 1) fail($sformatf("%0d hunt hits for %0d restarts", line_hits, restarts), 1'b1);
    if (line_refused < expect_refused_min)
      fail($sformatf("%0d blocks refused a slot in the model, the test needs %0d", line_refused, expect_refused_min), 1'b1);
    if (line_pm_compared < expect_decoded_min)
      fail($sformatf("%0d decoded blocks compared at the monitor, the test needs %0d", line_pm_compared,
                     expect_decoded_min), 1'b1);
    if (expect_first_mfas >= 0 && (line_pm_done.size() == 0 || line_pm_done[0].first_mfas != expect_first_mfas))
      fail($sformatf("first decoded block not the one of MFAS %0d", expect_first_mfas), 1'b1);
    if (far_drop_count > 0 && line_mf_losses == 0) fail("the model never left multiframe, so the MFAS did not jump", 1'b1);
    if (line_tick_delay >= 0 && !line_tick_done) fail("PM registers not read after the tick", 1'b1);
    if (bypass_on_mfas >= 0 && (bypass_set_at < 0 || bypass_clear_at < 0 || cycle <= bypass_clear_at))
      fail($sformatf("bypass not set at MFAS %0d and cleared at MFAS %0d", bypass_on_mfas, bypass_off_mfas), 1'b1);
    if (noslot_mfas >= 0) line_noslot_report();
  endtask

  // The pair of blocks without a slot, as the model received them and as they left m_axis
  task automatic line_noslot_report();
    int first = -1;
    int blocks[2];
    foreach (line_block_mfas[b])
      if (first < 0 && line_block_mfas[b] == noslot_mfas) first = b;
    if (first < 0 || !line_block_mfas.exists(first + 1)) begin
      fail($sformatf("no two blocks from the one of MFAS %0d in the model", noslot_mfas), 1'b1);
      return;
    end
    blocks = '{first, first + 1};
    foreach (blocks[k]) begin
      int b = blocks[k];
      int mode;
      int prev_mode;
      int bypass;
      int rs_corrected;
      int rs_uncorr;
      int model_words = line_block_model_words.exists(b) ? line_block_model_words[b] : 0;
      int words = line_block_words.exists(b) ? line_block_words[b] : 0;
      int bad = line_block_bad.exists(b) ? line_block_bad[b] : 0;
      int bad_unflagged = line_block_bad_unflagged.exists(b) ? line_block_bad_unflagged[b] : 0;
      int fixed = line_block_fixed.exists(b) ? line_block_fixed[b] : 0;
      int fixed_equal = line_block_fixed_equal.exists(b) ? line_block_fixed_equal[b] : 0;
      if (cgf_top_align_rx_block(line_rx, b, mode, prev_mode, bypass, rs_corrected, rs_uncorr) != 0) begin
        fail($sformatf("model block %0d not started", b), 1'b1);
        continue;
      end
      $display("%s no slot: model block %0d of MFAS %0d, slot %0d, mode %0d after %0d, bypass %0d, %0d RS codewords corrected and %0d uncorrectable (filler frames included), %0d of %0d words out, %0d differ from the model (%0d of them unflagged), %0d corrected in the model and %0d of them equal",
               test_name, b, line_block_mfas[b], line_block_slot[b], mode, prev_mode, bypass, rs_corrected, rs_uncorr,
               words, model_words, bad, bad_unflagged, fixed, fixed_equal);
      if (line_block_mfas[b] < 0 || line_block_slot[b] >= 0)
        fail($sformatf("model block %0d of MFAS %0d got slot %0d", b, line_block_mfas[b], line_block_slot[b]), 1'b1);
      if (model_words == 0 || words != model_words || bad != 0)
        fail($sformatf("model block %0d of MFAS %0d: %0d of %0d words out, %0d differ from the model", b,
                       line_block_mfas[b], words, model_words, bad), 1'b1);
      if (k == 0 && (mode != 1 || prev_mode != 1 || bypass != 0 || fixed == 0))
        fail($sformatf("model block %0d of MFAS %0d in mode %0d after %0d, bypass %0d, %0d words corrected, the test needs an RS block after an RS block out of bypass with corrected words",
                       b, line_block_mfas[b], mode, prev_mode, bypass, fixed), 1'b1);
      if (k == 0 && fixed_equal != fixed)
        fail($sformatf("%0d of the %0d words that the model corrects in model block %0d of MFAS %0d left corrected", fixed_equal,
                       fixed, b, line_block_mfas[b]), 1'b1);
      if (k == 1 && (mode != noslot_mode || bypass != noslot_bypass))
        fail($sformatf("model block %0d of MFAS %0d in mode %0d and bypass %0d, the test needs %0d and %0d", b,
                       line_block_mfas[b], mode, bypass, noslot_mode, noslot_bypass), 1'b1);
      // In bypass the RS corrections the model found must be left out of the words
      if (k == 1 && noslot_bypass != 0 && (rs_corrected == 0 || fixed != 0))
        fail($sformatf("model block %0d in bypass with %0d corrected codewords and %0d corrected words", b,
                       rs_corrected, fixed), 1'b1);
    end
  endtask

  // D_RX less the nominal span from word 0 to the last input word 3057 = 11 x 255 + 252, less 2J
  function automatic int stretch_latency();
    return CGF_D_RX - (11 * CGF_GB_PERIOD + rx_gearbox.word_cycle[252] - rx_gearbox.word_cycle[0]) - 2 * jitter;
  endfunction

  // Modes at a datapath reset alone: the transmit block in progress, the receive block in progress and
  // the one before it. The model takes them for the traffic after the reset.
  task automatic hold_modes();
    longint rx_block = rx_words / CGF_BLK_WORDS;
    int mode = block_mode(rx_block);
    held_tx_mode = tx_block_mode.exists(tx_words / CGF_BLK_WORDS) ? tx_block_mode[tx_words/CGF_BLK_WORDS] : 0;
    held_rx_mode = mode < 0 ? 0 : mode;
    mode = block_mode(rx_block - 1);
    held_rx_prev = mode < 0 ? held_rx_mode : mode;
    if (both_resets) return;
    if (held_rx_mode != rx_mode_last) begin
      int_event(10, fec_check_prev, cycle);
      rx_switches++;
      rx_mode_last = held_rx_mode;
    end
    $display("%s datapath reset in tx block %0d and rx block %0d: modes tx %0d rx %0d, rx block before %0d", test_name,
             tx_words / CGF_BLK_WORDS, rx_block, held_tx_mode, held_rx_mode, held_rx_prev);
  endtask

  // Line word at the start of the restart. The aligner leaves the frame within a few frames.
  task automatic restart_start(input longint at);
    restart_cycle = at;
    restart_blind = 1'b1;
    int_event(0, at, at + 8 * CGF_GB_PERIOD);
    int_event(2, at, at + 8 * CGF_GB_PERIOD);
    int_event(3, at, at + 3 * CGF_BLK_WORDS * CGF_GB_PERIOD / CGF_GB_WORDS + CGF_D_RX + UNCORR_DELAY, 1'b0);
  endtask

  // Nominal span from word 0 of a block at phase index of the receive gearbox period to its last input word
  function automatic int nominal_span(input int index);
    int last = index + BLOCK_LAST_INPUT;
    return (last / CGF_GB_WORDS) * CGF_GB_PERIOD + rx_gearbox.word_cycle[last%CGF_GB_WORDS] -
        rx_gearbox.word_cycle[index];
  endfunction

  task automatic forget(input longint n);
    al_data.delete(n);
    al_flags.delete(n);
    exp_data.delete(n);
    exp_uncorr.delete(n);
    raw_data.delete(n);
    sent_data.delete(n);
  endtask

  // Receive client port
  task automatic sample_rx();
    if (line_check) begin
      line_sample();
      return;
    end
    while (pending.size() > 0 && pending[0].due < cycle) begin
      pending_t lost = pending.pop_front();
      if (class_of(lost.n / CGF_BLK_INFO_WORDS) == CLASS_LOST) begin
        restart_ignored++;
      end else if (acquiring) begin
        if (lost.n >= CGF_BLK_INFO_WORDS && !late_lock_reported) begin
          fail($sformatf("no in-frame output by block 1 (info word %0d not output)", lost.n));
          late_lock_reported = 1'b1;
        end
      end else begin
        fail($sformatf(
             "info word %0d of block %0d not output at cycle %0d",
             lost.n,
             lost.n / CGF_BLK_INFO_WORDS,
             lost.due
             ));
      end
      forget(lost.n);
    end

    if (!m_axis_tvalid || !rst_n) return;
    if (client_loop) rx_history.push_back({m_axis_tuser[0], m_axis_tdata});
    if (pending.size() > 0 && pending[0].due == cycle) begin
      pending_t hit = pending.pop_front();
      if (class_of(hit.n / CGF_BLK_INFO_WORDS) == CLASS_LOST) begin
        restart_ignored++;
      end else if (restart_blind && m_axis_tuser[2]) begin
        restart_ignored++;
      end else if (acquiring && m_axis_tuser[2]) begin
        words_oof_acquire++;
        if (hit.n % CGF_BLK_INFO_WORDS == CGF_BLK_INFO_WORDS - 1) begin
          out_last_cycle[key_of(hit.n / CGF_BLK_INFO_WORDS)] = cycle;
          int_event(3, cycle - 4 * CGF_BLK_INFO_WORDS, cycle + UNCORR_DELAY + INT_SLACK + 1, 1'b0);
          int_event(11, 0, cycle, 1'b0);
        end
      end else begin
        acquiring = 1'b0;
        check_word(hit.n, m_axis_tdata, m_axis_tuser);
      end
      forget(hit.n);
    end else if (acquiring && m_axis_tuser[2]) begin
      words_oof_acquire++;
    end else if (restart_blind) begin
      restart_ignored++;
    end else begin
      fail($sformatf("m_axis word with no info word start CGF_D_RX = %0d cycles earlier", CGF_D_RX
           ));
    end
  endtask

  // Receive side timing in line loopback, from the transmit line word that leaves in cycle at
  task automatic loop_rx(input longint at);
    int lane;
    int slot = frame_word_slot(int'(rx_words % CGF_FRAME_WORDS), lane);
    if (slot >= 0) begin
      pending_t due;
      due.due = at + CGF_D_RX;
      due.n   = (rx_words / CGF_FRAME_WORDS) * CGF_FRAME_INFO_WORDS + slot;
      pending.push_back(due);
    end
    if (rx_words >= BLOCK_LAST_INPUT && (rx_words - BLOCK_LAST_INPUT) % CGF_BLK_WORDS == 0) begin
      longint key = key_of((rx_words - BLOCK_LAST_INPUT) / CGF_BLK_WORDS);
      touch_stats(key);
      stats[key].last_in = at;
    end
    rx_words++;
    void'(link.pop_front());
  endtask

  // Receive line word for the next cycle, with the bit offset applied after the link
  task automatic drive_rx(input longint at);
    bit opens = rx_gearbox.period_start();
    bit [511:0] word;
    if (line_loop) begin
      for (int k = 0; k < 8; k++) word[64*k+:64] = filler_rng.next();
      rx_line_valid <= word[0];
      rx_line_data  <= word;
      return;
    end
    if (!rx_gearbox.tick(at)) begin
      rx_line_valid <= 1'b0;
      return;
    end
    if (line_check) begin
      if (release_cycle < 0 || at < release_cycle + 3) begin
        rx_line_valid <= 1'b0;
        return;
      end
      word = line_rx_word();
      line_push(word, at);
      rx_line_valid <= 1'b1;
      rx_line_data  <= word;
      return;
    end
    if (rx_locked && pause_left == 0)
      foreach (pause_block[i])
        if (!pause_done[i] && pause_block[i] > 0 && rx_words == longint'(pause_block[i]) * CGF_BLK_WORDS + PAUSE_WORD) begin
          pause_done[i] = 1'b1;
          pause_left = pause_periods[i] * CGF_GB_WORDS;
        end
    if (pause_left > 0) begin
      pause_left--;
      rx_line_valid <= 1'b0;
      return;
    end
    if (!rx_locked && opens && link.size() >= START_FILL &&
        (!jitter_stretch || (rx_gearbox.words / CGF_GB_WORDS) % 8 == 0))
      rx_locked = 1'b1;
    if (!rx_locked || (restart_block >= 0 && restart_sent < restart_words &&
                       rx_words == longint'(restart_block) * CGF_BLK_WORDS + 4 * CGF_FRAME_WORDS)) begin
      for (int k = 0; k < 8; k++) word[64*k+:64] = filler_rng.next();
      if (rx_locked) begin
        if (restart_sent == 0) restart_start(at);
        restart_sent++;
      end
    end else begin
      bit [511:0] cur;
      int lane;
      int slot;
      longint start_word = -1;
      if (link.size() == 0) begin
        fail("link ran dry, the receive gearbox has no word to send");
        cur = '0;
      end else begin
        cur = link.pop_front();
      end
      word = offset == 0 ? cur : (rx_prev << (CGF_WORD - offset)) | (cur >> offset);
      rx_prev = cur;

      // Info word start completed by this word. At a bit offset the aligned word that holds the
      // first lane is complete only with the next raw word, which is the delay's reference.
      slot = frame_word_slot(int'(rx_words % CGF_FRAME_WORDS), lane);
      if (offset > 0) lane = CGF_WLANES;
      if (slot >= 0 && CGF_LANE * (lane + 1) + offset <= CGF_WORD) start_word = rx_words;
      else if (rx_words > 0) begin
        slot = frame_word_slot(int'((rx_words - 1) % CGF_FRAME_WORDS), lane);
        if (offset > 0) lane = CGF_WLANES;
        if (slot >= 0 && CGF_LANE * (lane + 1) + offset > CGF_WORD) start_word = rx_words - 1;
      end
      if (start_word >= 0 && !line_check) begin
        pending_t due;
        due.due = at + CGF_D_RX;
        due.n   = (start_word / CGF_FRAME_WORDS) * CGF_FRAME_INFO_WORDS + slot;
        pending.push_back(due);
      end

      if (lof_test && rx_words % CGF_FRAME_WORDS == 0) rx_frame_cycles.push_back(at);
      // The aligned model left multiframe at this line word
      if (align_oom.size() > 0 && align_oom[0] == rx_words) begin
        void'(align_oom.pop_front());
        int_event(2, at, at + CGF_RXA_LAT + CGF_GB_PERIOD);
      end
      if (rx_words % CGF_BLK_WORDS == 0) rx_block_cycle[key_of(rx_words / CGF_BLK_WORDS)] = at;

      // Frames 1 to 6 of lof_block arrive with a bad FAS, and the aligner leaves the frame and the
      // multiframe by a few frames after the last of them
      if (lof_block >= 0 && rx_words % CGF_FRAME_WORDS == 0) begin
        longint frame = rx_words / CGF_FRAME_WORDS;
        if (frame == longint'(CGF_BLK_FRAMES) * lof_block + 1) begin
          lof_fas_first = at;
          if (lof_test) int_event(1, at, NEVER, 1'b0);
        end
        if (frame == longint'(CGF_BLK_FRAMES) * lof_block + 6) begin
          int_event(0, lof_fas_first, at + 3 * CGF_GB_PERIOD + CGF_RXA_LAT, !lof_test);
          int_event(2, lof_fas_first, at + 3 * CGF_GB_PERIOD + CGF_RXA_LAT, !lof_test);
        end
      end

      // Last input word of a block
      begin
        longint last = rx_words - (offset > 0 ? 1 : 0);
        if (last >= BLOCK_LAST_INPUT && (last - BLOCK_LAST_INPUT) % CGF_BLK_WORDS == 0) begin
          longint key = key_of((last - BLOCK_LAST_INPUT) / CGF_BLK_WORDS);
          touch_stats(key);
          stats[key].last_in = at;
        end
      end
      rx_words++;
    end
    rx_line_valid <= 1'b1;
    rx_line_data  <= word;
  endtask

  // Client driver, one slot after the other, tvalid low for the slots chosen to drop. In client
  // loopback s_axis_tready stays low, so the first word stays offered.
  task automatic drive_client();
    bit drop = client_drop > 0 && tx_slot % CGF_FRAME_INFO_WORDS != 0 && client_word(
        seed + 7, tx_slot
    ) % 512'(client_drop) == 0;
    if (client_loop && s_axis_tvalid) return;
    s_axis_tvalid <= !drop;
    s_axis_tdata  <= client_word(seed, tx_slot);
    s_axis_tuser  <= 1'(tx_slot % CGF_FRAME_INFO_WORDS == 0);
  endtask

  // Ports stay quiet in reset
  task automatic check_quiet();
    if (s_axis_tready || tx_line_valid || m_axis_tvalid)
      fail($sformatf(
           "port active in reset: tready %0b tx_line_valid %0b m_axis_tvalid %0b",
           s_axis_tready,
           tx_line_valid,
           m_axis_tvalid
           ));
  endtask

  function automatic bit run_done();
    longint key = key_of(last_block);
    if (line_check) return line_done();
    if (reset_word >= 0 && epoch == 0) return 1'b0;
    if (lof_test && lof_stage != LOF_DONE) return 1'b0;
    if (pm_check && !pm_taken.exists(key) && class_of(last_block) == CLASS_DECODED && block_mode(last_block) != 1)
      return 1'b0;
    if (pm_rs_check && block_mode(last_block) == 1 && pm_rs_next < (last_block + 1) * CGF_BLK_FROWS) return 1'b0;
    if (pm_check && cycle < pm_result_cycle + 2) return 1'b0;
    return stats.exists(key) && stats[key].out_words + stats[key].oof_words >= CGF_BLK_INFO_WORDS;
  endfunction

  // FEC mode changes, bypass and RS counts

  // Commit and bypass points, away from block starts so the model and the design agree on the block
  function automatic bit bypass_of(input longint block);
    return bypass_first >= 0 && block >= bypass_first && block <= bypass_last;
  endfunction

  task automatic read_fec_args();
    string text;
    string names[4] = '{"commit_a=%s", "commit_b=%s", "commit_c=%s", "commit_d=%s"};
    foreach (commit_block[i]) begin
      commit_block[i] = -1;
      if ($value$plusargs(
              names[i], text
          ) && $sscanf(
              text, "%d,%d,%d", commit_block[i], commit_mode[i], commit_lead[i]
          ) != 3)
        $fatal(1, "FAIL: commit %s is not block,mode,lead", text);
    end
    void'($value$plusargs("bypass_first=%d", bypass_first));
    void'($value$plusargs("bypass_last=%d", bypass_last));
    void'($value$plusargs("ann_errors=%d", ann_errors));
    void'($value$plusargs("expect_switches=%d", expect_switches));
    void'($value$plusargs("expect_refused=%d", expect_refused));
    if ($value$plusargs(
            "ann_last=%s", text
        ) && $sscanf(
            text, "%d,%d", ann_last_value, ann_last_frames
        ) != 2)
      $fatal(1, "FAIL: ann_last %s is not value,frames", text);
    expect_rs_8_9 = $test$plusargs("expect_rs_8_9");
    if (ann_errors < 0 || ann_errors > CGF_BLK_FRAMES)
      $fatal(1, "FAIL: ann_errors %0d outside 0..8", ann_errors);
    ann_rng = new(seed + 404);
  endtask

  // Model side of the transmitter after each pushed slot
  task automatic fec_tx_pushed(input longint n);
    longint frame = n / CGF_FRAME_INFO_WORDS;
    longint block = frame / CGF_BLK_FRAMES;
    int slot = int'(n % CGF_BLK_INFO_WORDS);
    if (n % CGF_FRAME_INFO_WORDS == 0) ann_sent[frame] = cgf_dpi_tx_announce(model_tx);
    if (slot == 0) begin
      tx_block_mode[block] = cgf_dpi_tx_mode(model_tx);
      // The framer changes mode at its block start, before the slot's transfer is checked at STATUS_SLOT
      if (block > 0 && tx_block_mode.exists(block - 1) && tx_block_mode[block] != tx_block_mode[block-1])
        int_event(9, cycle - 4 * CGF_D_TX, cycle + 2 * STATUS_SLOT);
    end
    if (slot == STATUS_SLOT) begin
      mode_checks++;
      if (sts_fec_mode_tx != 1'(tx_block_mode[block]) || sts_fec_pending != 1'(cgf_dpi_tx_pending(
              model_tx
          )))
        fail($sformatf(
             "tx block %0d: sts_fec_mode_tx %0b sts_fec_pending %0b, model mode %0d pending %0d",
             block,
             sts_fec_mode_tx,
             sts_fec_pending,
             tx_block_mode[block],
             cgf_dpi_tx_pending(
                 model_tx
             )
             ));
    end
  endtask

  // Line word on its way to the receiver: bypass plan of the model, announcement errors, error tally
  task automatic fec_channel(input bit [511:0] line, inout bit [511:0] hit);
    longint frame = tx_words / CGF_FRAME_WORDS;
    int fi = int'(frame % CGF_BLK_FRAMES);
    int in_frame = int'(tx_words % CGF_FRAME_WORDS);
    bit [511:0] diff;

    if (tx_words % CGF_BLK_WORDS == 0) begin
      cgf_dpi_rx_bypass(model_rx, int'(bypass_of(tx_words / CGF_BLK_WORDS)));
      foreach (ann_hit[i]) ann_hit[i] = 1'b0;
      for (int i = 0; i < ann_errors; i++) begin
        int f = ann_rng.range(0, CGF_BLK_FRAMES - 1);
        if (ann_hit[f]) i--;
        else ann_hit[f] = 1'b1;
      end
    end

    // The last announcing block (d = 1) can have its first frames overwritten with one value instead
    if (in_frame == 0 && ann_last_value >= 0 && fi < ann_last_frames && ann_sent.exists(
            frame
        ) && ann_sent[frame] % 64 == 1) begin
      bit [7:0] flip = 8'(ann_sent[frame] ^ ann_last_value);
      hit[CGF_WORD-1-8*CGF_ANN_BYTE-:8] ^= flip;
      injected += $countones(flip);
      ann_errored++;
    end else if (in_frame == 0 && ann_hit[fi] && ann_sent.exists(
            frame
        ) && ann_sent[frame] % 64 != 63) begin
      bit [7:0] flip = 8'(ann_rng.range(1, 255));
      hit[CGF_WORD-1-8*CGF_ANN_BYTE-:8] ^= flip;
      injected += $countones(flip);
      ann_errored++;
    end

    if (!fec_tally) return;
    diff = line ^ hit;
    for (int k = 0; k < WORD_BYTES; k++) begin
      if (diff[CGF_WORD-1-8*k-:8] != 0) begin
        int at = in_frame * WORD_BYTES + k;
        longint frow = frame * CGF_FRAME_ROWS + at / FROW_BYTES;
        longint key = frow * RS_WAYS + (at % FROW_BYTES) % RS_WAYS;
        if (cw_errors.exists(key)) cw_errors[key]++;
        else cw_errors[key] = 1;
      end
    end
  endtask

  // Status of a received block in the model, 0 when the model has one
  typedef struct {
    int mode;
    int bypass;
    int corrected;
    int uncorr;
    int vote_mode;
    int vote_dist;
    int vote_count;
  } rx_status_t;

  function automatic int rx_status(input longint block, output rx_status_t status);
    status = '{default: 0};
    return cgf_dpi_rx_block_status(model_rx, int'(block), status.mode, status.bypass, status.corrected,
                                   status.uncorr, status.vote_mode, status.vote_dist, status.vote_count);
  endfunction

  // Requests, the bypass port and the receive mode, once per cycle
  task automatic drive_fec();
    cfg_fec_commit <= 1'b0;
    foreach (commit_block[i]) begin
      if (commit_block[i] >= 0 && !commit_done[i] && rst_n &&
          tx_slot == longint'(commit_block[i]) * CGF_BLK_INFO_WORDS + COMMIT_SLOT) begin
        cfg_fec_commit <= 1'b1;
        cfg_fec_mode   <= 1'(commit_mode[i]);
        cfg_fec_lead   <= 6'(commit_lead[i]);
        if (cgf_dpi_tx_request(model_tx, commit_mode[i], commit_lead[i]) != 0) begin
          commit_refused++;
          $display("%s request of block %0d (mode %0d, lead %0d) is to be ignored", test_name,
                   commit_block[i], commit_mode[i], commit_lead[i]);
        end
        commit_done[i] = 1'b1;
      end
    end

    if (!rx_locked || rx_words == fec_rx_word || rx_words % CGF_BLK_WORDS != STATUS_WORD) return;
    fec_rx_word = rx_words;
    begin
      longint block = rx_words / CGF_BLK_WORDS;
      rx_status_t status;
      int mode;
      int sent_mode;
      cfg_fec_bypass <= bypass_of(block + 1);
      if (block < 2 || line_check) return;
      sent_mode = far_end ? far_block_mode[block] : tx_block_mode[block];
      if (rx_status(block, status) != 0)
        fail($sformatf("model has no status for received block %0d", block));
      mode = status.mode;
      if (mode != sent_mode)
        fail($sformatf("model receiver in mode %0d on block %0d, sent in mode %0d", mode, block, sent_mode), 1'b1);
      if (sts_fec_mode_rx != 1'(mode))
        fail($sformatf(
             "rx block %0d: sts_fec_mode_rx %0b, model mode %0d", block, sts_fec_mode_rx, mode));
      // A join can already have switched at block 1, before the first of these checks
      if ((block > 2 || far_rs) && mode != rx_mode_last) begin
        int switch_block = far_rs && block_mode(block - 1) == mode ? int'(block) - 1 : int'(block);
        int_event(10, fec_check_prev, cycle + INT_SLACK);
        if (mode == 1 && first_rs_block < 0) first_rs_block = switch_block;
        rx_switches++;
        $display("%s receiver switched to mode %0d at block %0d (sent in mode %0d from block %0d)",
                 test_name, mode, switch_block, sent_mode, far_rs ? 0 : block);
      end
      rx_mode_last = mode;
      fec_check_prev = cycle;
      mode_checks++;
    end
  endtask

  // RS counts of every block before this one are in the counters before its first word leaves
  task automatic fec_block_out(input longint block);
    longint corrected = 0;
    longint uncorr = 0;
    fec_model_counts(epoch > 0 ? 1 : 0, block - 1, corrected, uncorr);
    if (longint'(sts_rs_corrected) < corrected || longint'(sts_rs_uncorrectable) < uncorr)
      fail($sformatf(
           "block %0d out with sts_rs_corrected %0d and sts_rs_uncorrectable %0d, model %0d and %0d before it",
           block,
           sts_rs_corrected,
           sts_rs_uncorrectable,
           corrected,
           uncorr
           ));
  endtask

  task automatic fec_word(input longint n, input bit flagged);
    longint block = n / CGF_BLK_INFO_WORDS;
    if (epoch > 0 && !both_resets && block == 0 && held_rx_mode == 1 && held_rx_prev != 1 &&
        n < R5_WORDS) begin
      held_r5_words++;
      held_r5_flagged += flagged;
    end
    if (block != first_rs_block) return;
    if (n % CGF_BLK_INFO_WORDS < R5_WORDS) r5_flagged += flagged;
    else r5_after_flagged += flagged;
  endtask

  task automatic fec_model_counts(input longint first, input longint last, inout longint corrected,
                                  inout longint uncorr);
    for (longint b = first; b <= last; b++) begin
      rx_status_t status;
      if (rx_status(b, status) != 0) continue;
      corrected += status.corrected;
      uncorr += status.uncorr;
    end
  endtask

  task automatic fec_report();
    longint corrected = 0;
    longint uncorr = 0;
    longint tail_corrected = 0;
    longint tail_uncorr = 0;
    int started = cgf_dpi_rx_started(model_rx);
    int with_8 = 0;
    int with_9 = 0;
    int above_9 = 0;

    fec_model_counts(0, last_block, corrected, uncorr);
    fec_model_counts(last_block + 1, started - 1, tail_corrected, tail_uncorr);
    // The injector keeps hitting the blocks after the last one, so with it on the counters can only
    // be bounded by the blocks read out and the blocks the model has taken in
    // After a receive MFAS jump the position model's counts are not those of the design's blocks, and
    // the line mode's model counts the RS rows of frames out of sync and of filler frames too
    if (drop_word >= 0 || (line_check && (far_fec != 0 || far_request_lead > 0))) begin
      $display("%s RS counters not compared after the MFAS jump", test_name);
    end else if ((tail_corrected != 0 || tail_uncorr != 0) && (cfg_inj_rand_en || cfg_inj_mask_en)) begin
      if (longint'(sts_rs_corrected) < corrected || longint'(sts_rs_corrected) > corrected + tail_corrected ||
          longint'(sts_rs_uncorrectable) < uncorr || longint'(sts_rs_uncorrectable) > uncorr + tail_uncorr)
        fail($sformatf(
             "sts_rs_corrected %0d and sts_rs_uncorrectable %0d, model %0d..%0d and %0d..%0d",
             sts_rs_corrected, sts_rs_uncorrectable, corrected, corrected + tail_corrected, uncorr,
             uncorr + tail_uncorr), 1'b1);
    end else if (tail_corrected != 0 || tail_uncorr != 0) begin
      fail($sformatf(
           "RS counts in blocks after block %0d, so the counters cannot be compared", last_block),
           1'b1);
    end else if (epoch > 0) begin
      // Block 0 after a reset is where the aligner acquires, and only its rows in frame are counted
      longint first_corrected = 0;
      longint first_uncorr = 0;
      fec_model_counts(0, 0, first_corrected, first_uncorr);
      if (longint'(sts_rs_corrected) < corrected - first_corrected || longint'(sts_rs_corrected) > corrected ||
          longint'(sts_rs_uncorrectable) < uncorr - first_uncorr || longint'(sts_rs_uncorrectable) > uncorr)
        fail($sformatf(
             "sts_rs_corrected %0d and sts_rs_uncorrectable %0d after the reset, model %0d..%0d and %0d..%0d",
             sts_rs_corrected, sts_rs_uncorrectable, corrected - first_corrected, corrected,
             uncorr - first_uncorr, uncorr), 1'b1);
    end else if (longint'(sts_rs_corrected) != corrected || longint'(sts_rs_uncorrectable) != uncorr)
      fail($sformatf(
           "sts_rs_corrected %0d and sts_rs_uncorrectable %0d, model %0d and %0d",
           sts_rs_corrected,
           sts_rs_uncorrectable,
           corrected,
           uncorr
           ), 1'b1);

    // Byte errors per RS-decoded codeword
    foreach (cw_errors[key]) begin
      longint frow = key / RS_WAYS;
      longint block = frow / CGF_BLK_FROWS;
      rx_status_t prev;
      rx_status_t status;
      if (block < 1 || block > last_block) continue;
      void'(rx_status(block - 1, prev));
      void'(rx_status(block, status));
      if (status.mode != 1 || (frow % CGF_BLK_FROWS < CGF_PAR_LAG && prev.mode != 1)) continue;
      if (cw_errors[key] == 8) with_8++;
      if (cw_errors[key] == 9) with_9++;
      if (cw_errors[key] > 9) above_9++;
    end

    $display(
        "%s fec: %0d mode checks, %0d receive switches, %0d announcement bytes errored, rs corrected %0d uncorrectable %0d",
        test_name, mode_checks, rx_switches, ann_errored, sts_rs_corrected, sts_rs_uncorrectable);
    if (fec_tally)
      $display(
          "%s rs codewords with 8 byte errors %0d, with 9 %0d, with more %0d",
          test_name,
          with_8,
          with_9,
          above_9
      );
    if (first_rs_block >= 0)
      $display(
          "%s first RS block %0d: %0d of info words 0..%0d flagged, %0d after them",
          test_name,
          first_rs_block,
          r5_flagged,
          R5_WORDS - 1,
          r5_after_flagged
      );
    if (expect_rs_8_9 && (with_8 == 0 || with_9 == 0))
      fail("the run has no RS codeword with 8 or none with 9 byte errors", 1'b1);
    if (expect_switches >= 0 && rx_switches != expect_switches)
      fail($sformatf("%0d receive switches, expected %0d", rx_switches, expect_switches), 1'b1);
    if (epoch > 0 && !both_resets && held_rx_mode == 1 && held_rx_prev != 1) begin
      $display("%s first block after the reset: %0d of its %0d words of frame rows 0..17 out in frame flagged",
               test_name, held_r5_flagged, held_r5_words);
      if (held_r5_words == 0 || held_r5_flagged != held_r5_words)
        fail($sformatf("%0d of %0d words of frame rows 0..17 after the reset flagged", held_r5_flagged,
                       held_r5_words), 1'b1);
    end
    if (first_rs_block >= 0 && r5_flagged != R5_WORDS)
      fail($sformatf("%0d of the %0d words of frame rows 0..17 flagged", r5_flagged, R5_WORDS),
           1'b1);
    foreach (commit_block[i])
      if (commit_block[i] >= 0 && !commit_done[i])
        fail($sformatf("request of block %0d never made", commit_block[i]), 1'b1);
    if (commit_refused != expect_refused)
      fail($sformatf("%0d requests ignored, expected %0d", commit_refused, expect_refused), 1'b1);
  endtask

  // Corrected-bit counters

  task automatic pm_args();
    int value;
    int bits = 0;
    int mfas = 0;
    int word = 0;
    cgf_rng mask_rng;
    pm_check = $test$plusargs("pm_check");
    pm_rs_check = $test$plusargs("pm_rs_check");
    if (expect_miscorrect > 0 && !pm_rs_check) $fatal(1, "FAIL: expect_miscorrect needs pm_check and pm_rs_check");
    expect_sd_sf = $test$plusargs("expect_sd_sf");
    void'($value$plusargs("sd_thr=%h", sd_thr));
    void'($value$plusargs("sf_thr=%h", sf_thr));
    void'($value$plusargs("pm_tick_period=%d", pm_tick_period));
    if ($value$plusargs("inj_rand_thr=%h", value)) begin
      cfg_inj_rand_en  = 1'b1;
      cfg_inj_rand_thr = 16'(value);
    end
    if ($value$plusargs("inj_mask_bits=%d", bits)) begin
      void'($value$plusargs("inj_mask_mfas=%d", mfas));
      void'($value$plusargs("inj_mask_word=%d", word));
      mask_rng = new(seed + 404);
      while ($countones(cfg_inj_mask) < bits) cfg_inj_mask[mask_rng.range(0, CGF_WORD - 1)] = 1'b1;
      cfg_inj_mask_en   = 1'b1;
      cfg_inj_mask_mfas = 8'(mfas);
      cfg_inj_mask_word = 8'(word);
    end
  endtask

  task automatic pm_epoch();
    if (pm_errors != null) cgf_top_pm_free(pm_errors);
    pm_errors = cgf_top_pm_new();
    if (pm_rs_check) cgf_top_pm_rs_on(pm_errors);
    inj_state = 16'hACE1;
    inj_words = 0;
    inj_bits = 0;
    pm_received.delete();
    inj_expect.delete();
    pm_last_out = -1;
  endtask

  function automatic bit [15:0] inj_step(input bit [15:0] state, input int steps);
    for (int i = 0; i < steps; i++) state = {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
    return state;
  endfunction

  // Injector pattern of the next line word, by the rules of the interface page
  function automatic bit [511:0] inj_word();
    bit [511:0] pattern = '0;
    bit [15:0] draw = inj_step(inj_state, 16);
    inj_state = inj_step(draw, 16);
    if (cfg_inj_rand_en && draw < cfg_inj_rand_thr) pattern[inj_state[8:0]] = 1'b1;
    if (cfg_inj_mask_en && (inj_words / CGF_FRAME_WORDS) % 256 == cfg_inj_mask_mfas &&
        inj_words % CGF_FRAME_WORDS == cfg_inj_mask_word)
      pattern ^= cfg_inj_mask;
    inj_words++;
    inj_bits += $countones(pattern);
    return pattern;
  endfunction

  // A block result belongs to the last block read out, because it comes about 1,160 cycles after
  // that block's info word 1911 and a block takes more than 1,912 cycles to read out
  task automatic sample_pm();
    longint block;
    int ones;
    int zeros;
    int want_ones;
    int want_zeros;
    if (dut.u_core.u_pm.pm_lat_valid) begin
      pm_lat_ones_sum += dut.u_core.u_pm.pm_lat_ones;
      pm_lat_zeros_sum += dut.u_core.u_pm.pm_lat_zeros;
      pm_lat_blocks_sum += dut.u_core.u_pm.pm_lat_blocks;
      pm_ticks++;
    end
    if (!dut.u_core.u_pm.pm_blk_valid_q) return;
    pm_results++;
    pm_result_cycle = cycle;
    ones  = int'(dut.u_core.u_pm.pm_blk_ones_q);
    zeros = int'(dut.u_core.u_pm.pm_blk_zeros_q);
    if (dut.u_core.u_pm.pm_blk_decoded_q) begin
      pm_blk_ones += ones;
      pm_blk_zeros += zeros;
      pm_blk_count++;
    end
    if (line_check) begin
      line_pm();
      return;
    end
    if (!pm_check) return;
    if (pm_last_out < 0 || pm_taken.exists(pm_last_out)) begin
      fail("monitor block result with no new block read out", 1'b1);
      return;
    end
    pm_taken[pm_last_out] = 1'b1;
    block = pm_last_out % BLOCK_KEY;
    if (cycle - pm_last_out_cycle < pm_delay_min) pm_delay_min = int'(cycle - pm_last_out_cycle);
    if (cycle - pm_last_out_cycle > pm_delay_max) pm_delay_max = int'(cycle - pm_last_out_cycle);
    if (!dut.u_core.u_pm.pm_blk_decoded_q) begin
      if (class_of(block) == CLASS_DECODED && block_mode(block) != 1)
        fail($sformatf("block %0d counted as not decoded", block));
      return;
    end
    if (block_mode(block) == 1) begin
      fail($sformatf("RS block %0d counted as a decoded super-FEC block", block));
      return;
    end
    if (dut.u_core.u_pm.pm_blk_uncorr_q != (stats[pm_last_out].model_uncorr != 0) ||
        ones != stats[pm_last_out].model_ones || zeros != stats[pm_last_out].model_zeros)
      fail($sformatf(
           "block %0d: corrected ones %0d zeros %0d uncorrectable %0b, model %0d %0d %0d",
           block,
           ones,
           zeros,
           dut.u_core.u_pm.pm_blk_uncorr_q,
           stats[pm_last_out].model_ones,
           stats[pm_last_out].model_zeros,
           stats[pm_last_out].model_uncorr
           ));
    if (dut.u_core.u_pm.pm_blk_uncorr_q) return;
    if (cgf_top_pm_block(pm_errors, int'(block), want_ones, want_zeros) == 0) begin
      fail($sformatf("block %0d: errors on its code bits not all sent yet", block));
    end else if (ones != want_ones || zeros != want_zeros) begin
      fail($sformatf(
           "block %0d: corrected ones %0d zeros %0d, injected on received ones %0d zeros %0d",
           block,
           ones,
           zeros,
           want_ones,
           want_zeros
           ));
    end else begin
      pm_compared++;
      pm_ones += ones;
      pm_zeros += zeros;
    end
  endtask

  // Every block from 1 on that must decode has its counts compared, and the latched intervals plus
  // the open one add up to the block results
  task automatic pm_report();
    int due = 0;
    if (!pm_check) return;
    for (int block = 1; block <= last_block; block++) begin
      longint key = key_of(block);
      if (class_of(block) != CLASS_DECODED || block_mode(block) == 1) continue;
      due++;
      if (!pm_taken.exists(key)) fail($sformatf("block %0d has no monitor result", block), 1'b1);
    end
    if (pm_lat_ones_sum + dut.u_core.u_pm.pm_ones_q != pm_blk_ones + pm_rs_ones ||
        pm_lat_zeros_sum + dut.u_core.u_pm.pm_zeros_q != pm_blk_zeros + pm_rs_zeros ||
        pm_lat_blocks_sum + dut.u_core.u_pm.pm_blocks_q != pm_blk_count)
      fail($sformatf(
           "latched counters over %0d ticks and the open interval give %0d ones %0d zeros %0d blocks, results %0d %0d %0d",
           pm_ticks,
           pm_lat_ones_sum + dut.u_core.u_pm.pm_ones_q,
           pm_lat_zeros_sum + dut.u_core.u_pm.pm_zeros_q,
           pm_lat_blocks_sum + dut.u_core.u_pm.pm_blocks_q,
           pm_blk_ones + pm_rs_ones,
           pm_blk_zeros + pm_rs_zeros,
           pm_blk_count
           ), 1'b1);
    if (pm_compared == 0) fail("no block counts compared", 1'b1);
    if (pm_tick_period > 0 && pm_intervals == 0) fail("no PM interval compared", 1'b1);
    $display(
        "%s corrected bits: %0d of %0d blocks equal to the injected errors, %0d ones and %0d zeros, %0d injector bits, %0d ticks, result %0d..%0d cycles after word 1911",
        test_name, pm_compared, due, pm_ones, pm_zeros, inj_bits, pm_ticks, pm_delay_min, pm_delay_max);
    $display("%s intervals: %0d compared, SD declared %0d and cleared %0d times, SF %0d and %0d", test_name,
             pm_intervals, sd_changes[1], sd_changes[0], sf_changes[1], sf_changes[0]);
    if (expect_sd_sf && (sd_changes[1] == 0 || sd_changes[0] == 0 || sf_changes[1] == 0 || sf_changes[0] == 0))
      fail("SD and SF not both declared and cleared in the run", 1'b1);
    pm_rs_report();
    if (expect_miscorrect > 0) begin
      int miscorrected = cgf_top_pm_miscorrected(pm_errors);
      $display("%s RS miscorrections in the model: %0d codewords", test_name, miscorrected);
      if (miscorrected != expect_miscorrect)
        fail($sformatf("%0d RS codewords miscorrected in the model, the case needs %0d", miscorrected,
                       expect_miscorrect), 1'b1);
    end
  endtask

  // Mode of a received block in the model, -1 before the block starts
  function automatic int block_mode(input longint block);
    rx_status_t status;
    if (block < 0 || model_rx == null) return -1;
    if (rx_status(block, status) != 0) return -1;
    return status.mode;
  endfunction

  // Every frame row of an RS block is counted. Rows 0 to 17 after a super-FEC block carry that block's
  // parity, so they are not RS decoded and count 16 uncorrectable codewords and nothing else.
  localparam int FROW_SFEC = 0;
  localparam int FROW_RS_UNDECODED = 1;
  localparam int FROW_RS = 2;

  function automatic int frow_kind(input int frow);
    longint block = frow / CGF_BLK_FROWS;
    if (block_mode(block) != 1) return FROW_SFEC;
    if (frow % CGF_BLK_FROWS < CGF_PAR_LAG && block_mode(block - 1) != 1) return FROW_RS_UNDECODED;
    return FROW_RS;
  endfunction

  task automatic sample_pm_rs();
    int frow;
    int limit;
    int ones;
    int zeros;
    int fec_ones;
    int fec_zeros;
    int symbols;
    int corr;
    int uncorr;
    int want_ones;
    int want_zeros;
    int heavy;
    int disagree;
    longint block;
    if (!pm_rs_check || !dut.u_core.u_pm.rs_pm_valid) return;
    limit = cgf_dpi_rx_started(model_rx) * CGF_BLK_FROWS;
    while (pm_rs_next < limit && frow_kind(pm_rs_next) == FROW_SFEC) pm_rs_next++;
    if (pm_rs_next >= limit) begin
      fail("RS event at the monitor with no frame row of an RS block left in the model", 1'b1);
      return;
    end
    frow  = pm_rs_next++;
    block = frow / CGF_BLK_FROWS;
    if (!pm_rs_block_rows.exists(block)) begin
      pm_rs_block_rows[block] = 0;
      pm_rs_block_bad[block]  = 0;
    end
    pm_rs_block_rows[block]++;
    pm_rs_event_dec = frow_kind(frow) == FROW_RS;
    if (!pm_rs_event_dec) begin
      pm_rs_undecoded++;
      pm_rs_uncorr += dut.u_core.u_pm.rs_pm_uncorr;
      if (dut.u_core.u_pm.rs_pm_ones != 0 || dut.u_core.u_pm.rs_pm_zeros != 0 || dut.u_core.u_pm.rs_pm_symbols != 0 ||
          dut.u_core.u_pm.rs_pm_corr != 0 || dut.u_core.u_pm.rs_pm_uncorr != 16) begin
        pm_rs_block_bad[block]++;
        fail($sformatf(
             "block %0d frame row %0d (not RS decoded): ones %0d zeros %0d symbols %0d corrected %0d uncorrectable %0d, expected 16 uncorrectable and nothing else",
             block, frow % CGF_BLK_FROWS, dut.u_core.u_pm.rs_pm_ones, dut.u_core.u_pm.rs_pm_zeros,
             dut.u_core.u_pm.rs_pm_symbols, dut.u_core.u_pm.rs_pm_corr, dut.u_core.u_pm.rs_pm_uncorr));
      end
      return;
    end
    if (cgf_top_pm_frow(
            pm_errors, frow, ones, zeros, fec_ones, fec_zeros, symbols, corr, uncorr, want_ones,
            want_zeros, heavy, disagree
        ) == 0) begin
      fail($sformatf("frame row %0d (block %0d) not yet sent when its RS record came", frow, block));
      pm_rs_block_bad[block]++;
      return;
    end
    if (disagree != 0)
      fail($sformatf("model corrects %0d codewords of frame row %0d differently from the injected errors",
                     disagree, frow));
    if (int'(dut.u_core.u_pm.rs_pm_ones) != want_ones || int'(dut.u_core.u_pm.rs_pm_zeros) != want_zeros ||
        int'(dut.u_core.u_pm.rs_pm_symbols) != symbols || int'(dut.u_core.u_pm.rs_pm_corr) != corr ||
        int'(dut.u_core.u_pm.rs_pm_uncorr) != uncorr) begin
      pm_rs_block_bad[block]++;
      fail($sformatf(
           "block %0d frame row %0d: RS record ones %0d zeros %0d symbols %0d corrected %0d uncorrectable %0d, expected %0d %0d %0d %0d %0d (FEC area %0d %0d, %0d codewords above 8 errors)",
           block, frow % CGF_BLK_FROWS, dut.u_core.u_pm.rs_pm_ones, dut.u_core.u_pm.rs_pm_zeros, dut.u_core.u_pm.rs_pm_symbols,
           dut.u_core.u_pm.rs_pm_corr, dut.u_core.u_pm.rs_pm_uncorr, want_ones, want_zeros, symbols, corr, uncorr,
           fec_ones, fec_zeros, heavy));
    end
    pm_rs_rows++;
    pm_rs_heavy += heavy;
    pm_rs_ones += dut.u_core.u_pm.rs_pm_ones;
    pm_rs_zeros += dut.u_core.u_pm.rs_pm_zeros;
    pm_rs_symbols += dut.u_core.u_pm.rs_pm_symbols;
    pm_rs_corr += dut.u_core.u_pm.rs_pm_corr;
    pm_rs_uncorr += dut.u_core.u_pm.rs_pm_uncorr;
    pm_open_bits += want_ones + want_zeros;
  endtask

  // Every frame row of the RS blocks up to last_block has had its event
  task automatic pm_rs_report();
    int due = 0;
    int blocks = 0;
    int good_blocks = 0;
    if (!pm_rs_check) return;
    for (int frow = CGF_BLK_FROWS; frow < (last_block + 1) * CGF_BLK_FROWS; frow++)
      if (frow_kind(frow) == FROW_RS) due++;
    if (due == 0) fail("no RS-decoded frame row in the run", 1'b1);
    if (pm_rs_next < (last_block + 1) * CGF_BLK_FROWS)
      fail($sformatf("RS events stop at frame row %0d, before the end of block %0d", pm_rs_next, last_block),
           1'b1);
    if (pm_rs_rows < due)
      fail($sformatf("%0d RS-decoded frame rows counted, %0d in the run", pm_rs_rows, due), 1'b1);
    foreach (pm_rs_block_rows[block]) begin
      if (block < 1 || block > last_block) continue;
      blocks++;
      if (pm_rs_block_bad[block] == 0) good_blocks++;
    end
    $display(
        "%s RS corrected bits: %0d of %0d blocks with every frame row as expected, %0d RS-decoded rows equal to the injected errors (%0d due), %0d codewords above 8 byte errors taken from the model, %0d rows not RS decoded, %0d ones %0d zeros %0d symbols, %0d corrected and %0d uncorrectable codewords",
        test_name, good_blocks, blocks, pm_rs_rows, due, pm_rs_heavy, pm_rs_undecoded, pm_rs_ones, pm_rs_zeros,
        pm_rs_symbols, pm_rs_corr, pm_rs_uncorr);
  endtask

  // Events at the monitor in this cycle. A tick closes the interval with the events of its own cycle,
  // and pm_lat_valid two cycles later must show that interval and the SD and SF states after it.
  task automatic sample_pm_interval();
    logic [PM_COUNTS-1:0][31:0] seen;
    if (!pm_check) return;
    if (dut.u_core.u_pm.pm_lat_valid) begin
      seen = {dut.u_core.u_pm.pm_lat_rs_rows, dut.u_core.u_pm.pm_lat_rs_uncorr, dut.u_core.u_pm.pm_lat_rs_corr,
              dut.u_core.u_pm.pm_lat_rs_symbols, dut.u_core.u_pm.pm_lat_uncorr, dut.u_core.u_pm.pm_lat_blocks,
              dut.u_core.u_pm.pm_lat_zeros, dut.u_core.u_pm.pm_lat_ones};
      pm_intervals++;
      foreach (pm_closed[i])
        if (longint'(seen[i]) != pm_closed[i])
          fail($sformatf("PM interval %0d: latched counter %0d is %0d, events give %0d", pm_intervals, i,
                         seen[i], pm_closed[i]));
      if (dut.u_core.u_pm.pm_sd !== ref_sd || dut.u_core.u_pm.pm_sf !== ref_sf)
        fail($sformatf("PM interval %0d: SD %0b SF %0b, expected %0b %0b", pm_intervals, dut.u_core.u_pm.pm_sd,
                       dut.u_core.u_pm.pm_sf, ref_sd, ref_sf));
    end

    if (dut.u_core.u_pm.pm_blk_valid_q && dut.u_core.u_pm.pm_blk_decoded_q) begin
      longint block = pm_last_out % BLOCK_KEY;
      pm_open[0] += dut.u_core.u_pm.pm_blk_ones_q;
      pm_open[1] += dut.u_core.u_pm.pm_blk_zeros_q;
      pm_open[2]++;
      pm_open[3] += dut.u_core.u_pm.pm_blk_uncorr_q;
      pm_open_code += SFEC_CODE_BITS;
      if (stats.exists(pm_last_out)) pm_open_bits += stats[pm_last_out].model_ones + stats[pm_last_out].model_zeros;
      else fail($sformatf("block result for block %0d with no model result", block));
    end
    if (dut.u_core.u_pm.rs_pm_valid) begin
      pm_open[0] += dut.u_core.u_pm.rs_pm_ones;
      pm_open[1] += dut.u_core.u_pm.rs_pm_zeros;
      pm_open[4] += dut.u_core.u_pm.rs_pm_symbols;
      pm_open[5] += dut.u_core.u_pm.rs_pm_corr;
      pm_open[6] += dut.u_core.u_pm.rs_pm_uncorr;
      if (!pm_rs_check) fail("RS event at the monitor in a test that does not follow RS frame rows");
      if (pm_rs_event_dec) begin
        pm_open[7]++;
        pm_open_code += RS_FROW_BITS;
      end
    end

    if (dut.u_core.u_pm.pm_tick) begin
      if (pm_open_code > 0) begin
        int declared_sd = sd_changes[1];
        int declared_sf = sf_changes[1];
        ref_level(ref_sd, ref_sd_below, sd_changes, over_threshold(sd_thr));
        ref_level(ref_sf, ref_sf_below, sf_changes, over_threshold(sf_thr));
        if (sd_changes[1] != declared_sd) int_event(4, cycle, cycle + 6);
        if (sf_changes[1] != declared_sf) int_event(5, cycle, cycle + 6);
      end
      pm_closed = pm_open;
      foreach (pm_open[i]) pm_open[i] = 0;
      pm_open_bits = 0;
      pm_open_code = 0;
    end
  endtask

  // 2^32 C >= T W, exact
  function automatic bit over_threshold(input logic [31:0] threshold);
    logic [127:0] lhs = 128'(pm_open_bits) << 32;
    logic [127:0] rhs = 128'(threshold) * 128'(pm_open_code);
    return lhs >= rhs;
  endfunction

  // Declared by one interval over the threshold, cleared by the third in a row that is not
  task automatic ref_level(inout bit level, inout int below, inout int changes[2], input bit over);
    if (over) begin
      if (!level) changes[1]++;
      level = 1'b1;
      below = 0;
    end else if (level && ++below == 3) begin
      level = 1'b0;
      below = 0;
      changes[0]++;
    end
  endtask

  // Register port. The cfg_* variables are the tests' view of the controls, and every change is
  // copied into its register through the queue below. Reads wait in the same queue.
  localparam int INTS = 13;

  cgf_apb apb = new();
  logic [31:0] reg_image[int];
  int commit_tags[$];
  bit preset_level = 1'b1;

  function automatic int apb_push(input bit write, input int addr, input logic [31:0] data);
    return apb.push(write, addr, data);
  endfunction

  function automatic void image(input int addr, input logic [31:0] value);
    if (!reg_image.exists(addr) || reg_image[addr] !== value) begin
      reg_image[addr] = value;
      void'(apb_push(1'b1, addr, value));
    end
  endfunction

  // What the registers hold after presetn
  function automatic void reset_images();
    reg_image.delete();
    reg_image[REG_FEC_CTRL] = 32'h0000_2000;
    reg_image[REG_INJ_CTRL] = '0;
    reg_image[REG_INJ_THR]  = '0;
    reg_image[REG_SD_THR]   = SD_THR_RESET;
    reg_image[REG_SF_THR]   = SF_THR_RESET;
    for (int n = 0; n < 16; n++) reg_image[REG_INJ_MASK0+4*n] = '0;
  endfunction

  task automatic apb_mirror();
    image(REG_INJ_CTRL, {cfg_inj_mask_word, cfg_inj_mask_mfas, 14'd0, cfg_inj_mask_en, cfg_inj_rand_en});
    image(REG_INJ_THR, {16'd0, cfg_inj_rand_thr});
    image(REG_SD_THR, sd_thr);
    image(REG_SF_THR, sf_thr);
    for (int n = 0; n < 16; n++) image(REG_INJ_MASK0 + 4 * n, cfg_inj_mask[511-32*n-:32]);
    image(REG_FEC_CTRL, {15'd0, cfg_fec_bypass, 2'd0, cfg_fec_lead, 7'd0, cfg_fec_mode});
    if (cfg_fec_commit) commit_tags.push_back(apb_push(1'b1, REG_FEC_CMD, 32'h1));
  endtask

  // One step of the APB master per cycle. A transfer in flight when presetn falls is lost. Every cycle
  // outside the register reset samples STATUS for a read that completes in the next one.
  task automatic apb_step();
    apb_phase_e phase = apb.step(preset_level, pready, prdata, pslverr, cycle);
    psel    <= apb.psel;
    penable <= apb.penable;
    paddr   <= apb.paddr;
    pwrite  <= apb.pwrite;
    pwdata  <= apb.pwdata;
    pstrb   <= apb.pstrb;
    if (phase == APB_CUT) fail($sformatf("register access to 0x%03x cut by presetn", apb.op.addr));
    if (phase == APB_DONE) begin
      apb_reference[apb.op.tag] = reg_reference(apb.op.addr);
      if (pslverr && apb.op.write && apb.op.addr != REG_FEC_CMD)
        fail($sformatf("register write to 0x%03x refused", apb.op.addr));
      if (apb.op.write && apb.op.addr == REG_INT_STATUS) int_clear_bits(apb.op.data[INTS-1:0], cycle);
      if (apb.op.write && apb.op.addr == REG_FEC_CTRL) line_fec_ctrl_written(apb.op.data[16]);
    end
    if (phase != APB_RESET && phase != APB_CUT) status_prev = status_now();
  endtask

  logic [31:0] status_prev = '0;
  logic [31:0] apb_reference[int];
  int final_reads[$];
  localparam int FINAL_READS[13] = '{
      REG_STATUS, 'h01C, 'h084, 'h088, 'h08C, 'h100, 'h104, 'h108, 'h10C, 'h110, 'h114, 'h118, 'h11C
  };

  function automatic logic [31:0] status_now();
    return {21'd0, sts_fec_pending, sts_fec_mode_rx, sts_fec_mode_tx, 1'b0, dut.u_core.u_csr.sts_flip_oob, sts_tx_underrun, dut.u_core.pm_sf, dut.u_core.pm_sd, sts_oom,
            sts_lof, sts_oof};
  endfunction

  function automatic logic [31:0] reg_reference(input int addr);
    case (addr)
      REG_STATUS: return status_prev;
      'h01C: return sts_inj_count;
      'h084: return 32'(sts_tx_discard);
      'h088: return sts_rs_corrected;
      'h08C: return sts_rs_uncorrectable;
      'h100: return dut.u_core.pm_lat_ones;
      'h104: return dut.u_core.pm_lat_zeros;
      'h108: return dut.u_core.pm_lat_blocks;
      'h10C: return dut.u_core.pm_lat_uncorr;
      'h110: return dut.u_core.pm_lat_rs_symbols;
      'h114: return dut.u_core.pm_lat_rs_corr;
      'h118: return dut.u_core.pm_lat_rs_uncorr;
      'h11C: return dut.u_core.pm_lat_rs_rows;
      default: return 'x;
    endcase
  endfunction

  // A read answered as expected
  task automatic check_read(input int tag, input logic [31:0] want, input string what);
    string problem = apb.check_read(tag, want, what);
    if (problem != "") fail(problem, 1'b1);
  endtask

  // Expected interrupts. Each source gives windows of cycles in which its event falls, taken from the
  // model's streams and from our own stimulus, never from inside the design. A bit must read as set
  // when one of its sure windows closed before the read, after the last write of 1 to the bit, and
  // away from the cycles in which no event is taken. It may read as set when any window reaches past
  // that write. The slack covers our cycle count against the register file's edges.
  typedef struct {
    longint lo;
    longint hi;
    bit sure;
  } int_window_t;
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int INT_SLACK = 2;
  // INT_STATUS.UNCORR is set in the cycle after buf_pm_done, 1,152 cycles after word 1911 leaves
  localparam int UNCORR_DELAY = 1153;
  int_window_t int_windows[INTS][$];
  longint int_cleared[INTS];
  int_window_t int_blind[$];
  longint int_rst_from = -1;
  longint int_preset_from = -1;
  longint rx_block_cycle[longint];
  longint out_last_cycle[longint];
  longint fec_check_prev = -1;
  longint lof_fas_first = -1;
  bit int_in_frame = 1'b0;
  logic [INTS-1:0] expect_int_mid = '0;
  logic [INTS-1:0] expect_int_end = '0;
  logic [INTS-1:0] expect_int_clear = '0;
  int int_read_block = -1;
  int int_mid_tag = -1;
  longint int_mid_issue = -1;
  bit int_mid_done = 1'b0;

  function automatic void int_event(input int index, input longint lo, input longint hi, input bit sure = 1'b1);
    int_window_t window;
    window.lo = lo;
    window.hi = hi;
    window.sure = sure;
    int_windows[index].push_back(window);
  endfunction

  function automatic void int_clear_bits(input logic [INTS-1:0] bits, input longint at);
    for (int i = 0; i < INTS; i++) if (bits[i]) int_cleared[i] = at;
  endfunction

  // Resets: no event is taken while either is held, and a register reset clears every bit
  // We restart the client slots at the request, while the ports still work for two cycles and the
  // framer is in mid-frame, so the frame start we offer there may leave a slot without a transfer.
  function automatic void int_rst_fall(input longint at);
    int_in_frame = !acquiring;
    int_rst_from = at;
    int_event(6, at - 1, at + 3, 1'b0);
  endfunction

  function automatic void int_rst_rise(input longint at, input bit with_preset);
    int_window_t window;
    window.lo = int_rst_from;
    window.hi = at + 1;
    int_blind.push_back(window);
    int_rst_from = -1;
    // The status is compared with its value from before a datapath reset alone
    if (!with_preset && int_in_frame) begin
      int_event(0, at + 2, at + 10);
      int_event(2, at + 2, at + 10);
    end
  endfunction

  function automatic void int_preset_fall(input longint at);
    int_preset_from = at;
  endfunction

  function automatic void int_preset_rise(input longint at);
    int_window_t window;
    window.lo = int_preset_from;
    window.hi = at + 6;
    int_blind.push_back(window);
    int_preset_from = -1;
    int_clear_bits('1, at + 6);
  endfunction

  function automatic bit int_blinded(input int_window_t window);
    if (int_rst_from >= 0 && window.hi >= int_rst_from) return 1'b1;
    if (int_preset_from >= 0 && window.hi >= int_preset_from) return 1'b1;
    foreach (int_blind[i]) if (window.lo <= int_blind[i].hi && window.hi >= int_blind[i].lo) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [INTS-1:0] int_must(input longint at);
    logic [INTS-1:0] bits = '0;
    for (int b = 0; b < INTS; b++)
      foreach (int_windows[b][i]) begin
        int_window_t window = int_windows[b][i];
        if (window.sure && window.lo > int_cleared[b] + INT_SLACK && window.hi <= at && !int_blinded(window))
          bits[b] = 1'b1;
      end
    return bits;
  endfunction

  // RS counts of a block whose last word has not left yet may already be in RS_UNCORR
  function automatic logic [INTS-1:0] int_may(input longint at);
    logic [INTS-1:0] bits = '0;
    for (int b = 0; b < INTS; b++)
      foreach (int_windows[b][i])
        if (int_windows[b][i].hi >= int_cleared[b] - INT_SLACK && int_windows[b][i].lo <= at) bits[b] = 1'b1;
    foreach (rx_block_cycle[key]) begin
      rx_status_t status;
      if (key / BLOCK_KEY != epoch || out_last_cycle.exists(key)) continue;
      if (rx_status(key % BLOCK_KEY, status) != 0 || status.uncorr != 0) bits[11] = 1'b1;
    end
    return bits;
  endfunction

  // The last word of a block is out. A decoded super-FEC block that the model leaves uncorrectable
  // sets UNCORR 1,156 cycles later. A block that may be cut or undecoded only may, and RS blocks never.
  task automatic int_block_out(input longint block, input longint key);
    int mode = block_mode(block);
    rx_status_t status;
    out_last_cycle[key] = cycle;
    if (mode != 1 && class_of(block) == CLASS_DECODED && stats[key].model_uncorr > 0)
      int_event(3, cycle + UNCORR_DELAY - INT_SLACK, cycle + UNCORR_DELAY + INT_SLACK + 1);
    else if (mode != 1 && class_of(block) != CLASS_DECODED)
      int_event(3, cycle - 4 * CGF_BLK_INFO_WORDS, cycle + UNCORR_DELAY + INT_SLACK + 1, 1'b0);
    if (rx_status(block, status) != 0)
      int_event(11, rx_block_cycle.exists(key) ? rx_block_cycle[key] : 0, cycle, 1'b0);
    else if (status.uncorr != 0)
      int_event(11, rx_block_cycle.exists(key) ? rx_block_cycle[key] : 0, cycle,
                class_of(block) == CLASS_DECODED && rx_block_cycle.exists(key));
  endtask

  task automatic int_args();
    int value;
    if ($value$plusargs("expect_int_mid=%h", value)) expect_int_mid = INTS'(value);
    if ($value$plusargs("expect_int_end=%h", value)) expect_int_end = INTS'(value);
    if ($value$plusargs("expect_int_clear=%h", value)) expect_int_clear = INTS'(value);
    void'($value$plusargs("int_read_block=%d", int_read_block));
    foreach (int_cleared[i]) int_cleared[i] = -1;
    if (client_loop) begin
      int_event(6, 0, NEVER, 1'b0);
      int_event(7, 0, NEVER, 1'b0);
    end
    if (pm_tick_period > 0 && !pm_check) begin
      int_event(4, 0, NEVER, 1'b0);
      int_event(5, 0, NEVER, 1'b0);
    end
    // The blocks around an MFAS jump are not the position model's, so their results give no sure event
    if (drop_word >= 0) begin
      int_event(3, 0, NEVER, 1'b0);
      int_event(11, 0, NEVER, 1'b0);
    end
  endtask

  // INT_STATUS read in mid-run, then every bit cleared
  task automatic int_mid_step();
    if (int_read_block < 0 || int_mid_done) return;
    if (int_mid_tag < 0 && tx_slot == longint'(int_read_block) * CGF_BLK_INFO_WORDS + COMMIT_SLOT + 100) begin
      int_mid_tag = apb_push(1'b0, REG_INT_STATUS, '0);
      int_mid_issue = cycle;
      void'(apb_push(1'b1, REG_INT_STATUS, 32'h1FFF));
    end
    if (int_mid_tag >= 0 && apb.data.exists(int_mid_tag)) begin
      logic [31:0] seen = apb.data[int_mid_tag];
      logic [INTS-1:0] must = int_must(int_mid_issue);
      logic [INTS-1:0] may = int_may(cycle);
      int_mid_done = 1'b1;
      $display("%s interrupts in block %0d: INT_STATUS 0x%04x, must 0x%04x, may 0x%04x", test_name, int_read_block,
               seen, must, may);
      if ((must & ~seen[INTS-1:0]) != 0 || (seen[INTS-1:0] & ~may) != 0 || seen[31:INTS] != 0)
        fail($sformatf("INT_STATUS 0x%04x in block %0d, expected 0x%04x and at most 0x%04x", seen,
                       int_read_block, must, may), 1'b1);
      if ((expect_int_mid & ~must) != 0)
        fail($sformatf("interrupts 0x%04x not due by block %0d, the test needs 0x%04x", must, int_read_block,
                       expect_int_mid), 1'b1);
    end
  endtask

  // Loss of frame at the top. Once the FAS errors have taken the aligner out of frame, every interrupt
  // bit is cleared and only LOF is enabled, so irq must stay low until LOF is declared, rise within a
  // few cycles of it, and drop for good once the LOF bit is written with 1.
  // The CI build passes a short CGF_LOF_FRAMES. A build without it leaves the top's own default in
  // place and expects the specified 2568 frames.
`ifdef CGF_TB_LOF_FRAMES
  defparam dut.CGF_LOF_FRAMES = `CGF_TB_LOF_FRAMES;
  localparam int LOF_FRAMES = `CGF_TB_LOF_FRAMES;
`else
  localparam int LOF_FRAMES = 2568;
`endif
  localparam int LOF_IRQ_CYCLES = 12;
  localparam int LOF_WAIT_OOF = 0;
  localparam int LOF_ENABLE = 1;
  localparam int LOF_QUIET = 2;
  localparam int LOF_DECLARED = 3;
  localparam int LOF_CLEARING = 4;
  localparam int LOF_RESTORE = 5;
  localparam int LOF_RESYNC = 6;
  localparam int LOF_CLEARED = 7;
  localparam int LOF_DONE = 8;
  int lof_stage = LOF_WAIT_OOF;
  longint lof_restore_frame = -1;
  longint rx_frame_cycles[$];
  bit lof_seen_sync = 1'b0;
  bit lof_oof_q = 1'b1;
  bit lof_lof_q = 1'b0;
  longint lof_oof_rise = -1;
  longint lof_rise = -1;
  longint lof_irq_rise = -1;
  longint lof_oof_fall = -1;
  longint lof_fall = -1;
  longint lof_quiet_from = -1;
  int lof_frames_set = -1;
  int lof_frames_clear = -1;
  int lof_tag_enable = -1;
  int lof_tag_status = -1;
  int lof_tag_before = -1;
  int lof_tag_write = -1;
  int lof_tag_after = -1;
  int lof_tag_status_end = -1;
  int lof_tag_int_end = -1;

  // Frame word 0 line words from the one behind the first status edge to the one behind the second.
  // The window opens half a frame early, so a status registered once more on its way to the top still
  // finds its own line word.
  function automatic int frames_between(input longint from_cycle, input longint to_cycle);
    int count = 0;
    foreach (rx_frame_cycles[i])
      if (rx_frame_cycles[i] + CGF_RXA_LAT >= from_cycle - CGF_GB_PERIOD / 2 &&
          rx_frame_cycles[i] + CGF_RXA_LAT <= to_cycle)
        count++;
    return count;
  endfunction

  task automatic lof_step();
    if (!lof_test || !rst_n) return;
    if (lof_stage >= LOF_QUIET && lof_stage != LOF_DECLARED && lof_quiet_from >= 0 && cycle >= lof_quiet_from &&
        lof_stage != LOF_DONE && irq)
      fail($sformatf("irq high in LOF stage %0d with only LOF enabled and its bit clear", lof_stage));

    case (lof_stage)
      LOF_WAIT_OOF: begin
        if (!sts_oof) lof_seen_sync = 1'b1;
        if (lof_seen_sync && sts_oof && !lof_oof_q) begin
          lof_oof_rise = cycle;
          void'(apb_push(1'b1, REG_INT_STATUS, 32'h1FFF));
          lof_tag_enable = apb_push(1'b1, REG_INT_ENABLE, 32'h0002);
          lof_stage = LOF_ENABLE;
        end
      end
      LOF_ENABLE: begin
        if (apb.data.exists(lof_tag_enable)) begin
          lof_quiet_from = cycle + 3;
          lof_stage = LOF_QUIET;
        end
        if (sts_lof) fail("LOF declared before the interrupt bits were cleared", 1'b1);
      end
      LOF_QUIET: begin
        if (!sts_oof) fail("aligner back in frame while the FAS is still errored", 1'b1);
        if (sts_lof && !lof_lof_q) begin
          lof_rise = cycle;
          lof_frames_set = frames_between(lof_oof_rise, lof_rise);
          lof_stage = LOF_DECLARED;
        end
      end
      LOF_DECLARED: begin
        if (irq && lof_irq_rise < 0) lof_irq_rise = cycle;
        if (lof_irq_rise >= 0 && !irq) fail("irq dropped with LOF set and enabled", 1'b1);
        if (cycle == lof_rise + LOF_IRQ_CYCLES) begin
          if (lof_irq_rise < 0)
            fail($sformatf("irq not raised within %0d cycles of LOF", LOF_IRQ_CYCLES), 1'b1);
          lof_tag_status = apb_push(1'b0, REG_STATUS, '0);
          lof_tag_before = apb_push(1'b0, REG_INT_STATUS, '0);
          lof_tag_write  = apb_push(1'b1, REG_INT_STATUS, 32'h0002);
          lof_tag_after  = apb_push(1'b0, REG_INT_STATUS, '0);
          lof_quiet_from = -1;
          lof_stage = LOF_CLEARING;
        end
      end
      LOF_CLEARING: begin
        // The write's access cycle comes two cycles after apb_start, and irq follows the bit a cycle later
        if (apb.data.exists(lof_tag_write) && lof_quiet_from < 0) lof_quiet_from = apb.start[lof_tag_write] + 4;
        if (apb.data.exists(lof_tag_after)) begin
          logic [31:0] status = apb.data[lof_tag_status];
          logic [31:0] raised = apb.data[lof_tag_before];
          logic [31:0] cleared = apb.data[lof_tag_after];
          if (status[1:0] != 2'b11) fail($sformatf("STATUS 0x%08x during LOF, expected OOF and LOF", status), 1'b1);
          if (!raised[1]) fail($sformatf("INT_STATUS 0x%08x after LOF, LOF bit clear", raised), 1'b1);
          if (cleared[1]) fail($sformatf("INT_STATUS 0x%08x after writing 1 to LOF", cleared), 1'b1);
          lof_stage = LOF_RESTORE;
        end
      end
      LOF_RESTORE: begin
        if (!sts_oof) begin
          lof_oof_fall = cycle;
          lof_stage = LOF_RESYNC;
        end
      end
      LOF_RESYNC: begin
        if (sts_oof) fail("aligner out of frame again after the FAS was restored", 1'b1);
        if (!sts_lof) begin
          lof_fall = cycle;
          lof_frames_clear = frames_between(lof_oof_fall, lof_fall);
          lof_stage = LOF_CLEARED;
        end
      end
      LOF_CLEARED: begin
        if (cycle == lof_fall + LOF_IRQ_CYCLES) begin
          lof_tag_status_end = apb_push(1'b0, REG_STATUS, '0);
          lof_tag_int_end = apb_push(1'b0, REG_INT_STATUS, '0);
        end
        if (apb.data.exists(lof_tag_int_end)) begin
          logic [31:0] status = apb.data[lof_tag_status_end];
          logic [31:0] pending = apb.data[lof_tag_int_end];
          if (status[1:0] != 2'b00) fail($sformatf("STATUS 0x%08x after LOF cleared", status), 1'b1);
          if (pending[1]) fail($sformatf("INT_STATUS 0x%08x, LOF set again by its clearing", pending), 1'b1);
          void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
          lof_stage = LOF_DONE;
        end
      end
      default: ;
    endcase
    lof_oof_q = sts_oof;
    lof_lof_q = sts_lof;
  endtask

  task automatic lof_report();
    if (!lof_test) return;
    if (lof_stage != LOF_DONE) begin
      fail($sformatf("LOF test stopped in stage %0d", lof_stage), 1'b1);
      return;
    end
    if (lof_frames_set != LOF_FRAMES || lof_frames_clear != LOF_FRAMES)
      fail($sformatf("LOF declared after %0d frames out of frame and cleared after %0d in frame, expected %0d",
                     lof_frames_set, lof_frames_clear, LOF_FRAMES), 1'b1);
    $display(
        "%s loss of frame: declared after %0d frames out of frame, cleared after %0d in frame (CGF_LOF_FRAMES %0d), irq %0d cycles after LOF, FAS restored at frame %0d",
        test_name, lof_frames_set, lof_frames_clear, LOF_FRAMES, lof_irq_rise - lof_rise, lof_restore_frame);
  endtask

  longint preset_cycle = -1;
  int mode_stage = 0;
  int mode_tag = -1;
  longint mode_cycle = -1;
  int mode_checked = 0;

  task automatic check_mode(input int tag, input bit mode, input string what);
    logic [31:0] value = apb.data[tag];
    if (apb.slverr[tag] || value[8] !== mode || value[9] !== mode || value[10] !== 1'b0)
      fail($sformatf("STATUS 0x%08x %s, expected both modes %0d and nothing pending", value, what, mode), 1'b1);
    if (sts_fec_mode_tx !== mode || sts_fec_mode_rx !== mode)
      fail($sformatf("active modes tx %0b rx %0b %s, expected %0d", sts_fec_mode_tx, sts_fec_mode_rx, what, mode),
           1'b1);
    mode_checked++;
    $display("%s modes %s: STATUS 0x%08x", test_name, what, value);
  endtask
  longint preset_release = -1;
  int after_reset_tag = -1;
  int after_preset_tag = -1;
  int id_tag = -1;
  int final_tag = -1;
  longint final_cycle = -1;
  logic [INTS-1:0] final_expect_issue = '0;
  logic [INTS-1:0] final_expect_answer = '0;
  bit final_answered = 1'b0;
  bit final_irq = 1'b0;

  // Summary
  task automatic report();
    int blocks = 0;
    longint model_flips = 0;
    longint dut_flips = 0;
    longint residual = 0;
    longint model_residual = 0;
    int flagged_blocks = 0;
    int model_flagged_blocks = 0;
    int residual_blocks = 0;

    // The mode test ends in the second reset, so only the checks made so far count
    if (mode_reset) begin
      if (mode_checked != 2) fail($sformatf("%0d of 2 mode checks made", mode_checked), 1'b1);
      if (errors == 0) $display("PASS: %s (%0d words checked before the resets)", test_name, words_checked);
      else $display("FAIL: %s (%0d failed checks, %0d words checked)", test_name, errors, words_checked);
      return;
    end

    if (line_check) begin
      line_report();
    end else begin
      foreach (stats[key]) begin
        longint block = key % BLOCK_KEY;
        int run = int'(key / BLOCK_KEY);
        if (run != epoch || block == 0 || block > last_block) continue;
        blocks++;
        if (class_of(block) == CLASS_LOST) continue;
        if (stats[key].out_words != CGF_BLK_INFO_WORDS)
          fail($sformatf(
               "block %0d: %0d words out, %0d in", block, stats[key].out_words, CGF_BLK_INFO_WORDS),
               1'b1);
        if (stats[key].flagged > 0) flagged_blocks++;
        if (stats[key].model_flagged > 0) model_flagged_blocks++;
        if (stats[key].model_residual > 0) residual_blocks++;
        model_flips += stats[key].model_flips;
        dut_flips += stats[key].dut_flips;
        residual += stats[key].residual;
        model_residual += stats[key].model_residual;
        // Block totals against the model as well as word by word
        if (drop_word < 0 && class_of(block) == CLASS_DECODED && (stats[key].dut_flips != stats[key].model_flips ||
            stats[key].residual != stats[key].model_residual || stats[key].flagged != stats[key].model_flagged))
          fail($sformatf(
               "block %0d: %0d info flips, %0d residual, %0d words flagged, model %0d, %0d and %0d",
               block, stats[key].dut_flips, stats[key].residual, stats[key].flagged, stats[key].model_flips,
               stats[key].model_residual, stats[key].model_flagged), 1'b1);
        if (expect_clean && class_of(
                block
            ) == CLASS_DECODED && (stats[key].residual != 0 || stats[key].flagged != 0))
          fail($sformatf(
               "block %0d: %0d residual bit errors, %0d words flagged",
               block,
               stats[key].residual,
               stats[key].flagged
               ), 1'b1);
        if (verbose || stats[key].flagged > 0)
          $display(
              "  block %0d: %0d words, %0d flagged, info flips dut %0d model %0d, model flips %0d ones %0d zeros, model uncorrectable %0d, residual %0d, latency %0d",
              block,
              stats[key].out_words,
              stats[key].flagged,
              stats[key].dut_flips,
              stats[key].model_flips,
              stats[key].model_ones,
              stats[key].model_zeros,
              stats[key].model_uncorr,
              stats[key].residual,
              stats[key].first_out - stats[key].last_in
          );
      end
      if (blocks != last_block)
        fail($sformatf("%0d of %0d blocks finished", blocks, last_block), 1'b1);
      if (restart_block >= 0) begin
        int want_before = CGF_D_RX - nominal_span(0);
        int want_after = CGF_D_RX - nominal_span(restart_words % CGF_GB_WORDS);
        $display("%s restart: %0d idle words in block %0d, %0d words of blocks %0d and %0d ignored, block latency %0d before and %0d after (spans %0d and %0d)",
                 test_name, restart_sent, restart_block, restart_ignored, restart_block, restart_block + 1, latency_before,
                 latency_ref, nominal_span(0), nominal_span(restart_words % CGF_GB_WORDS));
        if (restart_sent != restart_words || restart_blind)
          fail("the receiver did not come back after the restart", 1'b1);
        if (latency_before != want_before || latency_ref != want_after || want_before == want_after)
          fail($sformatf("block latency %0d before the restart and %0d after, expected %0d and %0d", latency_before,
                         latency_ref, want_before, want_after), 1'b1);
      end
      if (drop_word >= 0) begin
        $display(
            "%s MFAS jump: %0d far-end frames dropped at its line word %0d, multiframe lost %0d times in the aligned model, %0d words checked against it, %0d words of received frames %0d to %0d corrected by it",
            test_name, drop_frames, drop_word, align_oom_count, al_checked, al_fixed_near,
            drop_word / CGF_FRAME_WORDS - 2, drop_word / CGF_FRAME_WORDS + 9);
        $display("%s out-of-frame flag: %0d words where the first lane and the word's sync give different values, %0d of them as the first lane",
                 test_name, al_oof_split, al_oof_first_lane);
        if (align_oom_count == 0) fail("the aligned model never left multiframe, so the MFAS did not jump", 1'b1);
        if (expect_fixed_near && al_fixed_near == 0) fail("no word next to the MFAS jump corrected in the aligned model", 1'b1);
        if (al_checked < longint'(last_block) * CGF_BLK_INFO_WORDS)
          fail($sformatf("%0d words checked against the aligned model", al_checked), 1'b1);
      end
      if (far_sfec) begin
        $display("%s far end: %0d words of decoded blocks compared with the far end's client words", test_name,
                 sent_compared);
        if (sent_compared < longint'(last_block) * CGF_BLK_INFO_WORDS)
          fail($sformatf("%0d words compared with the far end's", sent_compared), 1'b1);
      end
      if (expect_flagged >= 0 && flagged_blocks != expect_flagged)
        fail($sformatf("%0d blocks flagged, expected %0d", flagged_blocks, expect_flagged), 1'b1);
    end
    if (sts_tx_underrun != underrun_seen)
      fail($sformatf(
           "sts_tx_underrun %0b after %s",
           sts_tx_underrun,
           underrun_seen ? "an underrun" : "no underrun"
           ), 1'b1);
    if (!client_loop && sts_tx_discard != 0)
      fail($sformatf("sts_tx_discard %0d with every frame start in place", sts_tx_discard), 1'b1);
    if (flip_oob_cycles != 0)
      fail($sformatf("sts_flip_oob high in %0d cycles", flip_oob_cycles), 1'b1);
    if (sts_inj_count != 32'(inj_bits))
      fail($sformatf("sts_inj_count %0d, the injector flipped %0d bits", sts_inj_count, inj_bits), 1'b1);
    if (latency_blocks < 2 && !line_check)
      fail($sformatf("block latency measured on %0d blocks only", latency_blocks), 1'b1);
    if (enc_words == 0) fail("no encoder latency measured", 1'b1);
    if (jitter > 0 && (tx_gearbox.early_words == 0 || tx_gearbox.late_words == 0 ||
                       rx_gearbox.early_words == 0 || rx_gearbox.late_words == 0))
      fail($sformatf("jitter %0d not reached at both ends on both gearboxes", jitter), 1'b1);

    $display("%s rx delay: %0d words, each out CGF_D_RX = %0d cycles after its first lane",
             test_name, words_checked, CGF_D_RX);
    if (!line_check)
      $display("%s block latency: %0d..%0d cycles over %0d blocks (limit %0d)", test_name,
               latency_min, latency_max, latency_blocks, LATENCY_LIMIT);
    $display(
        "%s encoder latency: %0d cycles on %0d words (limit %0d), first request taken %0d cycles after rst_n release",
        test_name, enc_latency, enc_words, ENC_LATENCY_LIMIT, release_to_accept);
    $display(
        "%s tx requests: %0d answered CGF_D_TX = %0d cycles later, jitter %0d, %0d words at -J and %0d at +J (rx %0d and %0d)",
        test_name, tx_answered, CGF_D_TX, jitter, tx_gearbox.early_words, tx_gearbox.late_words,
        rx_gearbox.early_words, rx_gearbox.late_words);
    if (line_check) begin
      $display("%s line errors: %0d injected", test_name, injected);
    end else begin
      $display(
          "%s words: %0d checked, %0d blocks of %0d words, %0d out of frame while acquiring, %0d lost to the reset",
          test_name, words_checked, blocks, CGF_BLK_INFO_WORDS, words_oof_acquire, words_lost_reset);
      $display(
          "%s flips: dut %0d, model %0d on info bits, %0d residual, %0d blocks flagged, %0d errors injected",
          test_name, dut_flips, model_flips, residual, flagged_blocks, injected);
      $display(
          "%s model: %0d residual bits in %0d blocks, %0d blocks flagged",
          test_name, model_residual, residual_blocks, model_flagged_blocks);
    end
    fec_report();
    pm_report();
    lof_report();
    check_read(after_reset_tag, both_resets ? 32'h0 : SCRATCH_VALUE, "SCRATCH in the first cycle after rst_n");
    check_read(after_preset_tag, 32'h0, "SCRATCH in the first cycle after presetn");
    check_read(id_tag, ID_VALUE, "ID after presetn");
    if (client_loop) begin
      if (loop_words < 2 * CGF_FRAME_INFO_WORDS)
        fail($sformatf("client loopback carried %0d words in step", loop_words), 1'b1);
      $display("%s client loopback: %0d receive words sent on in step", test_name, loop_words);
    end
    foreach (final_reads[i])
      check_read(final_reads[i], apb_reference.exists(final_reads[i]) ? apb_reference[final_reads[i]] : 'x,
                 $sformatf("register 0x%03x at the end of the run", FINAL_READS[i]));
    if (!final_answered) begin
      fail("INT_STATUS not read at the end of the run", 1'b1);
    end else begin
      logic [31:0] seen = apb.data[final_tag];
      if ((final_expect_issue & ~seen[INTS-1:0]) != 0 || (seen[INTS-1:0] & ~final_expect_answer) != 0 ||
          seen[31:INTS] != 0)
        fail($sformatf("INT_STATUS 0x%04x, expected 0x%04x and at most 0x%04x", seen, final_expect_issue,
                       final_expect_answer), 1'b1);
      if (final_irq != (seen != 0)) fail($sformatf("irq %0b with INT_STATUS 0x%04x", final_irq, seen), 1'b1);
      if ((expect_int_end & ~final_expect_issue) != 0)
        fail($sformatf("interrupts 0x%04x due at the end, the test needs 0x%04x", final_expect_issue,
                       expect_int_end), 1'b1);
      if ((expect_int_clear & final_expect_answer) != 0)
        fail($sformatf("interrupts 0x%04x may be set at the end, the test needs 0x%04x clear",
                       final_expect_answer, expect_int_clear), 1'b1);
      if (int_read_block >= 0 && !int_mid_done) fail("INT_STATUS not read in mid-run", 1'b1);
      $display("%s interrupts: INT_STATUS 0x%04x, irq %0b, must 0x%04x, may 0x%04x", test_name, seen, final_irq,
               final_expect_issue, final_expect_answer);
    end

    if (errors == 0)
      $display(
          "PASS: %s (%0d words, %0d tx line words checked)", test_name, words_checked, tx_compared
      );
    else
      $display("FAIL: %s (%0d failed checks, %0d words checked)", test_name, errors, words_checked);
  endtask


  // G.709 scrambler (scr-g709). The keystream is built here from the generating polynomial
  // 1 + x + x^3 + x^12 + x^16 read as delays, so every bit after the 16 ones of the seed is the XOR of
  // the bits 1, 3, 12 and 16 places before it. The same reading of 1 + x^6 + x^7 must give the SDH
  // sequence FE 04 18 51, and the first ten bytes must be the figures of G.709.
  localparam int SCR_FRAMES = 4;
  localparam int SCR_KEY_BITS = CGF_FRAME_WORDS * CGF_WORD - CGF_FAS_BITS;
  localparam logic [7:0] ANN_IDLE = 8'h3F;
  localparam logic [7:0] G709_HEAD[10] = '{8'hFF, 8'hFF, 8'h4E, 8'h91, 8'h05, 8'hD2, 8'h13, 8'h1F, 8'h77, 8'hE7};
  localparam logic [7:0] SDH_HEAD[4] = '{8'hFE, 8'h04, 8'h18, 8'h51};

  function automatic void poly_sequence(input int degree, input int delays[$], input int length, ref bit seq[$]);
    seq.delete();
    for (int n = 0; n < length; n++) begin
      bit value = 1'b1;
      if (n >= degree) begin
        value = 1'b0;
        foreach (delays[i]) value ^= seq[n-delays[i]];
      end
      seq.push_back(value);
    end
  endfunction

  function automatic logic [7:0] sequence_byte(ref bit seq[$], input int index);
    logic [7:0] value = '0;
    for (int k = 0; k < 8; k++) value[7-k] = seq[8*index+k];
    return value;
  endfunction

  // Both resets low for four cycles, then a request in every cycle and an all-zero client with the
  // frame start on its first word. Frame rows 0 to 17 after reset carry zeros in their FEC lanes, so
  // the first four frames are known bit for bit: FAS, MFAS, the idle announcement and zeros.
  task automatic scr_g709_run();
    bit sdh[$];
    bit key[$];
    bit [511:0] key_word[CGF_FRAME_WORDS];
    longint words = 0;
    int checked = 0;

    test_name = "scr-g709";
    poly_sequence(7, '{6, 7}, 32, sdh);
    foreach (SDH_HEAD[i])
      if (sequence_byte(sdh, i) != SDH_HEAD[i])
        fail($sformatf("SDH sequence byte %0d is %02x, G.707 gives %02x", i, sequence_byte(sdh, i), SDH_HEAD[i]),
             1'b1);
    poly_sequence(16, '{1, 3, 12, 16}, SCR_KEY_BITS, key);
    foreach (G709_HEAD[i])
      if (sequence_byte(key, i) != G709_HEAD[i])
        fail($sformatf("keystream byte %0d is %02x, G.709 gives %02x", i, sequence_byte(key, i), G709_HEAD[i]),
             1'b1);
    foreach (key_word[w]) key_word[w] = '0;
    for (int b = 0; b < SCR_KEY_BITS; b++) begin
      int bit_pos = b + CGF_FAS_BITS;
      key_word[bit_pos/CGF_WORD][CGF_WORD-1-bit_pos%CGF_WORD] = key[b];
    end

    #1 rst_n = 1'b0;
    presetn = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    presetn <= 1'b1;
    tx_line_req <= 1'b1;
    s_axis_tvalid <= 1'b1;
    s_axis_tdata <= '0;
    s_axis_tuser <= 1'b1;

    while (words < SCR_FRAMES * CGF_FRAME_WORDS && cycle < 4 * SCR_FRAMES * CGF_FRAME_WORDS) begin
      @(posedge clk);
      cycle++;
      if (s_axis_tvalid && s_axis_tready) s_axis_tuser <= 1'b0;
      if (!tx_line_valid) continue;
      begin
        int frame = int'(words / CGF_FRAME_WORDS);
        int fw = int'(words % CGF_FRAME_WORDS);
        bit [511:0] plain = '0;
        bit [511:0] want;
        if (fw == 0) begin
          plain[511-:CGF_FAS_BITS+8] = {CGF_FAS, 8'(frame)};
          plain[CGF_WORD-1-8*CGF_ANN_BYTE-:8] = ANN_IDLE;
        end
        want = plain ^ key_word[fw];
        if (words == 0) begin
          string seen_text = "";
          string want_text = "";
          for (int k = 7; k <= CGF_ANN_BYTE; k++) begin
            seen_text = {seen_text, $sformatf(" %02x", tx_line_data[CGF_WORD-1-8*k-:8])};
            want_text = {want_text, $sformatf(" %02x", want[CGF_WORD-1-8*k-:8])};
          end
          $display("%s line word 0 of MFAS 0, bytes 7 to 13:%s, G.709 gives%s", test_name, seen_text, want_text);
          if (tx_line_data[CGF_WORD-1-8*7-:56] != want[CGF_WORD-1-8*7-:56])
            fail("bytes 7 to 13 of line word 0 differ from the G.709 keystream", 1'b1);
        end
        if (tx_line_data != want)
          fail($sformatf("line word %0d of MFAS %0d differs from the G.709 scrambled frame, first at bit %0d", fw, frame,
                         first_diff(tx_line_data, want)));
        checked++;
        words++;
      end
    end
    if (checked != SCR_FRAMES * CGF_FRAME_WORDS)
      fail($sformatf("%0d of %0d line words seen", checked, SCR_FRAMES * CGF_FRAME_WORDS), 1'b1);
    if (errors == 0) $display("PASS: %s (%0d tx line words checked)", test_name, checked);
    else $display("FAIL: %s (%0d failed checks, %0d tx line words checked)", test_name, errors, checked);
  endtask

  initial begin
    if ($test$plusargs("scr_g709")) begin
      scr_g709_run();
      if (errors != 0) $fatal(1);
      $finish;
    end
    #1 rst_n = 1'b0;
    presetn = 1'b0;
    preset_level = 1'b0;
    reset_images();
    read_args();
    pm_args();
    int_args();
    pause_args();
    line_args();
    int_rst_fall(0);
    int_preset_fall(0);
    read_case();
    read_line_case();
    check_case();
    tx_gearbox = new(placement, place_seed, jitter, seed + 101, 2, jitter_wander);
    rx_gearbox = new(placement, place_seed, jitter, seed + 202, 2, jitter_wander, jitter_stretch);
    filler_rng = new(seed + 303);
    start_epoch();
    if (line_check) line_start();

    forever begin
      @(posedge clk);
      cycle++;

      // Sample this cycle. A reset that is low from time zero has given the flops no edge, so in
      // simulation they take it only at the first clock edge. The ports are watched from then on.
      if (cycle > 1) begin
        if (!rst_n && cycle >= reset_cycle + 2) check_quiet();
        sample_tx();
        sample_rx();
        sample_pm();
        sample_pm_rs();
        sample_pm_interval();
        lof_step();
        if (sts_flip_oob) flip_oob_cycles++;
      end
      // The run ends once INT_STATUS has been read, and irq is taken in the cycle after the answer
      if (final_answered) begin
        final_irq = irq;
        break;
      end
      if (run_done() && final_tag < 0) begin
        foreach (FINAL_READS[i]) final_reads.push_back(apb_push(1'b0, FINAL_READS[i], '0));
        final_tag = apb_push(1'b0, REG_INT_STATUS, '0);
        final_cycle = cycle;
        final_expect_issue = int_must(cycle);
      end
      if (final_tag >= 0 && apb.data.exists(final_tag)) begin
        final_answered = 1'b1;
        final_expect_answer = int_may(cycle);
      end
      if (final_tag >= 0 && cycle > final_cycle + 200) break;
      if (cycle > watchdog) begin
        fail($sformatf("watchdog at %0d cycles", watchdog), 1'b1);
        break;
      end

      // Register side out of reset first, so that its controls are in place before the datapath
      if (!preset_level && epoch == 0 && preset_cycle < 0 && cycle == 2) begin
        presetn <= 1'b1;
        preset_level = 1'b1;
        int_preset_rise(cycle + 1);
        void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
        void'(apb_push(1'b1, REG_SCRATCH, SCRATCH_VALUE));
        if (line_loop) void'(apb_push(1'b1, REG_LOOP_CTRL, 32'h1));
        if (client_loop && !loop_switch) void'(apb_push(1'b1, REG_LOOP_CTRL, 32'h2));
      end

      // The reads after the first register reset are checked before the second one takes their place
      if (preset_release >= 0 && preset_word_b >= 0 && tx_words == preset_word_b) begin
        check_read(after_preset_tag, 32'h0, "SCRATCH in the first cycle after the first presetn");
        check_read(id_tag, ID_VALUE, "ID after the first presetn");
        preset_word = preset_word_b;
        preset_word_b = -1;
        preset_cycle = -1;
        preset_release = -1;
      end

      // Register reset alone in mid-traffic, with reads queued for the first cycle after release
      if (preset_level && preset_word >= 0 && preset_cycle < 0 && tx_words == preset_word) begin
        presetn <= 1'b0;
        preset_level = 1'b0;
        int_preset_fall(cycle + 1);
        preset_cycle = cycle + 1;
        reset_images();
      end
      if (!preset_level && preset_cycle >= 0 && preset_release < 0 && cycle >= preset_cycle + RESET_CYCLES) begin
        presetn <= 1'b1;
        preset_level = 1'b1;
        preset_release = cycle + 1;
        int_preset_rise(cycle + 1);
        after_preset_tag = apb_push(1'b0, REG_SCRATCH, '0);
        id_tag = apb_push(1'b0, REG_ID, '0);
        void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
        if (line_loop) void'(apb_push(1'b1, REG_LOOP_CTRL, 32'h1));
      end

      // Reset in mid-traffic
      if (rst_n && epoch == 0 && reset_word >= 0 && (reset_rx ? rx_words : tx_words) == reset_word) begin
        hold_modes();
        rst_n <= 1'b0;
        reset_cycle = cycle + 1;
        int_rst_fall(cycle + 1);
        if (both_resets) int_preset_fall(cycle + 1);
        release_cycle = -1;
        epoch = 1;
        start_epoch();
        if (both_resets) begin
          presetn <= 1'b0;
          preset_level = 1'b0;
          reset_images();
        end
      end

      // Release at the start of a gearbox period, so requests and line words come in the first cycles
      if (!rst_n && release_cycle < 0 && cycle >= reset_cycle + RESET_CYCLES && tx_gearbox.period_start() &&
          tx_gearbox.next_cycle == cycle + 1) begin
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
        int_rst_rise(cycle + 1, epoch > 0 && !preset_level);
        if (epoch > 0 && !preset_level) begin
          presetn <= 1'b1;
          preset_level = 1'b1;
          int_preset_rise(cycle + 1);
        end
        if (epoch > 0) begin
          after_reset_tag = apb_push(1'b0, REG_SCRATCH, '0);
          if (both_resets) void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
          if (line_loop && both_resets) void'(apb_push(1'b1, REG_LOOP_CTRL, 32'h1));
        end
        if (verbose) $display("rst_n released in cycle %0d", release_cycle);
      end

      // RS kept by rst_n alone, then super-FEC after both resets, and the run ends there
      if (mode_reset) begin
        if (mode_stage == 0 && epoch > 0 && release_cycle >= 0 && cycle >= release_cycle + 8) begin
          mode_tag   = apb_push(1'b0, REG_STATUS, '0);
          mode_stage = 1;
        end else if (mode_stage == 1 && apb.data.exists(mode_tag)) begin
          check_mode(mode_tag, 1'b1, "after rst_n alone");
          rst_n   <= 1'b0;
          presetn <= 1'b0;
          preset_level = 1'b0;
          reset_images();
          mode_cycle = cycle;
          mode_stage = 2;
        end else if (mode_stage == 2 && cycle >= mode_cycle + RESET_CYCLES) begin
          rst_n   <= 1'b1;
          presetn <= 1'b1;
          preset_level = 1'b1;
          mode_cycle = cycle;
          mode_stage = 3;
        end else if (mode_stage == 3 && cycle >= mode_cycle + 8) begin
          mode_tag   = apb_push(1'b0, REG_STATUS, '0);
          mode_stage = 4;
        end else if (mode_stage == 4 && apb.data.exists(mode_tag)) begin
          check_mode(mode_tag, 1'b0, "after both resets");
          break;
        end
      end

      // Drive the next cycle
      line_bypass_step();
      if (preset_level) apb_mirror();
      apb_step();
      loop_switch_step();
      tx_line_req <= tx_gearbox.tick(cycle + 1) && (!loop_switch || loop_requests_on);
      drive_client();
      drive_rx(cycle + 1);
      drive_fec();
      pm_tick <= (pm_tick_period > 0 && (cycle + 1) % pm_tick_period == 0) || line_tick_at == cycle + 1;
      line_tick_step();
      if (pm_tick_period > 0 && (cycle + 1) % pm_tick_period == 0) int_event(12, cycle + 1, cycle + 7);
      int_mid_step();
    end

    report();
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
