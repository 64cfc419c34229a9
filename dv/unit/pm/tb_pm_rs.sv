// RS frame row counts from record to monitor event, cgf_buf_rs and cgf_pm_rs together
module tb_pm_rs;

  localparam int Slots = 3;
  localparam int Rows = 32;
  localparam int RowLanes = 239;
  localparam int Lanes = 255;
  localparam int Ways = 16;
  localparam int Entries = 8;
  localparam int BlockWords = 1912;
  localparam int FrameWords = 239;
  localparam int FrameRows = 4;
  localparam int BankWords = 2048;
  localparam int RingWords = 3 * BankWords;
  localparam int OutDelay = 9;
  localparam int R5Rows = 18;

  typedef struct {
    bit dec;
    int ones;
    int zeros;
    int symbols;
    int corr;
    int uncorr;
  } row_event_t;

  // Record of one frame row as the decoder gives it, and what the readout should do with it
  typedef struct {
    bit written;
    bit dec;
    bit [Ways-1:0] uncorr;
    int count[Ways];
    int lane[Ways][Entries];
    bit [7:0] value[Ways][Entries];
    int fec_ones;
    int fec_zeros;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rxa_info_valid = 1'b0;
  logic [10:0] rxa_info_index = '0;
  logic [1:0] rxa_info_slot = '0;
  logic rxa_info_rs = 1'b0;
  logic rxa_info_prev_rs = 1'b0;
  logic [12:0] buf_rs_wr_pos = '0;
  logic rs_rec_valid = 1'b0;
  logic [1:0] rs_rec_slot = '0;
  logic [4:0] rs_rec_frow = '0;
  logic rs_rec_dec = 1'b0;
  logic [15:0] rs_rec_uncorr = '0;
  logic [127:0] rs_rec_ent_valid = '0;
  logic [1023:0] rs_rec_ent_lane = '0;
  logic [1023:0] rs_rec_ent_value = '0;
  logic [7:0] rs_rec_symbols = '0;
  logic [4:0] rs_rec_corr_cws = '0;
  logic [4:0] rs_rec_uncorr_cws = '0;
  logic [10:0] rs_rec_fec_ones = '0;
  logic [10:0] rs_rec_fec_zeros = '0;
  logic buf_rs_in_valid = 1'b0;
  logic [10:0] buf_rs_in_index = '0;
  logic [1:0] buf_rs_in_slot = '0;
  logic [12:0] buf_rs_in_pos = '0;
  logic buf_rs_in_rs = 1'b0;
  logic buf_rs_in_bypass = 1'b0;
  wire buf_rs_word;
  wire buf_rs_bypass;
  wire buf_rs_err;
  wire [511:0] buf_rs_mask;
  wire [2:0] buf_rs_split;
  wire buf_rs_start;
  wire buf_rs_end;
  wire buf_rs_row;
  wire buf_rs_row_dec;
  wire [7:0] buf_rs_symbols;
  wire [4:0] buf_rs_corr;
  wire [4:0] buf_rs_uncorr;
  wire [10:0] buf_rs_fec_ones;
  wire [10:0] buf_rs_fec_zeros;
  wire [31:0] sts_rs_corrected;
  wire [31:0] sts_rs_uncorrectable;
  logic pm_info_valid = 1'b0;
  logic [511:0] pm_info_data = '0;
  wire pm_row_valid;
  wire pm_row_dec;
  wire [15:0] pm_row_ones;
  wire [15:0] pm_row_zeros;
  wire [7:0] pm_row_symbols;
  wire [4:0] pm_row_corr;
  wire [4:0] pm_row_uncorr;

  cgf_buf_rs u_buf_rs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxa_info_valid      (rxa_info_valid),
      .rxa_info_index      (rxa_info_index),
      .rxa_info_slot       (rxa_info_slot),
      .rxa_info_rs         (rxa_info_rs),
      .rxa_info_prev_rs    (rxa_info_prev_rs),
      .buf_rs_wr_pos       (buf_rs_wr_pos),
      .rs_rec_valid        (rs_rec_valid),
      .rs_rec_slot         (rs_rec_slot),
      .rs_rec_frow         (rs_rec_frow),
      .rs_rec_dec          (rs_rec_dec),
      .rs_rec_uncorr       (rs_rec_uncorr),
      .rs_rec_ent_valid    (rs_rec_ent_valid),
      .rs_rec_ent_lane     (rs_rec_ent_lane),
      .rs_rec_ent_value    (rs_rec_ent_value),
      .rs_rec_symbols      (rs_rec_symbols),
      .rs_rec_corr_cws     (rs_rec_corr_cws),
      .rs_rec_uncorr_cws   (rs_rec_uncorr_cws),
      .rs_rec_fec_ones     (rs_rec_fec_ones),
      .rs_rec_fec_zeros    (rs_rec_fec_zeros),
      .buf_rs_in_valid     (buf_rs_in_valid),
      .buf_rs_in_index     (buf_rs_in_index),
      .buf_rs_in_slot      (buf_rs_in_slot),
      .buf_rs_in_pos       (buf_rs_in_pos),
      .buf_rs_in_rs        (buf_rs_in_rs),
      .buf_rs_in_bypass    (buf_rs_in_bypass),
      .buf_rs_word_s10     (buf_rs_word),
      .buf_rs_bypass_s10   (buf_rs_bypass),
      .buf_rs_err_s10      (buf_rs_err),
      .buf_rs_mask_s10     (buf_rs_mask),
      .buf_rs_split_s10    (buf_rs_split),
      .buf_rs_start_s10    (buf_rs_start),
      .buf_rs_end_s10      (buf_rs_end),
      .buf_rs_row_s10      (buf_rs_row),
      .buf_rs_row_dec_s10  (buf_rs_row_dec),
      .buf_rs_symbols_s10  (buf_rs_symbols),
      .buf_rs_corr_s10     (buf_rs_corr),
      .buf_rs_uncorr_s10   (buf_rs_uncorr),
      .buf_rs_fec_ones_s10 (buf_rs_fec_ones),
      .buf_rs_fec_zeros_s10(buf_rs_fec_zeros),
      .sts_rs_corrected    (sts_rs_corrected),
      .sts_rs_uncorrectable(sts_rs_uncorrectable)
  );

  cgf_pm_rs u_pm_rs (
      .clk                (clk),
      .rst_n              (rst_n),
      .buf_pm_info_valid  (pm_info_valid),
      .buf_pm_info_data   (pm_info_data),
      .buf_pm_rs_mask     (buf_rs_mask),
      .buf_pm_rs_split    (buf_rs_split),
      .buf_pm_rs_start    (buf_rs_start),
      .buf_pm_rs_end      (buf_rs_end),
      .buf_pm_rs_row      (buf_rs_row),
      .buf_pm_rs_row_dec  (buf_rs_row_dec),
      .buf_pm_rs_symbols  (buf_rs_symbols),
      .buf_pm_rs_corr     (buf_rs_corr),
      .buf_pm_rs_uncorr   (buf_rs_uncorr),
      .buf_pm_rs_fec_ones (buf_rs_fec_ones),
      .buf_pm_rs_fec_zeros(buf_rs_fec_zeros),
      .pm_row_valid_q     (pm_row_valid),
      .pm_row_dec_q       (pm_row_dec),
      .pm_row_ones_q      (pm_row_ones),
      .pm_row_zeros_q     (pm_row_zeros),
      .pm_row_symbols_q   (pm_row_symbols),
      .pm_row_corr_q      (pm_row_corr),
      .pm_row_uncorr_q    (pm_row_uncorr)
  );

  always #1 clk = ~clk;

  int unsigned seed = 1;
  int blocks = 24;
  longint watchdog = 400_000;
  longint cycle = 0;
  int errors = 0;

  cgf_first_fail #(.NAME("tb_pm_rs")) first_fail (.clk(clk), .failed(errors != 0));

  // Readout words in flight to the monitor input, by the falling edge count at which they reach
  // it. A word driven after rising edge k is at the outputs of cgf_buf_rs from edge k+8.
  bit [511:0] due_data[longint];
  bit [511:0] due_mask[longint];
  bit due_rs[longint];
  bit due_bypass[longint];
  row_event_t expected[$];

  // Delay ring position of the next word written, counted as in cgf_buf_delay
  int ring_next = 0;

  // Coverage
  int blocks_cut = 0;
  int blocks_jump = 0;
  int blocks_noslot = 0;
  int events_seen = 0;
  int events_r5 = 0;
  int rows_stale = 0;
  int rows_undecoded = 0;
  int words_masked = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL: %s (cycle %0d)", message, cycle);
  endtask

  // Records of a block: 1 to 8 distinct lanes per correctable codeword, in increasing order
  function automatic record_t make_record(input bit dec);
    record_t rec;
    rec.written = 1'b1;
    rec.dec = dec;
    rec.fec_ones = dec ? $urandom % 200 : 0;
    rec.fec_zeros = dec ? $urandom % 200 : 0;
    for (int b = 0; b < Ways; b++) begin
      int picked[$];
      bit uncorr_pick = ($urandom % 10) == 0;
      bit empty_pick = ($urandom % 4) == 0;
      rec.uncorr[b] = dec && uncorr_pick;
      rec.count[b]  = (!dec || rec.uncorr[b] || empty_pick) ? 0 : 1 + $urandom % Entries;
      while (picked.size() < rec.count[b]) begin
        int lane = $urandom % Lanes;
        if (!(lane inside {picked})) picked.push_back(lane);
      end
      picked.sort();
      for (int e = 0; e < Entries; e++) begin
        rec.lane[b][e]  = e < rec.count[b] ? picked[e] : $urandom % Lanes;
        rec.value[b][e] = e < rec.count[b] ? 8'(1 + $urandom % 255) : 8'($urandom);
      end
    end
    return rec;
  endfunction

  task automatic send_record(input int slot, input int row, input record_t rec);
    int symbols = 0;
    int corr = 0;
    @(posedge clk);
    rs_rec_valid <= 1'b1;
    rs_rec_slot <= 2'(slot);
    rs_rec_frow <= 5'(row);
    rs_rec_dec <= rec.dec;
    rs_rec_uncorr <= rec.uncorr;
    for (int b = 0; b < Ways; b++) begin
      for (int e = 0; e < Entries; e++) begin
        rs_rec_ent_valid[8*b+e] <= e < rec.count[b];
        rs_rec_ent_lane[8*(8*b+e)+:8] <= 8'(rec.lane[b][e]);
        rs_rec_ent_value[8*(8*b+e)+:8] <= rec.value[b][e];
      end
      symbols += rec.count[b];
      if (rec.count[b] > 0) corr++;
    end
    rs_rec_symbols <= 8'(symbols);
    rs_rec_corr_cws <= 5'(corr);
    rs_rec_uncorr_cws <= 5'($countones(rec.uncorr));
    rs_rec_fec_ones <= 11'(rec.fec_ones);
    rs_rec_fec_zeros <= 11'(rec.fec_zeros);
    @(posedge clk);
    rs_rec_valid <= 1'b0;
  endtask

  // Byte b of lane p in frame row r, as the record corrects it
  function automatic bit [7:0] fix_of(input record_t rec, input int b, input int p);
    for (int e = 0; e < rec.count[b]; e++) if (rec.lane[b][e] == p) return rec.value[b][e];
    return 8'h00;
  endfunction

  function automatic bit [12:0] ring_pos(input int n);
    return {2'(n / BankWords), 11'(n % BankWords)};
  endfunction

  // A block is written frame by frame, each frame's records after its words, and read back from
  // the delay ring afterwards. In a jump block the MFAS count goes back from frame 5 to frame 1,
  // as after an MFAS jump with no block start, so frames 1 to 5 of the slot arrive twice and each
  // arrival has its own records. Every fifth block has slot tag 3, the tag of a block that the
  // aligner gave no slot, and its rows are corrected and counted as any other.
  task automatic run_block(input int block, input bit rs, input bit prev_rs);
    int slot = (block % 5 == 2) ? 3 : block % Slots;
    int frames[$];
    record_t recs[$][FrameRows];
    bit counted[$][FrameRows];
    int info_ones[$][FrameRows];
    int info_zeros[$][FrameRows];
    int word_frame[$];
    int word_index[$];
    int word_pos[$];
    int stop_at;
    bit bypass;
    bit jump = ($urandom % 4) == 0;

    for (int f = 0; f < 6; f++) frames.push_back(f);
    for (int f = jump ? 1 : 6; f < 8; f++) frames.push_back(f);
    if (jump) blocks_jump++;
    if (slot == 3) blocks_noslot++;

    // The bypass is drawn after the edge on purpose. Drawn next to stop_at, the two equal
    // conditions were merged by Verilator into a single draw.
    @(posedge clk);
    bypass = ($urandom % 4) == 0;
    stop_at = ($urandom % 4) == 0 ? $urandom % (FrameWords * frames.size()) : FrameWords * frames.size();

    foreach (frames[k]) begin
      record_t frame_recs[FrameRows];
      bit frame_counted[FrameRows];
      int zeros[FrameRows];

      for (int w = 0; w < FrameWords; w++) begin
        @(posedge clk);
        rxa_info_valid <= 1'b1;
        rxa_info_index <= 11'(frames[k] * FrameWords + w);
        rxa_info_slot <= 2'(slot);
        rxa_info_rs <= rs;
        rxa_info_prev_rs <= prev_rs;
        buf_rs_wr_pos <= ring_pos(ring_next);
        word_frame.push_back(k);
        word_index.push_back(frames[k] * FrameWords + w);
        word_pos.push_back(ring_next);
        ring_next = (ring_next + 1) % RingWords;
      end
      @(posedge clk);
      rxa_info_valid <= 1'b0;
      repeat (3) @(posedge clk);

      for (int q = 0; q < FrameRows; q++) begin
        int r = FrameRows * frames[k] + q;
        bit r5 = rs && !prev_rs && r < R5Rows;
        zeros[q] = 0;
        if (($urandom % 16) == 0) begin
          // No record this time, so whatever its place held before must not be used
          frame_recs[q] = '{default: 0};
          frame_counted[q] = 1'b0;
          rows_stale++;
          continue;
        end
        frame_recs[q] = make_record(($urandom % 12) != 0);
        if (!frame_recs[q].dec) rows_undecoded++;
        send_record(slot, r, frame_recs[q]);
        frame_counted[q] = rs && frame_recs[q].dec;
        // The decoder output of a row without RS parity is not applied
        if (r5) frame_recs[q].count = '{default: 0};
        if (r5) frame_recs[q].fec_ones = 0;
        if (r5) frame_recs[q].fec_zeros = 0;
        if (!rs) frame_recs[q].count = '{default: 0};
      end
      recs.push_back(frame_recs);
      counted.push_back(frame_counted);
      info_ones.push_back(zeros);
      info_zeros.push_back(zeros);
    end

    // Readout with gaps, sometimes cut short. The monitor sees each word OutDelay cycles after
    // the readout takes it.
    if (stop_at < word_index.size()) blocks_cut++;
    for (int i = 0; i < stop_at; i++) begin
      bit [511:0] data;
      bit [511:0] mask = '0;
      int end_row = -1;
      int k = word_frame[i];
      while (($urandom % 5) == 0) begin
        @(posedge clk);
        buf_rs_in_valid <= 1'b0;
      end
      for (int m = 0; m < 16; m++) data[32*m+:32] = $urandom;
      for (int j = 0; j < 4; j++) begin
        int n = 4 * word_index[i] + j;
        int q = n / RowLanes - FrameRows * frames[k];
        int p = n % RowLanes;
        for (int b = 0; b < Ways; b++) begin
          bit [7:0] fix = fix_of(recs[k][q], b, p);
          bit [7:0] got = data[511-128*j-8*b-:8];
          mask[511-128*j-8*b-:8] = fix;
          info_ones[k][q] += $countones(got & fix);
          info_zeros[k][q] += $countones(~got & fix);
        end
        if (p == RowLanes - 1) end_row = q;
      end
      if (mask != '0) words_masked++;
      @(posedge clk);
      buf_rs_in_valid <= 1'b1;
      buf_rs_in_index <= 11'(word_index[i]);
      buf_rs_in_slot  <= 2'(slot);
      buf_rs_in_pos   <= ring_pos(word_pos[i]);
      buf_rs_in_rs    <= rs;
      buf_rs_in_bypass <= bypass;
      due_data[cycle+OutDelay] = data;
      due_mask[cycle+OutDelay] = mask;
      due_rs[cycle+OutDelay]   = rs;
      due_bypass[cycle+OutDelay] = bypass;
      if (end_row >= 0 && counted[k][end_row]) begin
        row_event_t want;
        record_t rec = recs[k][end_row];
        bit r5 = !prev_rs && FrameRows * frames[k] + end_row < R5Rows;
        want.dec = !r5;
        want.ones = r5 ? 0 : info_ones[k][end_row] + rec.fec_ones;
        want.zeros = r5 ? 0 : info_zeros[k][end_row] + rec.fec_zeros;
        want.symbols = 0;
        want.corr = 0;
        for (int b = 0; b < Ways; b++) begin
          want.symbols += rec.count[b];
          if (rec.count[b] > 0) want.corr++;
        end
        want.uncorr = r5 ? 16 : $countones(rec.uncorr);
        expected.push_back(want);
      end
    end
    @(posedge clk);
    buf_rs_in_valid <= 1'b0;
  endtask

  // Monitor input and outputs, checked on the falling edge
  always @(negedge clk) begin
    cycle++;
    pm_info_valid <= due_data.exists(cycle);
    if (due_data.exists(cycle)) pm_info_data <= due_data[cycle];

    if (rst_n && due_mask.exists(cycle)) begin
      if (due_rs[cycle] !== buf_rs_word) fail($sformatf("RS word flag %b", buf_rs_word));
      // Keep this check. Without a reader of the bypass flag, a build without coverage drops the
      // bypass logic together with the $urandom that drives it, and every later draw moves.
      if (due_bypass[cycle] !== buf_rs_bypass) fail($sformatf("bypass flag %b", buf_rs_bypass));
      if (buf_rs_mask !== due_mask[cycle])
        fail($sformatf("RS mask differs in %0d bits", $countones(buf_rs_mask ^ due_mask[cycle])));
      due_mask.delete(cycle);
      due_data.delete(cycle);
      due_rs.delete(cycle);
      due_bypass.delete(cycle);
    end

    if (rst_n && pm_row_valid) begin
      row_event_t want;
      events_seen++;
      if (!pm_row_dec) events_r5++;
      if (expected.size() == 0) begin
        fail("row event with none expected");
      end else begin
        want = expected.pop_front();
        if (pm_row_dec !== want.dec || pm_row_ones != want.ones || pm_row_zeros != want.zeros ||
            pm_row_symbols != want.symbols || pm_row_corr != want.corr ||
            pm_row_uncorr != want.uncorr)
          fail($sformatf(
               "row event dec %b ones %0d zeros %0d sym %0d corr %0d unc %0d, expected %b %0d %0d %0d %0d %0d",
               pm_row_dec,
               pm_row_ones,
               pm_row_zeros,
               pm_row_symbols,
               pm_row_corr,
               pm_row_uncorr,
               want.dec,
               want.ones,
               want.zeros,
               want.symbols,
               want.corr,
               want.uncorr
               ));
      end
    end
  end

  always @(negedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL: tb_pm_rs watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  initial begin
    bit prev_rs = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("blocks=%d", blocks));
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Super-FEC, a change to RS, RS blocks, back to super-FEC and so on
    for (int block = 0; block < blocks; block++) begin
      bit rs;
      rs = (block / 4) % 2 == 1;
      run_block(block, rs, prev_rs);
      prev_rs = rs;
      if (errors > 20) break;
    end
    repeat (20) @(posedge clk);

    if (expected.size() != 0) fail($sformatf("%0d row events missing", expected.size()));
    $display("tb_pm_rs: %0d row events (%0d for rows without RS parity), %0d masked words",
             events_seen, events_r5, words_masked);
    $display(
        "tb_pm_rs: %0d rows without a record, %0d rows not decoded, %0d readouts cut, %0d jump blocks, %0d with slot tag 3",
        rows_stale, rows_undecoded, blocks_cut, blocks_jump, blocks_noslot);
    if (events_seen == 0 || events_r5 == 0 || rows_stale == 0 || rows_undecoded == 0 ||
        words_masked == 0 || blocks_cut == 0 || blocks_jump == 0 || blocks_noslot == 0)
      fail("an RS row case was never reached");
    if (errors == 0) $display("PASS: tb_pm_rs (seed %0d, %0d cycles)", seed, cycle);
    else $display("FAIL: tb_pm_rs (seed %0d, %0d failed checks)", seed, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
