// Regenerator testbench: a model far end through the model channel into rx_line, tx_line against the model
module tb_cgf_regen;
  import cgf_top_pkg::*;

  localparam int D_REGEN = 5826;
  localparam int LOF_FRAMES = 3;
  localparam int RESET_CYCLES = 16;
  localparam int FAS_TOL = 2;
  localparam int OOF_ERRORED = 5;
  localparam int COMMIT_SLOT = 600;
  localparam int COMMIT_WORD = 600;
  localparam int PRINT_LIMIT = 40;

  localparam int REG_ID = 'h000;
  localparam int REG_SCRATCH = 'h004;
  localparam int REG_FEC_CTRL = 'h008;
  localparam int REG_FEC_CMD = 'h00C;
  localparam int REG_STATUS = 'h080;
  localparam int REG_INT_STATUS = 'h090;
  localparam int REG_INT_ENABLE = 'h094;
  localparam logic [31:0] ID_VALUE = 32'h4347_4601;
  localparam logic [31:0] SCRATCH_VALUE = 32'h5CA7_C4ED;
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
    input int follow
  );
  import "DPI-C" function void cgf_regen_dpi_free(input chandle regen);
  import "DPI-C" function void cgf_regen_dpi_push(
    input chandle regen,
    input bit [511:0] line,
    input int sync
  );
  import "DPI-C" function int cgf_regen_dpi_pop(
    input chandle regen,
    output bit [511:0] line
  );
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
    output int rx_mode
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

  typedef enum int {
    HUNT,
    PRESYNC,
    SYNC
  } frame_state_e;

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

  // Aligner as the interface page gives it, so the model knows which words arrive in frame and multiframe
  frame_state_e frame_state = HUNT;
  int fas_errored = 0;
  bit in_mf = 1'b0;
  bit mfas_read = 1'b0;
  bit [7:0] mfas_prev = '0;
  bit [7:0] mfas_count = '0;
  int mf_mismatch = 0;
  int oof_run = 0;
  int sync_run = 0;
  bit lof_level = 1'b0;
  bit lof_expected = 1'b0;
  longint oof_words = 0;

  // Line words, their due cycles and the comparison
  longint cycle = 0;
  longint rx_words = 0;
  longint rx_total = 0;
  longint due[$];
  bit [511:0] expected[$];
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

  task automatic fail(input string message, input bit loud = 1'b0);
    errors++;
    if (loud || errors <= PRINT_LIMIT)
      $display("FAIL: %s (%s, cycle %0d)", message, test_name, cycle);
  endtask

  function automatic int first_diff(input bit [511:0] a, input bit [511:0] b);
    for (int k = 511; k >= 0; k--) if (a[k] != b[k]) return k;
    return -1;
  endfunction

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

  // Stream check of the epoch that ends, added to the run's tallies
  task automatic close_check();
    int sfec_blocks;
    int sfec_bad;
    int reserved_bad;
    int rs_rows;
    int rs_bad;
    int zero_rows;
    int zero_bad;
    if (check == null) return;
    cgf_regen_dpi_check_counts(check, sfec_blocks, sfec_bad, reserved_bad, rs_rows, rs_bad,
                               zero_rows, zero_bad);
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
    if (far_tx != null) cgf_dpi_tx_free(far_tx);
    if (chan != null) cgf_dpi_chan_free(chan);
    if (model != null) cgf_regen_dpi_free(model);
    close_check();
    far_tx = cgf_dpi_tx_new();
    chan = cgf_dpi_chan_new(seed + 64'(epoch), 0.0);
    model = cgf_regen_dpi_new(1, 7, int'(fec_follow));
    check = cgf_regen_dpi_check_new();
    far_slot = 0;
    far_mode = 0;
    chan_ber = 0.0;
    rx_words = 0;
    tx_words = 0;
    tx_compared = 0;
    expected.delete();
    if (seen.size() != 0)
      fail($sformatf("%0d transmitted words of the last epoch never compared", seen.size()), 1'b1);
    seen.delete();
    frame_state = HUNT;
    fas_errored = 0;
    in_mf = 1'b0;
    mfas_read = 1'b0;
    mfas_count = 8'hFF;
    mf_mismatch = 0;
    oof_run = 0;
    sync_run = 0;
    lof_level = 1'b0;
  endtask

  // Far end: the model transmitter with seeded client words and an optional change request
  function automatic bit [511:0] far_line();
    bit [511:0] line;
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
    return line;
  endfunction

  // Aligner states after a received word, and the sync flag that the model takes with it
  function automatic bit track_frame(input bit [511:0] word);
    if (rx_words % CGF_FRAME_WORDS == 0) begin
      int wrong = $countones(word[511-:CGF_FAS_BITS] ^ CGF_FAS);
      bit [7:0] mfas = word[511-8*CGF_MFAS_BYTE-:8] ^ 8'hFF;
      case (frame_state)
        HUNT: if (wrong == 0) frame_state = PRESYNC;
        PRESYNC: begin
          frame_state = wrong == 0 ? SYNC : HUNT;
          fas_errored = 0;
        end
        default: begin
          if (wrong > FAS_TOL) fas_errored++;
          else fas_errored = 0;
          if (fas_errored == OOF_ERRORED) frame_state = HUNT;
        end
      endcase

      // multiframe
      mfas_count++;
      if (frame_state != SYNC) begin
        in_mf = 1'b0;
        mf_mismatch = 0;
      end else if (in_mf) begin
        mf_mismatch = mfas == mfas_count ? 0 : mf_mismatch + 1;
        if (mf_mismatch == OOF_ERRORED) in_mf = 1'b0;
      end else begin
        if (mfas_read && mfas == mfas_prev + 8'd1) in_mf = 1'b1;
        mfas_count = mfas;
      end
      if (frame_state == SYNC) begin
        mfas_prev = mfas;
        mfas_read = 1'b1;
      end

      // loss of frame
      if (frame_state == SYNC) begin
        sync_run++;
        oof_run = 0;
      end else begin
        oof_run++;
        sync_run = 0;
      end
      if (oof_run == LOF_FRAMES) lof_level = 1'b1;
      if (sync_run == LOF_FRAMES) lof_level = 1'b0;
      if (lof_level) lof_expected = 1'b1;
    end
    return frame_state == SYNC && in_mf;
  endfunction

  // Next received word: far end, channel errors by block, and the FAS corruption of the loss-of-frame test
  function automatic bit [511:0] next_rx_word();
    bit [511:0] line = far_line();
    bit [511:0] hit;
    longint block = rx_words / CGF_BLK_WORDS;
    longint frame = rx_words / CGF_FRAME_WORDS;
    // A block's pattern reaches into the next block's frame rows 0 to 17, so the channel is only set
    // again when the error rate changes
    if (rx_words % CGF_BLK_WORDS == 0) begin
      real block_ber = block >= ber_first && block <= ber_last ? (far_mode != 0 ? rs_ber : ber) : 0.0;
      if (block_ber != chan_ber)
        cgf_dpi_chan_set_pattern(chan, int'(block_ber > 0.0), ber_seed, block_ber);
      chan_ber = block_ber;
    end
    injected += cgf_dpi_chan_apply(chan, line, hit);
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
    sync = track_frame(word);
    if (!sync) oof_words++;
    cgf_regen_dpi_push(model, word, int'(sync));
    while (cgf_regen_dpi_pop(model, want) != 0) expected.push_back(want);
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
    if (cgf_regen_dpi_block(model, block, decoded, ais_words, tx_mode, rx_mode) != 0) begin
      fail($sformatf("model has no status for block %0d", block));
      return;
    end
    if (tx_mode != 0 && first_tx_rs < 0 && epoch == 0) first_tx_rs = block;
    if (rx_mode != 0 && first_rx_rs < 0 && epoch == 0) first_rx_rs = block;
    last_tx_mode = tx_mode;
    last_rx_mode = rx_mode;
    ais_total += ais_words;
    if (!decoded) raw_blocks++;
    if (ais_words > 0 || !decoded)
      $display(
          "  %s epoch %0d block %0d: %0d AIS words, %s, rx mode %0d, tx mode %0d",
          test_name,
          epoch,
          block,
          ais_words,
          decoded ? "decoded" : "not decoded",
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
      int block = int'(tx_compared / CGF_BLK_WORDS);
      int decoded;
      int ais_words;
      int tx_mode;
      int rx_mode;
      if (tx_compared % CGF_BLK_WORDS == 0) block_report(block);
      if (got != want)
        fail($sformatf(
             "tx line word %0d (block %0d, frame word %0d) differs from the model, first at bit %0d",
             tx_compared,
             block,
             tx_compared % CGF_FRAME_WORDS,
             first_diff(
                 got, want
             )
             ));
      void'(cgf_regen_dpi_block(model, block, decoded, ais_words, tx_mode, rx_mode));
      cgf_regen_dpi_check_push(check, got, tx_mode);
      tx_compared++;
    end
  endtask

  // Commits, resets and the reads that go with them
  task automatic control();
    if (tx_commit_block >= 0 && commit_tag < 0 && epoch == 0 &&
        tx_words == longint'(tx_commit_block) * CGF_BLK_WORDS + COMMIT_WORD) begin
      void'(apb_push(1'b1, REG_FEC_CTRL, {18'd0, 6'(tx_commit_lead), 7'd0, 1'(tx_commit_mode)}));
      commit_tag = apb_push(1'b1, REG_FEC_CMD, 32'h1);
      // With fec_follow high the commit must change nothing, which the model gives by refusing it
      if (cgf_regen_dpi_request(
              model, tx_commit_block + 1, tx_commit_mode, tx_commit_lead
          ) != 0 && !fec_follow)
        fail("model refused the transmit change request", 1'b1);
    end

    // Datapath reset alone in mid-traffic
    if (rst_n && epoch == 0 && reset_word >= 0 && rx_words == reset_word && release_cycle >= 0) begin
      rst_n <= 1'b0;
      reset_cycle = cycle + 1;
      quiet_from = reset_cycle + 2;
      quiet_until = -1;
      feeding = 1'b0;

      // words in flight from the ports' last working cycle on are lost
      while (due.size() > 0 && due[due.size()-1] >= quiet_from) void'(due.pop_back());
    end
    if (!rst_n && reset_cycle >= 0 && cycle >= reset_cycle + RESET_CYCLES && epoch == 0) begin
      rst_n <= 1'b1;
      release_cycle = cycle + 1;
      epoch = 1;
      start_epoch();
      feeding = 1'b1;
      feed_from = release_cycle + 3;
      quiet_until = feed_from + D_REGEN;
      after_reset_tag = apb_push(1'b0, REG_SCRATCH, '0);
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
      after_preset_tag = apb_push(1'b0, REG_SCRATCH, '0);
      id_tag = apb_push(1'b0, REG_ID, '0);
      void'(apb_push(1'b1, REG_INT_ENABLE, 32'h1FFF));
    end
  endtask

  function automatic bit run_done();
    if (reset_word >= 0 && epoch == 0) return 1'b0;
    if (preset_word >= 0 && preset_release < 0) return 1'b0;
    return tx_compared >= (longint'(last_block) + 1) * CGF_BLK_WORDS + 5 * CGF_FRAME_WORDS;
  endfunction

  task automatic report();
    logic [31:0] status;
    logic [31:0] events;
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

    if (sfec_bad_total != 0 || reserved_bad_total != 0 || rs_bad_total != 0 || zero_bad_total != 0)
      fail("the model does not decode the transmitted stream without error", 1'b1);
    if (sfec_blocks_total + rs_rows_total == 0) fail("no transmitted block checked", 1'b1);
    if (dregen_checked == 0) fail("no transmitted word timed", 1'b1);
    if (expect_tx_rs != first_tx_rs)
      fail($sformatf("first RS block sent %0d, expected %0d", first_tx_rs, expect_tx_rs), 1'b1);
    if (expect_rx_rs != first_rx_rs)
      fail($sformatf("first RS block received %0d, expected %0d", first_rx_rs, expect_rx_rs), 1'b1);
    if (lof_block >= 0 && !lof_expected) fail("the stimulus never gives loss of frame", 1'b1);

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
      if (events[INT_MODE_TX] != (first_tx_rs >= 0) || events[INT_MODE_RX] != (first_rx_rs >= 0))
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
    rx_gearbox = new(placement, place_seed, 0, seed + 202, 2);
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
