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
    CLASS_EITHER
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
    longint last_in;
    longint first_out;
    int model_uncorr;
    int model_ones;
    int model_zeros;
  } block_stats_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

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
  wire [31:0] sts_inj_count;
  wire sts_tx_underrun;
  wire [15:0] sts_tx_discard;
  wire sts_oof;
  wire sts_lof;
  wire sts_oom;

  // The first clock edge comes after rst_n falls, so every flop leaves its random state through reset
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  cgf_term_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .cfg_inj_rand_en  (cfg_inj_rand_en),
      .cfg_inj_rand_thr (cfg_inj_rand_thr),
      .cfg_inj_mask_en  (cfg_inj_mask_en),
      .cfg_inj_mask_mfas(cfg_inj_mask_mfas),
      .cfg_inj_mask_word(cfg_inj_mask_word),
      .cfg_inj_mask     (cfg_inj_mask),
      .sts_inj_count    (sts_inj_count),
      .sts_tx_underrun  (sts_tx_underrun),
      .sts_tx_discard   (sts_tx_discard),
      .sts_oof          (sts_oof),
      .sts_lof          (sts_lof),
      .sts_oom          (sts_oom)
  );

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
  longint burst_start = -1;
  int burst_length = 0;
  int client_drop = 0;
  longint reset_word = -1;
  int expect_flagged = -1;
  bit expect_clean = 1'b0;
  bit verbose = 1'b0;
  int print_limit = 100;
  // With a bit offset, time each info word from the line word that completes its aligned word instead
  // of the one that holds its first lane (a diagnostic switch, not used by the committed tests)

  // Directed case, array positions
  int case_row[$];
  int case_col[$];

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

  // Word-level failures stop printing after print_limit, run-level ones always print
  task automatic fail(input string message, input bit loud = 1'b0);
    errors++;
    if (loud || errors <= print_limit)
      $display("FAIL: %s (%s, cycle %0d)", message, test_name, cycle);
  endtask

  function automatic int first_diff(input bit [511:0] seen, input bit [511:0] want);
    for (int b = 511; b >= 0; b--) if (seen[b] != want[b]) return b;
    return -1;
  endfunction

  function automatic longint key_of(input longint block);
    return longint'(epoch) * BLOCK_KEY + block;
  endfunction

  // Block 0 of a run or of the traffic after a reset is where the aligner acquires the frame, so it may
  // pass raw or decoded. The block hit by the FAS corruption is never decoded, and the next one may start
  // before the aligner is back in frame. Every other block must be decoded and match the model.
  function automatic block_class_e class_of(input longint block);
    if (block == 0) return CLASS_EITHER;
    if (lof_block >= 0 && block == lof_block) return CLASS_RAW;
    if (lof_block >= 0 && block == lof_block + 1) return CLASS_EITHER;
    return CLASS_DECODED;
  endfunction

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
    real   value;
    if ($value$plusargs("test=%s", text)) test_name = text;
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("placement=%s", text)) begin
      case (text)
        "spread": placement = PLACE_SPREAD;
        "short":  placement = PLACE_SHORT;
        "long":   placement = PLACE_LONG;
        "random": placement = PLACE_RANDOM;
        default:  $fatal(1, "FAIL: unknown placement %s", text);
      endcase
    end
    void'($value$plusargs("place_seed=%d", place_seed));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("blocks=%d", last_block));
    if ($value$plusargs("ber=%f", value)) ber = value;
    void'($value$plusargs("ber_seed=%d", ber_seed));
    void'($value$plusargs("ber_first=%d", ber_first));
    void'($value$plusargs("ber_last=%d", ber_last));
    void'($value$plusargs("pattern_base=%d", pattern_base));
    if ($value$plusargs("case=%s", text)) case_file = text;
    void'($value$plusargs("case_block=%d", case_block));
    void'($value$plusargs("lof_block=%d", lof_block));
    void'($value$plusargs("burst_start=%d", burst_start));
    void'($value$plusargs("burst_length=%d", burst_length));
    void'($value$plusargs("client_drop=%d", client_drop));
    void'($value$plusargs("reset_word=%d", reset_word));
    void'($value$plusargs("expect_flagged=%d", expect_flagged));
    expect_clean = $test$plusargs("expect_clean");
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("print_limit=%d", print_limit));
    if (ber_last < 0) ber_last = last_block;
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

  // Fresh models for a run or for the traffic after a reset
  task automatic start_epoch();
    if (model_tx != null) cgf_dpi_tx_free(model_tx);
    if (model_rx != null) cgf_dpi_rx_free(model_rx);
    if (raw_rx != null) cgf_top_raw_free(raw_rx);
    if (chan != null) cgf_dpi_chan_free(chan);
    model_tx = cgf_dpi_tx_new();
    model_rx = cgf_dpi_rx_new(0, 7);
    raw_rx = cgf_top_raw_new();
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
    if (lof_block >= 0 && tx_words % CGF_FRAME_WORDS == 0 && frame >= CGF_BLK_FRAMES * lof_block + 1 &&
        frame <= CGF_BLK_FRAMES * lof_block + 6)
    begin
      hit[511-:CGF_FAS_BITS] = ~hit[511-:CGF_FAS_BITS];
      injected += CGF_FAS_BITS;
    end

    cgf_dpi_rx_push(model_rx, hit);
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
    link.push_back(hit);
  endtask

  // Transmit side: requests, client transfers, line words
  task automatic sample_tx();
    bit [511:0] model_line;

    req_history[cycle%REQ_HISTORY] = tx_line_req && rst_n;
    if (!rst_n) return;

    if (s_axis_tready) begin
      bit [511:0] word = s_axis_tvalid ? s_axis_tdata : '0;
      int slot = int'(tx_slot % CGF_FRAME_INFO_WORDS);
      if (first_tready < 0) first_tready = cycle;
      if (s_axis_tvalid) begin
        if (s_axis_tuser[0] != (slot == 0))
          fail($sformatf("driver offered slot %0d with a wrong frame start", tx_slot));
        xfer_cycle[tx_slot] = cycle;
      end else begin
        underrun_seen = 1'b1;
      end
      void'(cgf_dpi_tx_push(model_tx, word, slot == 0));
      if (slot == 0) word[511-:56] = {CGF_FAS, 8'(tx_slot / CGF_FRAME_INFO_WORDS)};
      sent_data[tx_slot] = word;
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
      channel_word(tx_line_data);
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
      if (seen != want)
        fail($sformatf(
             "tx line word %0d differs from the model, first at bit %0d",
             tx_compared,
             first_diff(
                 seen, want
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
    if (!exp_data.exists(n) || !raw_data.exists(n)) begin
      fail($sformatf("no model expectation for info word %0d", n));
      return;
    end
    if (user[0] != (n % CGF_FRAME_INFO_WORDS == 0))
      fail($sformatf("info word %0d frame start flag %0b", n, user[0]));
    if (user[2] && !user[1]) fail($sformatf("info word %0d out of frame but not flagged", n));

    decoded_ok = data == exp_data[n] && user[1] == exp_uncorr[n];
    raw_ok = data == raw_data[n] && user[1];
    case (kind)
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
    if (user[2]) stats[key].oof_words++;
    stats[key].dut_flips += $countones(data ^ raw_data[n]);
    stats[key].model_flips += $countones(exp_data[n] ^ raw_data[n]);
    if (sent_data.exists(n)) stats[key].residual += $countones(data ^ sent_data[n]);
    words_checked++;

    if (n % CGF_BLK_INFO_WORDS == 0) begin
      stats[key].first_out = cycle;
      if (stats[key].last_in >= 0) begin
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
      end
    end
  endtask

  task automatic forget(input longint n);
    exp_data.delete(n);
    exp_uncorr.delete(n);
    raw_data.delete(n);
    sent_data.delete(n);
  endtask

  // Receive client port
  task automatic sample_rx();
    while (pending.size() > 0 && pending[0].due < cycle) begin
      pending_t lost = pending.pop_front();
      if (acquiring) begin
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

    if (!m_axis_tvalid) return;
    if (pending.size() > 0 && pending[0].due == cycle) begin
      pending_t hit = pending.pop_front();
      if (acquiring && m_axis_tuser[2]) begin
        words_oof_acquire++;
      end else begin
        acquiring = 1'b0;
        check_word(hit.n, m_axis_tdata, m_axis_tuser);
      end
      forget(hit.n);
    end else if (acquiring && m_axis_tuser[2]) begin
      words_oof_acquire++;
    end else begin
      fail($sformatf("m_axis word with no info word start CGF_D_RX = %0d cycles earlier", CGF_D_RX
           ));
    end
  endtask

  // Receive line word for the next cycle, with the bit offset applied after the link
  task automatic drive_rx(input longint at);
    bit opens = rx_gearbox.period_start();
    bit [511:0] word;
    if (!rx_gearbox.tick(at)) begin
      rx_line_valid <= 1'b0;
      return;
    end
    if (!rx_locked && opens && link.size() >= START_FILL) rx_locked = 1'b1;
    if (!rx_locked) begin
      for (int k = 0; k < 8; k++) word[64*k+:64] = filler_rng.next();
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
      if (start_word >= 0) begin
        pending_t due;
        due.due = at + CGF_D_RX;
        due.n   = (start_word / CGF_FRAME_WORDS) * CGF_FRAME_INFO_WORDS + slot;
        pending.push_back(due);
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

  // Client driver, one slot after the other, tvalid low for the slots chosen to drop
  task automatic drive_client();
    bit drop = client_drop > 0 && tx_slot % CGF_FRAME_INFO_WORDS != 0 && client_word(
        seed + 7, tx_slot
    ) % 512'(client_drop) == 0;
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
    if (reset_word >= 0 && epoch == 0) return 1'b0;
    return stats.exists(key) && stats[key].out_words + stats[key].oof_words >= CGF_BLK_INFO_WORDS;
  endfunction

  // Summary
  task automatic report();
    int blocks = 0;
    longint model_flips = 0;
    longint dut_flips = 0;
    longint residual = 0;
    int flagged_blocks = 0;

    foreach (stats[key]) begin
      longint block = key % BLOCK_KEY;
      int run = int'(key / BLOCK_KEY);
      if (run != epoch || block == 0 || block > last_block) continue;
      blocks++;
      if (stats[key].out_words != CGF_BLK_INFO_WORDS)
        fail($sformatf(
             "block %0d: %0d words out, %0d in", block, stats[key].out_words, CGF_BLK_INFO_WORDS),
             1'b1);
      if (stats[key].flagged > 0) flagged_blocks++;
      model_flips += stats[key].model_flips;
      dut_flips += stats[key].dut_flips;
      residual += stats[key].residual;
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
    if (expect_flagged >= 0 && flagged_blocks != expect_flagged)
      fail($sformatf("%0d blocks flagged, expected %0d", flagged_blocks, expect_flagged), 1'b1);
    if (sts_tx_underrun != underrun_seen)
      fail($sformatf(
           "sts_tx_underrun %0b after %s",
           sts_tx_underrun,
           underrun_seen ? "an underrun" : "no underrun"
           ), 1'b1);
    if (sts_tx_discard != 0)
      fail($sformatf("sts_tx_discard %0d with every frame start in place", sts_tx_discard), 1'b1);
    if (sts_inj_count != 0)
      fail($sformatf("sts_inj_count %0d with the injector off", sts_inj_count), 1'b1);
    if (latency_blocks < 2)
      fail($sformatf("block latency measured on %0d blocks only", latency_blocks), 1'b1);
    if (enc_words == 0) fail("no encoder latency measured", 1'b1);

    $display("%s rx delay: %0d words, each out CGF_D_RX = %0d cycles after its first lane",
             test_name, words_checked, CGF_D_RX);
    $display("%s block latency: %0d..%0d cycles over %0d blocks (limit %0d)", test_name,
             latency_min, latency_max, latency_blocks, LATENCY_LIMIT);
    $display(
        "%s encoder latency: %0d cycles on %0d words (limit %0d), first request taken %0d cycles after rst_n release",
        test_name, enc_latency, enc_words, ENC_LATENCY_LIMIT, release_to_accept);
    $display(
        "%s words: %0d checked, %0d blocks of %0d words, %0d out of frame while acquiring, %0d lost to the reset",
        test_name, words_checked, blocks, CGF_BLK_INFO_WORDS, words_oof_acquire, words_lost_reset);
    $display(
        "%s flips: dut %0d, model %0d on info bits, %0d residual, %0d blocks flagged, %0d errors injected",
        test_name, dut_flips, model_flips, residual, flagged_blocks, injected);
    if (errors == 0)
      $display(
          "PASS: %s (%0d words, %0d tx line words checked)", test_name, words_checked, tx_compared
      );
    else
      $display("FAIL: %s (%0d failed checks, %0d words checked)", test_name, errors, words_checked);
  endtask

  initial begin
    #1 rst_n = 1'b0;
    read_args();
    read_case();
    tx_gearbox = new(placement, place_seed, jitter, seed + 101, 2);
    rx_gearbox = new(placement, place_seed, jitter, seed + 202, 2);
    filler_rng = new(seed + 303);
    start_epoch();

    forever begin
      @(posedge clk);
      cycle++;

      // Sample this cycle. A reset that is low from time zero has given the flops no edge, so in
      // simulation they take it only at the first clock edge. The ports are watched from then on.
      if (cycle > 1) begin
        if (!rst_n) check_quiet();
        sample_tx();
        sample_rx();
      end
      if (run_done()) break;
      if (cycle > watchdog) begin
        fail($sformatf("watchdog at %0d cycles", watchdog), 1'b1);
        break;
      end

      // Reset in mid-traffic
      if (rst_n && epoch == 0 && reset_word >= 0 && tx_words == reset_word) begin
        rst_n <= 1'b0;
        reset_cycle = cycle + 1;
        release_cycle = -1;
        epoch = 1;
        start_epoch();
      end

      // Release at the start of a gearbox period, so requests and line words come in the first cycles
      if (!rst_n && release_cycle < 0 && cycle >= reset_cycle + RESET_CYCLES && tx_gearbox.period_start() &&
          tx_gearbox.next_cycle == cycle + 1) begin
        rst_n <= 1'b1;
        release_cycle = cycle + 1;
        if (verbose) $display("rst_n released in cycle %0d", release_cycle);
      end

      // Drive the next cycle
      tx_line_req <= tx_gearbox.tick(cycle + 1);
      drive_client();
      drive_rx(cycle + 1);
    end

    report();
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
