// Regenerator testbench: a model far end through the model channel into rx_line, tx_line against the model
module tb_cgf_regen;
  import cgf_top_pkg::*;

  localparam int D_REGEN = 5826;
  localparam int LOF_FRAMES = 3;
  localparam int RESET_CYCLES = 16;
  localparam int COMMIT_SLOT = 600;
  localparam int COMMIT_WORD = 600;
  localparam int PRINT_LIMIT = 40;

  localparam int INT_LOF = 1;
  localparam int INT_TX_UNDERRUN = 6;
  localparam int INT_TX_DISCARD = 7;
  localparam int INT_FLIP_OOB = 8;
  localparam int INT_MODE_TX = 9;
  localparam int INT_MODE_RX = 10;
  localparam int STATUS_MODE_TX = 8;
  localparam int STATUS_MODE_RX = 9;
  localparam int STATUS_PENDING = 10;

  // Regenerator path of the model and its check of a transmitted stream (cgf_regen_dpi.c)
  import "DPI-C" function chandle cgf_regen_dpi_new(
    input int reverting,
    input int iterations,
    input int follow,
    input int lof_frames
  );
  import "DPI-C" function void cgf_regen_dpi_free(input chandle regen);
  import "DPI-C" function int cgf_regen_dpi_push(
    input chandle regen,
    input bit [511:0] line
  );
  import "DPI-C" function int cgf_regen_dpi_pop(
    input chandle regen,
    output bit [511:0] line,
    output int block
  );
  import "DPI-C" function int cgf_regen_dpi_lof(input chandle regen);
  import "DPI-C" function int cgf_regen_dpi_request(
    input chandle regen,
    input int block,
    input int mode,
    input int lead
  );
  import "DPI-C" function int cgf_regen_dpi_block(
    input chandle regen,
    input int block,
    output int decoded,
    output int ais_words,
    output int tx_mode,
    output int rx_mode,
    output int first_mfas,
    output int between
  );
  import "DPI-C" function void cgf_regen_dpi_hold(
    input chandle regen,
    input int tx_mode,
    input int rx_mode,
    input int rx_prev_mode
  );
  import "DPI-C" function void cgf_regen_dpi_bypass(
    input chandle regen,
    input int on
  );
  import "DPI-C" function int cgf_regen_dpi_rx_block(
    input chandle regen,
    input int block,
    output int first_mfas,
    output int slot,
    output int mode,
    output int bypass,
    output int rs_corrected,
    output int corrected_words
  );
  import "DPI-C" function void cgf_regen_dpi_rx_modes(
    input chandle regen,
    output int mode,
    output int prev_mode
  );
  import "DPI-C" function int cgf_regen_dpi_block_held(
    input chandle regen,
    input int block,
    output int rows,
    output int symbols
  );
  import "DPI-C" function chandle cgf_regen_dpi_check_new();
  import "DPI-C" function void cgf_regen_dpi_check_free(input chandle check);
  import "DPI-C" function void cgf_regen_dpi_check_push(
    input chandle check,
    input bit [511:0] line,
    input int mode
  );
  import "DPI-C" function void cgf_regen_dpi_check_counts(
    input chandle check,
    output int sfec_blocks,
    output int sfec_bad,
    output int reserved_bad,
    output int rs_rows,
    output int rs_bad,
    output int zero_rows,
    output int zero_bad
  );
  import "DPI-C" function void cgf_regen_dpi_check_frames(
    input chandle check,
    output int frames,
    output int cut_frames,
    output int frames_bad,
    output int slips,
    output int votes,
    output int votes_rs,
    output int ais_frames,
    output int ais_ann_bad
  );

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  logic pm_tick = 1'b0;
  logic rx_line_valid = 1'b0;
  logic [511:0] rx_line_data = '0;
  wire tx_line_valid;
  wire [511:0] tx_line_data;
  logic fec_follow = 1'b0;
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

  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  cgf_regen_top #(
      .CGF_LOF_FRAMES(LOF_FRAMES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .pm_tick      (pm_tick),
      .rx_line_valid(rx_line_valid),
      .rx_line_data (rx_line_data),
      .tx_line_valid(tx_line_valid),
      .tx_line_data (tx_line_data),
      .fec_follow   (fec_follow),
      .psel         (psel),
      .penable      (penable),
      .paddr        (paddr),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Run controls
  string test_name = "regen";
  longint unsigned seed = 1;
  placement_e placement = PLACE_SPREAD;
  longint unsigned place_seed = 1;
  int last_block = 3;
  longint watchdog = 0;
  real ber = 0.0;
  real rs_ber = 0.0;
  longint ber_seed = 1;
  int ber_first = 1;
  int ber_last = -1;
  int far_commit_block = -1;
  int far_commit_mode = 0;
  int tx_commit_block = -1;
  int tx_commit_mode = 0;
  int tx_commit_lead = 32;
  int lof_block = -1;
  int lof_frames_bad = 0;
  longint reset_word = -1;
  longint preset_word = -1;
  int expect_tx_rs = -1;
  int expect_rx_rs = -1;

  // Stimulus of the slip, offset, AIS, announcement and reset cases
  int jitter = 0;
  int offset = 0;
  // Frames the far end never sends, at up to two of its own line words
  longint drop_word[2] = '{-1, -1};
  int drop_frames[2] = '{0, 0};
  longint bits_word = -1;
  int bits_count = 0;
  longint ones_first = -1;
  longint ones_last = -1;
  int ann_first = -1;
  int ann_last = -1;
  int far_start_mode = -1;
  bit far_runs = 1'b0;
  // A far end from MFAS far_mfas that restarts once (frame, bit, MFAS, phase), from cgf_top_far.c
  int far_mfas = -1;
  int far_restart[4];
  bit far_restarts = 1'b0;
  chandle far_c = null;
  // Far end already running RS from its first word, so the receiver joins on a d = 63 vote
  bit far_rs = 1'b0;
  longint both_word = -1;
  int expect_slips = -1;
  bit expect_ais = 1'b0;
  bit expect_join = 1'b0;
  // The run must leave frame rows of an RS block in sync without RS decoding, with line errors in them
  bit expect_held = 1'b0;
  // FEC_CTRL.BYPASS set and cleared at these receive words
  longint bypass_on = -1;
  longint bypass_off = -1;
  bit bypass_level = 1'b0;
  int bypass_step = 0;
  // The blocks from this MFAS count and the next block start must both get no slot
  int expect_noslot = -1;
  longint far_words = 0;
  longint ann_errors = 0;
  longint both_cycle = -1;
  bit both_released = 1'b0;
  int model_block = -1;
  bit rx_switched = 1'b0;
  bit tx_switched = 1'b0;
  bit rx_switched_epoch = 1'b0;
  bit tx_switched_epoch = 1'b0;
  int epoch_tx_mode = 0;
  int epoch_rx_mode = 0;
  int frames_total = 0;
  int cut_total = 0;
  int frames_bad_total = 0;
  int slips_total = 0;
  int votes_total = 0;
  int votes_rs_total = 0;
  int ais_frames_total = 0;
  int ais_ann_bad_total = 0;

  // Models of the current epoch (a datapath reset starts a new one with a far end restarted at MFAS 0)
  chandle far_tx;
  chandle chan;
  chandle model;
  chandle check;
  cgf_gearbox rx_gearbox;
  int epoch = 0;
  longint far_slot = 0;
  int far_mode = 0;
  real chan_ber = 0.0;

  bit lof_expected = 1'b0;
  longint oof_words = 0;

  // Line words, their due cycles and the comparison
  longint cycle = 0;
  longint rx_words = 0;
  longint rx_total = 0;
  longint due[$];
  bit [511:0] expected[$];
  int expected_block[$];
  bit [511:0] seen[$];
  longint tx_words = 0;
  longint tx_compared = 0;
  longint tx_total = 0;
  longint dregen_checked = 0;
  int errors = 0;
  bit feeding = 1'b0;
  longint feed_from = 0;
  longint reset_cycle = -1;
  longint release_cycle = -1;
  longint quiet_from = -1;
  longint quiet_until = -1;
  longint preset_cycle = -1;
  longint preset_release = -1;
  longint injected = 0;

  // Per-run tallies from the model and the stream check
  int sfec_blocks_total = 0;
  int sfec_bad_total = 0;
  int reserved_bad_total = 0;
  int rs_rows_total = 0;
  int rs_bad_total = 0;
  int zero_rows_total = 0;
  int zero_bad_total = 0;
  int first_tx_rs = -1;
  int first_rx_rs = -1;
  int last_tx_mode = 0;
  int last_rx_mode = 0;
  int ais_total = 0;
  int raw_blocks = 0;
  int held_rows_total = 0;
  int held_symbols_total = 0;

  // Modes the datapath keeps through rst_n alone, taken from the model at the fall
  int held_tx_mode = 0;
  int held_rx_mode = 0;
  int held_rx_prev = 0;

  // Register port, one transfer at a time
  cgf_apb apb = new();
  bit preset_level = 1'b0;
  int commit_tag = -1;
  int after_reset_tag = -1;
  int after_preset_tag = -1;
  int id_tag = -1;
  int status_tag = -1;
  int int_tag = -1;
  longint final_cycle = -1;

  int print_limit = PRINT_LIMIT;

  task automatic fail(input string message, input bit loud = 1'b0);
    errors++;
    if (loud || errors <= print_limit)
      $display("FAIL: %s (%s, cycle %0d)", message, test_name, cycle);
  endtask

  function automatic int apb_push(input bit write, input int addr, input logic [31:0] data);
    return apb.push(write, addr, data);
  endfunction

  task automatic apb_step();
    apb_phase_e phase = apb.step(preset_level, pready, prdata, pslverr, cycle);
    psel    <= apb.psel;
    penable <= apb.penable;
    paddr   <= apb.paddr;
    pwrite  <= apb.pwrite;
    pwdata  <= apb.pwdata;
    pstrb   <= apb.pstrb;
    if (phase == APB_CUT) fail($sformatf("register access to 0x%03x cut by presetn", apb.op.addr));
    if (phase == APB_DONE && pslverr && apb.op.write)
      fail($sformatf("register write to 0x%03x refused", apb.op.addr));
  endtask

  task automatic check_read(input int tag, input logic [31:0] want, input string what);
    string problem = apb.check_read(tag, want, what);
    if (problem != "") fail(problem, 1'b1);
  endtask

  task automatic read_args();
    string text;
    real   value;
    read_run_args(test_name, seed, placement, place_seed, last_block, ber, ber_seed, ber_first, ber_last, reset_word,
                  preset_word);
    if ($value$plusargs("rs_ber=%f", value)) rs_ber = value;
    if ($value$plusargs(
            "far_commit=%s", text
        ) && $sscanf(
            text, "%d,%d", far_commit_block, far_commit_mode
        ) != 2)
      $fatal(1, "FAIL: far_commit %s is not block,mode", text);
    if ($value$plusargs(
            "tx_commit=%s", text
        ) && $sscanf(
            text, "%d,%d,%d", tx_commit_block, tx_commit_mode, tx_commit_lead
        ) != 3)
      $fatal(1, "FAIL: tx_commit %s is not block,mode,lead", text);
    fec_follow = $test$plusargs("follow");
    void'($value$plusargs("lof_block=%d", lof_block));
    void'($value$plusargs("lof_frames=%d", lof_frames_bad));
    void'($value$plusargs("expect_tx_rs=%d", expect_tx_rs));
    void'($value$plusargs("expect_rx_rs=%d", expect_rx_rs));
    if (!$value$plusargs("watchdog=%d", watchdog))
      watchdog = (longint'(last_block) + 6) * CGF_BLK_WORDS * CGF_GB_PERIOD / CGF_GB_WORDS + 2 * D_REGEN +
          (reset_word >= 0 ? reset_word * CGF_GB_PERIOD / CGF_GB_WORDS + 2 * D_REGEN : 0);
  endtask

  task automatic read_case_args();
    string text;
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("offset=%d", offset));
    // $sscanf returns -1 rather than 2 when the text ends after one pair, so one pair is parsed again
    // on its own
    if ($value$plusargs(
            "drop=%s", text
        ) && $sscanf(
            text, "%d,%d,%d,%d", drop_word[0], drop_frames[0], drop_word[1], drop_frames[1]
        ) != 4) begin
      drop_word[1] = -1;
      if ($sscanf(text, "%d,%d", drop_word[0], drop_frames[0]) != 2)
        $fatal(1, "FAIL: drop %s is not word,frames with an optional second pair", text);
    end
    if ($value$plusargs("bypass=%s", text) && $sscanf(text, "%d,%d", bypass_on, bypass_off) != 2)
      $fatal(1, "FAIL: bypass %s is not on,off receive word", text);
    if (bypass_on >= 0 && bypass_off <= bypass_on) $fatal(1, "FAIL: bypass must end after it starts");
    void'($value$plusargs("expect_noslot=%d", expect_noslot));
    if ($value$plusargs("bits=%s", text) && $sscanf(text, "%d,%d", bits_word, bits_count) != 2)
      $fatal(1, "FAIL: bits %s is not word,bits", text);
    if ($value$plusargs("ones=%s", text) && $sscanf(text, "%d,%d", ones_first, ones_last) != 2)
      $fatal(1, "FAIL: ones %s is not first,last frame", text);
    if ($value$plusargs("ann_errors=%s", text) && $sscanf(text, "%d,%d", ann_first, ann_last) != 2)
      $fatal(1, "FAIL: ann_errors %s is not first,last block", text);
    void'($value$plusargs("far_start=%d", far_start_mode));
    void'($value$plusargs("far_mfas=%d", far_mfas));
    if ($value$plusargs("far_restart=%s", text)) begin
      if ($sscanf(text, "%d,%d,%d,%d", far_restart[0], far_restart[1], far_restart[2], far_restart[3]) != 4)
        $fatal(1, "FAIL: far_restart %s is not frame,bit,mfas,phase", text);
      far_restarts = 1'b1;
    end
    if (far_restarts && far_mfas < 0) $fatal(1, "FAIL: far_restart needs far_mfas");
    far_runs = $test$plusargs("far_runs");
    far_rs = $test$plusargs("far_rs");
    void'($value$plusargs("both_word=%d", both_word));
    void'($value$plusargs("expect_slips=%d", expect_slips));
    expect_ais  = $test$plusargs("expect_ais");
    expect_join = $test$plusargs("expect_join");
    expect_held = $test$plusargs("expect_held");
    void'($value$plusargs("print_limit=%d", print_limit));
    if (offset < 0 || offset > 511) $fatal(1, "FAIL: offset %0d outside 0..511", offset);
    if (jitter < 0 || jitter > CGF_JITTER) $fatal(1, "FAIL: jitter %0d outside 0..%0d", jitter, CGF_JITTER);
    if (both_word >= 0 && !$test$plusargs("watchdog="))
      watchdog += both_word * CGF_GB_PERIOD / CGF_GB_WORDS + 2 * D_REGEN;
  endtask

  // Stream check of the epoch that ends, added to the run's tallies
  task automatic close_check();
    int sfec_blocks;
    int sfec_bad;
    int reserved_bad;
    int rs_rows;
    int rs_bad;
    int zero_rows;
    int zero_bad;
    int frames;
    int cut_frames;
    int frames_bad;
    int slips;
    int votes;
    int votes_rs;
    int ais_frames;
    int ais_ann_bad;
    if (check == null) return;
    cgf_regen_dpi_check_counts(check, sfec_blocks, sfec_bad, reserved_bad, rs_rows, rs_bad,
                               zero_rows, zero_bad);
    cgf_regen_dpi_check_frames(check, frames, cut_frames, frames_bad, slips, votes, votes_rs,
                               ais_frames, ais_ann_bad);
    frames_total += frames;
    cut_total += cut_frames;
    frames_bad_total += frames_bad;
    slips_total += slips;
    votes_total += votes;
    votes_rs_total += votes_rs;
    ais_frames_total += ais_frames;
    ais_ann_bad_total += ais_ann_bad;
    sfec_blocks_total += sfec_blocks;
    sfec_bad_total += sfec_bad;
    reserved_bad_total += reserved_bad;
    rs_rows_total += rs_rows;
    rs_bad_total += rs_bad;
    zero_rows_total += zero_rows;
    zero_bad_total += zero_bad;
    cgf_regen_dpi_check_free(check);
    check = null;
  endtask

  task automatic start_epoch();
    bit restart = !far_runs || far_tx == null;
    if (restart && far_tx != null) cgf_dpi_tx_free(far_tx);
    if (restart && chan != null) cgf_dpi_chan_free(chan);
    if (model != null) begin
      if (cgf_regen_dpi_lof(model) != 0) lof_expected = 1'b1;
      cgf_regen_dpi_free(model);
    end
    close_check();
    model = cgf_regen_dpi_new(1, 7, int'(fec_follow), LOF_FRAMES);
    cgf_regen_dpi_bypass(model, int'(bypass_level));
    check = cgf_regen_dpi_check_new();
    model_block = -1;
    epoch_tx_mode = 0;
    epoch_rx_mode = 0;
    rx_switched_epoch = 1'b0;
    tx_switched_epoch = 1'b0;
    if (restart && far_mfas >= 0) begin
      if (far_c != null) cgf_top_far_free(far_c);
      far_c = cgf_top_far_new(seed + 404, far_mfas);
      if (far_restarts && cgf_top_far_restart(far_c, far_restart[0], far_restart[1], far_restart[2], far_restart[3]) != 0)
        $fatal(1, "FAIL: far-end restart refused");
    end
    if (restart) begin
      far_tx = cgf_dpi_tx_new();
      if (far_rs) cgf_dpi_tx_hold(far_tx, 1);
      chan = cgf_dpi_chan_new(seed + 64'(epoch), 0.0);
      if (offset > 0) cgf_dpi_chan_offset(chan, offset);
      far_slot = 0;
      far_words = 0;
      far_mode = 0;
      chan_ber = 0.0;
    end
    rx_words = 0;
    tx_words = 0;
    tx_compared = 0;
    expected.delete();
    expected_block.delete();
    if (seen.size() != 0)
      fail($sformatf("%0d transmitted words of the last epoch never compared", seen.size()), 1'b1);
    seen.delete();
  endtask

  // Far end: the model transmitter with seeded client words and an optional change request
  function automatic bit [511:0] far_line();
    bit [511:0] line;
    if (far_c != null) begin
      cgf_top_far_word(far_c, line);
      far_words++;
      return line;
    end
    // A far end that runs on through our resets drops by its own word count in every epoch
    foreach (drop_word[n])
      if (drop_word[n] >= 0 && (epoch == 0 || far_runs) && far_words == drop_word[n])
        for (int k = 0; k < drop_frames[n] * CGF_FRAME_WORDS; k++) void'(far_word());
    line = far_word();

    // Three of the eight announcement bytes of a block wrong, at frames that move from block to block
    if (ann_first >= 0 && epoch == 0 && (far_words - 1) % CGF_FRAME_WORDS == 0) begin
      longint frame = (far_words - 1) / CGF_FRAME_WORDS;
      longint block = frame / CGF_BLK_FRAMES;
      int fi = int'(frame % CGF_BLK_FRAMES);
      int first = int'((3 * block) % CGF_BLK_FRAMES);
      if (block >= ann_first && block <= ann_last && (fi - first + CGF_BLK_FRAMES) % CGF_BLK_FRAMES < 3) begin
        line[511-8*CGF_ANN_BYTE-:8] = line[511-8*CGF_ANN_BYTE-:8] ^ 8'h5A;
        ann_errors++;
      end
    end
    return line;
  endfunction

  function automatic bit [511:0] far_word();
    bit [511:0] line;
    if (far_start_mode >= 0 && epoch == 0 && far_slot == 0 &&
        cgf_dpi_tx_request(far_tx, far_start_mode, CGF_LEAD_MIN) != 0)
      $fatal(1, "FAIL: far end refused its change request at the start");
    while (cgf_dpi_tx_pop(
        far_tx, line
    ) == 0) begin
      int slot = int'(far_slot % CGF_FRAME_INFO_WORDS);
      if (far_commit_block >= 0 && epoch == 0 && far_slot == longint'(far_commit_block) * CGF_BLK_INFO_WORDS +
          COMMIT_SLOT && cgf_dpi_tx_request(
              far_tx, far_commit_mode, CGF_LEAD_MIN
          ) != 0)
        $fatal(1, "FAIL: far end refused its change request");
      void'(cgf_dpi_tx_push(far_tx, client_word(seed, far_slot), slot == 0));
      if (far_slot % CGF_BLK_INFO_WORDS == 0) far_mode = cgf_dpi_tx_mode(far_tx);
      far_slot++;
    end
    far_words++;
    return line;
  endfunction

  // Next received word: far end, channel errors by block, and the FAS corruption of the loss-of-frame test
  function automatic bit [511:0] next_rx_word();
    bit [511:0] line = far_line();
    bit [511:0] hit;
    // A far end that runs on through our resets takes its errors by its own block number
    longint block = (far_runs ? far_words - 1 : rx_words) / CGF_BLK_WORDS;
    longint frame = rx_words / CGF_FRAME_WORDS;
    // A block's pattern reaches into the next block's frame rows 0 to 17, so the channel is only set
    // again when the error rate changes
    if ((far_runs ? far_words - 1 : rx_words) % CGF_BLK_WORDS == 0) begin
      real block_ber = block >= ber_first && block <= ber_last ? (far_mode != 0 ? rs_ber : ber) : 0.0;
      if (block_ber != chan_ber)
        cgf_dpi_chan_set_pattern(chan, int'(block_ber > 0.0), ber_seed, block_ber);
      chan_ber = block_ber;
    end
    if (bits_word >= 0 && epoch == 0 && rx_words == bits_word) cgf_dpi_chan_offset(chan, bits_count);
    injected += cgf_dpi_chan_apply(chan, line, hit);
    if (ones_first >= 0 && epoch == 0 && frame >= ones_first && frame <= ones_last) hit = '1;
    if (lof_block >= 0 && epoch == 0 && rx_words % CGF_FRAME_WORDS == 0 &&
        frame >= CGF_BLK_FRAMES * lof_block + 1 && frame <= CGF_BLK_FRAMES * lof_block + lof_frames_bad)
      hit[511-:CGF_FAS_BITS] = ~hit[511-:CGF_FAS_BITS];
    return hit;
  endfunction

  // Receive line for the next cycle
  task automatic drive_rx(input longint at);
    bit [511:0] word;
    bit sync;
    bit [511:0] want;
    if (!rx_gearbox.tick(at)) begin
      rx_line_valid <= 1'b0;
      return;
    end
    if (!feeding || at < feed_from) begin
      rx_line_valid <= 1'b0;
      return;
    end
    word = next_rx_word();
    sync = cgf_regen_dpi_push(model, word) != 0;
    if (!sync) oof_words++;
    begin
      int block;
      while (cgf_regen_dpi_pop(model, want, block) != 0) begin
        expected.push_back(want);
        expected_block.push_back(block);
      end
    end
    due.push_back(at + D_REGEN);
    rx_words++;
    rx_total++;
    rx_line_valid <= 1'b1;
    rx_line_data  <= word;
  endtask

  // Model view of a transmitted block, once the model has sent it
  task automatic block_report(input int block);
    int decoded;
    int ais_words;
    int tx_mode;
    int rx_mode;
    int first_mfas;
    int between;
    if (cgf_regen_dpi_block(
            model, block, decoded, ais_words, tx_mode, rx_mode, first_mfas, between
        ) != 0) begin
      fail($sformatf("model has no status for block %0d", block));
      return;
    end
    if (tx_mode != 0 && first_tx_rs < 0 && epoch == 0) first_tx_rs = block;
    if (rx_mode != 0 && first_rx_rs < 0 && epoch == 0) first_rx_rs = block;
    if (tx_mode != epoch_tx_mode) {tx_switched, tx_switched_epoch} = 2'b11;
    if (rx_mode != epoch_rx_mode) {rx_switched, rx_switched_epoch} = 2'b11;
    epoch_tx_mode = tx_mode;
    epoch_rx_mode = rx_mode;
    last_tx_mode = tx_mode;
    last_rx_mode = rx_mode;
    ais_total += ais_words;
    if (!decoded) raw_blocks++;
    begin
      int rows;
      int symbols;
      if (cgf_regen_dpi_block_held(model, block, rows, symbols) == 0 && rows > 0) begin
        held_rows_total += rows;
        held_symbols_total += symbols;
        $display("  %s epoch %0d block %0d: %0d RS frame rows in sync not RS decoded, %0d symbols a decode would fix",
                 test_name, epoch, block, rows, symbols);
      end
    end
    if (ais_words > 0 || !decoded || between || first_mfas % CGF_BLK_FRAMES != 0)
      $display(
          "  %s epoch %0d block %0d from MFAS %0d: %0d AIS words, %s%s, rx mode %0d, tx mode %0d",
          test_name,
          epoch,
          block,
          first_mfas,
          ais_words,
          decoded ? "decoded" : "not decoded",
          between ? ", encoder held" : "",
          rx_mode,
          tx_mode
      );
  endtask

  // Transmit line: due cycle of every word, then each word against the model
  task automatic sample_tx();
    while (due.size() > 0 && due[0] < cycle) begin
      fail($sformatf("tx line word due in cycle %0d not sent", due[0]));
      void'(due.pop_front());
    end
    if (tx_line_valid) begin
      if (quiet_from >= 0 && cycle >= quiet_from && (quiet_until < 0 || cycle < quiet_until))
        fail("tx_line_valid while the datapath is in reset");
      if (due.size() == 0 || due[0] != cycle) begin
        fail($sformatf("tx_line_valid with no receive word D_REGEN = %0d cycles earlier", D_REGEN));
      end else begin
        void'(due.pop_front());
        dregen_checked++;
        seen.push_back(tx_line_data);
        tx_words++;
        tx_total++;
      end
    end

    while (seen.size() > 0 && expected.size() > 0) begin
      bit [511:0] got = seen.pop_front();
      bit [511:0] want = expected.pop_front();
      int block = expected_block.pop_front();
      int decoded;
      int ais_words;
      int tx_mode;
      int rx_mode;
      int first_mfas;
      int between;
      if (block != model_block) block_report(block);
      model_block = block;
      if (got != want)
        fail($sformatf(
             "tx line word %0d (block %0d) differs from the model, first at bit %0d",
             tx_compared,
             block,
             first_diff(
                 got, want
             )
             ));
      void'(cgf_regen_dpi_block(
          model, block, decoded, ais_words, tx_mode, rx_mode, first_mfas, between
      ));
      cgf_regen_dpi_check_push(check, got, tx_mode);
      tx_compared++;
    end
  endtask

  // FEC_CTRL with the transmit request fields and the bypass level the test holds
  function automatic logic [31:0] fec_ctrl_value();
    return {15'd0, bypass_level, 2'd0, 6'(tx_commit_lead), 7'd0, 1'(tx_commit_mode)};
  endfunction

  // Commits, resets and the reads that go with them
  task automatic control();
    if (tx_commit_block >= 0 && commit_tag < 0 && epoch == 0 &&
        tx_words == longint'(tx_commit_block) * CGF_BLK_WORDS + COMMIT_WORD) begin
      void'(apb_push(1'b1, REG_FEC_CTRL, fec_ctrl_value()));
      commit_tag = apb_push(1'b1, REG_FEC_CMD, 32'h1);
      // With fec_follow high the commit must change nothing, which the model gives by refusing it
      if (cgf_regen_dpi_request(
              model, tx_commit_block + 1, tx_commit_mode, tx_commit_lead
          ) != 0 && !fec_follow)
        fail("model refused the transmit change request", 1'b1);
    end

    // Bypass on and off. No block start falls near either write, so the model takes the request when
    // the write is queued.
    if (bypass_on >= 0 && epoch == 0 && bypass_step < 2 &&
        rx_words == (bypass_step == 0 ? bypass_on : bypass_off)) begin
      bypass_level = bypass_step == 0;
      void'(apb_push(1'b1, REG_FEC_CTRL, fec_ctrl_value()));
      cgf_regen_dpi_bypass(model, int'(bypass_level));
      bypass_step++;
    end

    // Datapath reset alone in mid-traffic
    if (rst_n && epoch == 0 && reset_word >= 0 && rx_words == reset_word && release_cycle >= 0) begin
      rst_n <= 1'b0;
      reset_cycle = cycle + 1;
      quiet_from = reset_cycle + 2;
      quiet_until = -1;
      feeding = 1'b0;

      // The transmit mode is that of the block on tx_line, the model's transmitter being ahead. A receive
      // switch not yet on tx_line has still raised its interrupt.
      cgf_regen_dpi_rx_modes(model, held_rx_mode, held_rx_prev);
      held_tx_mode = epoch_tx_mode;
      if (held_rx_mode != epoch_rx_mode) rx_switched = 1'b1;

      // words in flight from the ports' last working cycle on are lost
      while (due.size() > 0 && due[due.size()-1] >= quiet_from) void'(due.pop_back());
    end
    if (!rst_n && reset_cycle >= 0 && cycle >= reset_cycle + RESET_CYCLES && epoch == 0) begin
      rst_n <= 1'b1;
      release_cycle = cycle + 1;
      epoch = 1;
      start_epoch();
      cgf_regen_dpi_hold(model, held_tx_mode, held_rx_mode, held_rx_prev);
      epoch_tx_mode = held_tx_mode;
      epoch_rx_mode = held_rx_mode;
      $display("%s rst_n alone: modes held tx %0d, rx %0d, rx block before %0d", test_name, held_tx_mode,
               held_rx_mode, held_rx_prev);
      feeding = 1'b1;
      feed_from = release_cycle + 3;
      quiet_until = feed_from + D_REGEN;
      after_reset_tag = apb_push(1'b0, REG_SCRATCH, '0);
    end

    // Both resets together in mid-traffic, the far end running on
    if (both_word >= 0 && both_cycle < 0 && rst_n && rx_total == both_word && release_cycle >= 0) begin
      rst_n <= 1'b0;
      presetn <= 1'b0;
      preset_level = 1'b0;
      both_cycle = cycle + 1;
      // Both resets put the datapath in reset at once, so nothing is sent from cycle 0 on
      quiet_from = both_cycle;
      quiet_until = -1;
      feeding = 1'b0;
      while (due.size() > 0 && due[due.size()-1] >= quiet_from) void'(due.pop_back());
    end
    if (both_cycle >= 0 && !both_released && cycle >= both_cycle + RESET_CYCLES) begin
      rst_n <= 1'b1;
      presetn <= 1'b1;
      preset_level = 1'b1;
      both_released = 1'b1;
      bypass_level = 1'b0;
      epoch++;
      start_epoch();

      // the register side starts again, so its sticky events do too
      lof_expected = 1'b0;
      {rx_switched, tx_switched} = 2'b00;
      feeding = 1'b1;
      feed_from = cycle + 1 + 3;
      quiet_until = feed_from + D_REGEN;
      void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
    end

    // Register reset alone in mid-traffic
    if (preset_word >= 0 && preset_cycle < 0 && rx_words == preset_word) begin
      presetn <= 1'b0;
      preset_level = 1'b0;
      preset_cycle = cycle + 1;
    end
    if (preset_cycle >= 0 && preset_release < 0 && cycle >= preset_cycle + RESET_CYCLES) begin
      presetn <= 1'b1;
      preset_level = 1'b1;
      preset_release = cycle + 1;

      // INT_STATUS starts again, so a mode event must come after the register reset to be expected. The
      // testbench learns of a switch only when its block reaches tx_line, so a test must place presetn
      // more than D_REGEN after the last switch.
      {rx_switched, tx_switched} = 2'b00;
      after_preset_tag = apb_push(1'b0, REG_SCRATCH, '0);
      id_tag = apb_push(1'b0, REG_ID, '0);
      void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
    end
  endtask

  function automatic bit run_done();
    if (reset_word >= 0 && epoch == 0) return 1'b0;
    if (preset_word >= 0 && preset_release < 0) return 1'b0;
    if (both_word >= 0 && !both_released) return 1'b0;
    return tx_compared >= (longint'(last_block) + 1) * CGF_BLK_WORDS + 5 * CGF_FRAME_WORDS;
  endfunction

  // The two blocks in a row without a slot that the test is built on, as the model received them
  task automatic check_noslot();
    int first = -1;
    int count = 0;
    int mfas[2];
    int slot[2];
    int mode[2];
    int bypass[2];
    int rs_corrected[2];
    int corrected[2];
    while (cgf_regen_dpi_rx_block(
        model, count, mfas[0], slot[0], mode[0], bypass[0], rs_corrected[0], corrected[0]
    ) == 0) begin
      if (first < 0 && mfas[0] == expect_noslot) first = count;
      count++;
    end
    if (first < 0 || first + 1 >= count) begin
      fail($sformatf("the model received no block from MFAS %0d with a block after it", expect_noslot), 1'b1);
      return;
    end

    for (int k = 0; k < 2; k++) begin
      void'(cgf_regen_dpi_rx_block(
          model, first + k, mfas[k], slot[k], mode[k], bypass[k], rs_corrected[k], corrected[k]
      ));
      $display(
          "%s receive block %0d from MFAS %0d: slot %0d, %s, bypass %0d, %0d RS codewords corrected, %0d words leave corrected",
          test_name, first + k, mfas[k], slot[k], mode[k] != 0 ? string'("RS") : string'("super-FEC"),
          bypass[k], rs_corrected[k], corrected[k]);
    end
    if (mfas[1] != expect_noslot + CGF_BLK_FRAMES || slot[0] >= 0 || slot[1] >= 0)
      fail($sformatf(
           "the blocks from MFAS %0d and %0d are not two blocks in a row without a slot", mfas[0], mfas[1]
           ), 1'b1);

    if (corrected[0] == 0) fail("no word of the first block leaves corrected", 1'b1);

    // Either bypass on the second block only, with RS corrections found there and left out, or a switch
    if (bypass_on >= 0) begin
      if (mode[0] == 0 || mode[1] == 0 || bypass[0] != 0 || bypass[1] == 0)
        fail("the two blocks are not both RS with only the second in bypass", 1'b1);
      if (rs_corrected[1] == 0 || corrected[1] != 0)
        fail("the block in bypass has no RS correction to leave out, or leaves one applied", 1'b1);
    end else if (mode[0] == mode[1]) begin
      fail("no receive mode switch between the two blocks", 1'b1);
    end
  endtask

  task automatic report();
    logic [31:0] status;
    logic [31:0] events;
    if (model != null && cgf_regen_dpi_lof(model) != 0) lof_expected = 1'b1;
    close_check();
    $display("%s d_regen: %0d tx line words, each D_REGEN = %0d cycles after its receive word",
             test_name, dregen_checked, D_REGEN);
    $display(
        "%s words: %0d received, %0d out of frame or multiframe, %0d transmitted, %0d compared in the last epoch, %0d errors injected",
        test_name, rx_total, oof_words, tx_total, tx_compared, injected);
    $display(
        "%s model: %0d AIS words, %0d blocks sent undecoded, first tx RS block %0d, first rx RS block %0d",
        test_name, ais_total, raw_blocks, first_tx_rs, first_rx_rs);
    $display(
        "%s transmitted stream: %0d super-FEC blocks (%0d not codewords, %0d with reserved bits set), %0d RS rows (%0d codewords not clean), %0d zero FEC rows (%0d not zero)",
        test_name, sfec_blocks_total, sfec_bad_total, reserved_bad_total, rs_rows_total,
        rs_bad_total, zero_rows_total, zero_bad_total);
    $display(
        "%s transmitted frames: %0d (%0d cut, %0d without FAS at word 0), %0d slips, %0d agreed votes (%0d for RS), %0d AIS frames (%0d with byte 13 not 0xFF), %0d announcement bytes made wrong",
        test_name, frames_total, cut_total, frames_bad_total, slips_total, votes_total,
        votes_rs_total, ais_frames_total, ais_ann_bad_total, ann_errors);
    if (expect_held || held_rows_total > 0)
      $display("%s RS frame rows in sync not RS decoded: %0d, %0d symbols a decode would fix", test_name,
               held_rows_total, held_symbols_total);
    if (jitter > 0)
      $display("%s jitter: %0d words at -%0d cycles and %0d at +%0d", test_name,
               rx_gearbox.early_words, jitter, rx_gearbox.late_words, jitter);

    if (sfec_bad_total != 0 || reserved_bad_total != 0 || rs_bad_total != 0 || zero_bad_total != 0)
      fail("the model does not decode the transmitted stream without error", 1'b1);
    if (sfec_blocks_total + rs_rows_total == 0) fail("no transmitted block checked", 1'b1);
    if (dregen_checked == 0) fail("no transmitted word timed", 1'b1);
    if (expect_tx_rs != first_tx_rs)
      fail($sformatf("first RS block sent %0d, expected %0d", first_tx_rs, expect_tx_rs), 1'b1);
    if (expect_rx_rs != first_rx_rs)
      fail($sformatf("first RS block received %0d, expected %0d", first_rx_rs, expect_rx_rs), 1'b1);
    if (lof_block >= 0 && !lof_expected) fail("the stimulus never gives loss of frame", 1'b1);
    if (frames_bad_total != 0) fail("a transmitted frame does not start with FAS", 1'b1);
    if (expect_slips >= 0 && slips_total < expect_slips)
      fail($sformatf("%0d transmit slips, the stimulus must give at least %0d", slips_total, expect_slips),
           1'b1);
    if (expect_slips < 0 && slips_total != 0)
      fail($sformatf("%0d transmit slips where none is due", slips_total), 1'b1);
    if (jitter > 0 && (rx_gearbox.early_words == 0 || rx_gearbox.late_words == 0))
      fail("the gearbox never moved a word by the full jitter both ways", 1'b1);
    if (ann_first >= 0 && ann_errors == 0) fail("no announcement byte was made wrong", 1'b1);
    if (expect_ais && (ais_frames_total == 0 || ais_ann_bad_total != 0 || votes_rs_total != 0))
      fail("AIS frames missing, or sent with byte 13 other than 0xFF, or a vote for RS on tx_line",
           1'b1);
    if (expect_noslot >= 0) check_noslot();
    if (expect_held && (held_rows_total == 0 || held_symbols_total == 0))
      fail("no RS frame row with line errors left without RS decoding", 1'b1);
    if (expect_join && (!rx_switched_epoch || !tx_switched_epoch || last_rx_mode != 1 || last_tx_mode != 1))
      fail($sformatf(
           "after the last reset the model ends in rx mode %0d, tx mode %0d, not joined to RS",
           last_rx_mode,
           last_tx_mode
           ), 1'b1);

    check_read(after_reset_tag, SCRATCH_VALUE, "SCRATCH in the first cycle after rst_n");
    check_read(after_preset_tag, 32'h0, "SCRATCH in the first cycle after presetn");
    check_read(id_tag, ID_VALUE, "ID after presetn");
    if (commit_tag >= 0 && !apb.data.exists(commit_tag))
      fail("transmit change request never written", 1'b1);

    if (!apb.data.exists(status_tag) || !apb.data.exists(int_tag)) begin
      fail("STATUS and INT_STATUS not read at the end of the run", 1'b1);
    end else begin
      status = apb.data[status_tag];
      events = apb.data[int_tag];
      $display("%s registers: STATUS 0x%08x, INT_STATUS 0x%08x", test_name, status, events);
      if (status[STATUS_MODE_TX] != 1'(last_tx_mode) || status[STATUS_MODE_RX] != 1'(last_rx_mode) ||
          status[STATUS_PENDING])
        fail($sformatf(
             "STATUS modes tx %0b rx %0b pending %0b, model tx %0d rx %0d with nothing pending",
             status[STATUS_MODE_TX],
             status[STATUS_MODE_RX],
             status[STATUS_PENDING],
             last_tx_mode,
             last_rx_mode
             ), 1'b1);
      if (events[INT_LOF] != lof_expected)
        fail($sformatf(
             "INT_STATUS.LOF %0b, the aligner rules give %0b", events[INT_LOF], lof_expected),
             1'b1);
      if (events[INT_TX_UNDERRUN] || events[INT_TX_DISCARD] || events[INT_FLIP_OOB])
        fail("INT_STATUS shows a transmit underrun, a discard or a flip out of bounds", 1'b1);
      if (events[INT_MODE_TX] != tx_switched || events[INT_MODE_RX] != rx_switched)
        fail($sformatf(
             "INT_STATUS mode events tx %0b rx %0b", events[INT_MODE_TX], events[INT_MODE_RX]),
             1'b1);
    end

    if (errors == 0) $display("PASS: %s (%0d tx line words checked)", test_name, tx_total);
    else $display("FAIL: %s (%0d failed checks, %0d tx line words)", test_name, errors, tx_total);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    presetn = 1'b0;
    read_args();
    read_case_args();
    rx_gearbox = new(placement, place_seed, jitter, seed + 202, 2, .scatter_mode(1'b1));
    start_epoch();

    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > 1) sample_tx();

      if (final_cycle < 0 && run_done()) begin
        status_tag = apb_push(1'b0, REG_STATUS, '0);
        int_tag = apb_push(1'b0, REG_INT_STATUS, '0);
        final_cycle = cycle;
      end
      if (final_cycle >= 0 && apb.data.exists(int_tag)) break;
      if (final_cycle >= 0 && cycle > final_cycle + 200) break;
      if (cycle > watchdog) begin
        fail($sformatf("watchdog at %0d cycles", watchdog), 1'b1);
        break;
      end

      // Both resets low together at power-up, the register side released first
      if (!preset_level && preset_cycle < 0 && cycle == 4) begin
        presetn <= 1'b1;
        preset_level = 1'b1;
        void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
        void'(apb_push(1'b1, REG_SCRATCH, SCRATCH_VALUE));
      end
      if (!rst_n && release_cycle < 0 && cycle >= RESET_CYCLES) begin
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
        feeding = 1'b1;
        feed_from = release_cycle + 3;
      end
      control();

      apb_step();
      drive_rx(cycle + 1);
    end

    report();
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
