// Unit testbench for cgf_buf
module tb_buf;

  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"
  `include "cgf_rs.vh"

  localparam int Delay = CGF_D_RX - CGF_RXA_LAT;
  localparam int InfoWords = CGF_BLK_INFO_WORDS;
  localparam int LastInputLine = 11 * CGF_FRAME_WORDS + 252;
  localparam int RdStartLead = 7;
  localparam int SlipLine = CGF_FRAME_WORDS - 60;
  localparam int GridBits = CGF_GRID;
  localparam int MapBits = CGF_NSOLV * CGF_GRID;
  localparam int TileBits = CGF_TILE * CGF_TILE;
  localparam int NoSlot = CGF_NO_SLOT;
  localparam int ParWords = CGF_PAR_WORDS;
  localparam int StoreWords = CGF_PAR_WORD_LAST + 1;
  localparam int OwnParWords = (CGF_BLK_FROWS - CGF_PAR_LAG) * CGF_FEC_LANES / CGF_WLANES;
  localparam int ColParWord = CGF_PAR_WORD_HAND_B;
  localparam int CountCompares = CGF_NTILE * CGF_PAR;
  localparam int RecLatency = 85;
  localparam int Ways = CGF_RS_WAYS;
  localparam int Entries = CGF_RS_T;

  // Flips forced into row 0 and the last info row stay inside the info columns
  localparam int RowZeroSpan = (CGF_INFO_COLS - CGF_VZ > CGF_WORD) ? CGF_WORD - 1 :
      CGF_INFO_COLS - CGF_VZ - 1;
  localparam int LastRowSpan = (CGF_INFO_COLS > 100) ? 100 : CGF_INFO_COLS - 1;

  // In the reduced build the whole info area is the first bit of word 0, so few words carry
  // flips and none spans two rows
`ifdef CGF_SMALL
  localparam int MinFlippedWords = 2;
  localparam int MinStraddled = 0;
`else
  localparam int MinFlippedWords = 100;
  localparam int MinStraddled = 100;
`endif

  // The parity compares take their bits from the full-size stream, so only the full build checks
  // their data
`ifdef CGF_SMALL
  localparam bit ParData = 1'b0;
`else
  localparam bit ParData = 1'b1;
`endif

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic rxa_first = 1'b0;
  logic rxa_info_valid = 1'b0;
  logic [CGF_WORD-1:0] rxa_info_data = '0;
  logic [CGF_IWW-1:0] rxa_info_index = '0;
  logic [1:0] rxa_info_slot = '0;
  logic rxa_info_sof = 1'b0;
  logic rxa_info_sync = 1'b0;
  logic rxa_info_rs = 1'b0;
  logic rxa_info_prev_rs = 1'b0;
  logic rxa_info_bypass = 1'b0;
  logic rs_rec_valid = 1'b0;
  logic [1:0] rs_rec_slot = '0;
  logic [4:0] rs_rec_frow = '0;
  logic rs_rec_dec = 1'b0;
  logic [Ways-1:0] rs_rec_uncorr = '0;
  logic [Ways*Entries-1:0] rs_rec_ent_valid = '0;
  logic [8*Ways*Entries-1:0] rs_rec_ent_lane = '0;
  logic [8*Ways*Entries-1:0] rs_rec_ent_value = '0;
  logic [7:0] rs_rec_symbols = '0;
  logic [CGF_RS_RCW-1:0] rs_rec_corr_cws = '0;
  logic [CGF_RS_RCW-1:0] rs_rec_uncorr_cws = '0;
  logic [CGF_RS_FBW-1:0] rs_rec_fec_ones = '0;
  logic [CGF_RS_FBW-1:0] rs_rec_fec_zeros = '0;
  logic rxa_par_valid = 1'b0;
  logic [CGF_WORD-1:0] rxa_par_data = '0;
  logic [CGF_PWW-1:0] rxa_par_index = '0;
  logic [1:0] rxa_par_slot = '0;
  logic itr_flip_valid = 1'b0;
  logic itr_flip_col = 1'b0;
  logic itr_flip_first = 1'b0;
  logic [CGF_GW-1:0] itr_flip_group = '0;
  logic [1:0] itr_flip_slot = '0;
  logic [MapBits-1:0] itr_flip_map = '0;
  logic itr_blk_start = 1'b0;
  logic itr_blk_done = 1'b0;
  logic [1:0] itr_blk_slot = '0;
  logic itr_blk_decoded = 1'b0;
  logic itr_blk_uncorr = 1'b0;
  logic buf_rd_start;
  logic [1:0] buf_rd_slot;
  logic buf_out_valid;
  logic [CGF_WORD-1:0] buf_out_data;
  logic buf_out_sof;
  logic buf_out_err;
  logic buf_out_oof;
  logic buf_pm_start;
  logic [1:0] buf_pm_start_slot;
  logic buf_pm_rpar_valid;
  logic [1:0] buf_pm_rpar_slot;
  logic [31:0] buf_pm_rpar_data;
  logic buf_pm_cpar_valid;
  logic [1:0] buf_pm_cpar_slot;
  logic [31:0] buf_pm_cpar_data;
  logic buf_pm_done;
  logic [1:0] buf_pm_done_slot;

  cgf_buf dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxa_first           (rxa_first),
      .rxa_info_valid      (rxa_info_valid),
      .rxa_info_data       (rxa_info_data),
      .rxa_info_index      (rxa_info_index),
      .rxa_info_slot       (rxa_info_slot),
      .rxa_info_sof        (rxa_info_sof),
      .rxa_info_sync       (rxa_info_sync),
      .rxa_info_rs         (rxa_info_rs),
      .rxa_info_prev_rs    (rxa_info_prev_rs),
      .rxa_info_bypass     (rxa_info_bypass),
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
      .sts_rs_corrected    (),
      .sts_rs_uncorrectable(),
      .rxa_par_valid       (rxa_par_valid),
      .rxa_par_data        (rxa_par_data),
      .rxa_par_index       (rxa_par_index),
      .rxa_par_slot        (rxa_par_slot),
      .itr_flip_valid      (itr_flip_valid),
      .itr_flip_col        (itr_flip_col),
      .itr_flip_first      (itr_flip_first),
      .itr_flip_group      (itr_flip_group),
      .itr_flip_slot       (itr_flip_slot),
      .itr_flip_map        (itr_flip_map),
      .itr_blk_start       (itr_blk_start),
      .itr_blk_done        (itr_blk_done),
      .itr_blk_slot        (itr_blk_slot),
      .itr_blk_decoded     (itr_blk_decoded),
      .itr_blk_uncorr      (itr_blk_uncorr),
      .buf_rd_start        (buf_rd_start),
      .buf_rd_slot         (buf_rd_slot),
      .buf_out_valid       (buf_out_valid),
      .buf_out_data        (buf_out_data),
      .buf_out_sof         (buf_out_sof),
      .buf_out_err         (buf_out_err),
      .buf_out_oof         (buf_out_oof),
      .buf_pm_start        (buf_pm_start),
      .buf_pm_start_slot   (buf_pm_start_slot),
      .buf_pm_info_valid   (),
      .buf_pm_info_slot    (),
      .buf_pm_info_data    (),
      .buf_pm_info_mask    (),
      .buf_pm_rs_mask      (),
      .buf_pm_rs_split     (),
      .buf_pm_rs_start     (),
      .buf_pm_rs_end       (),
      .buf_pm_rs_row       (),
      .buf_pm_rs_row_dec   (),
      .buf_pm_rs_symbols   (),
      .buf_pm_rs_corr      (),
      .buf_pm_rs_uncorr    (),
      .buf_pm_rs_fec_ones  (),
      .buf_pm_rs_fec_zeros (),
      .buf_pm_rpar_valid   (buf_pm_rpar_valid),
      .buf_pm_rpar_slot    (buf_pm_rpar_slot),
      .buf_pm_rpar_data    (buf_pm_rpar_data),
      .buf_pm_rpar_mask    (),
      .buf_pm_cpar_valid   (buf_pm_cpar_valid),
      .buf_pm_cpar_slot    (buf_pm_cpar_slot),
      .buf_pm_cpar_data    (buf_pm_cpar_data),
      .buf_pm_cpar_mask    (),
      .buf_pm_done         (buf_pm_done),
      .buf_pm_done_slot    (buf_pm_done_slot),
      .buf_pm_done_decoded (),
      .buf_pm_done_uncorr  ()
  );

  // Random RAM contents at time 0. The loop bounds are variables to keep the loops rolled.
  bit fill_go = 1'b0;
  int fill_words = 0;
  int fill_chunks = 0;
  int fill_entries = 0;
  int fill_ring = 0;

  for (genvar s = 0; s < CGF_SLOTS; s++) begin : g_fill_bitmap
    for (genvar b = 0; b < CGF_NTILE; b++) begin : g_bank
      initial begin
        wait (fill_go);
        for (int a = 0; a < fill_words; a++)
        for (int w = 0; w < fill_chunks; w++)
        dut.g_bitmap[s].u_bitmap.g_bank[b].u_bank.u_ram.mem[a][w*32+:32] = $urandom;
      end
    end
  end

  for (genvar b = 0; b < 3; b++) begin : g_fill_delay
    initial begin
      logic [2*CGF_WORD-1:0] entry;
      wait (fill_go);
      for (int a = 0; a < fill_entries; a++) begin
        for (int w = 0; w < 2 * CGF_WORD; w += 32) entry[w+:32] = $urandom;
        dut.u_delay.g_bank[b].u_ram.mem[a] = entry;
      end
    end
  end

  initial begin
    wait (fill_go);
    for (int a = 0; a < fill_ring; a++) dut.u_pace.u_ring.mem[a] = {$urandom, $urandom};
  end

  // Bitmap copy of one slot, taken on falling edges while a compare is pending. The loop bound is
  // a variable for the same reason as above.
  bit [TileBits-1:0] bank_copy[CGF_NTILE][CGF_NTILE];
  int snap_state = 0;
  int snap_slot = 0;
  int snap_blk = 0;
  int snap_words = 0;

  for (genvar s = 0; s < CGF_SLOTS; s++) begin : g_snap_slot
    for (genvar b = 0; b < CGF_NTILE; b++) begin : g_snap_bank
      always @(negedge clk) begin
        if (snap_state != 0 && snap_slot == s)
          for (int a = 0; a < snap_words; a++)
          bank_copy[b][a] = dut.g_bitmap[s].u_bitmap.g_bank[b].u_bank.u_ram.mem[a];
      end
    end
  end

  // RS record of one frame row as cgf_rs gives it
  typedef struct {
    bit sent;
    bit late;
    bit dec;
    bit [Ways-1:0] uncorr;
    int count[Ways];
    int lane[Ways][Entries];
    bit [7:0] value[Ways][Entries];
    int fec_ones;
    int fec_zeros;
  } rs_rec_t;

  typedef struct {
    longint cyc;
    int blk;
    int frow;
  } rec_ev_t;

  // Reference model state
  class blk_c;
    int id;
    int slot;
    longint start_line;
    bit ok;
    int next_index;
    bit complete;
    bit started;
    bit done;
    bit decoded;
    bit uncorr;
    bit must_decode;
    bit rs;
    bit prev_rs;
    bit bypass;
    longint done_cyc;
    bit [GridBits-1:0] bitmap[GridBits];
    bit [CGF_WORD-1:0] par[ParWords];
    int flip_hp[$];
    int flip_row[$];
    int flip_col[$];
    rs_rec_t rec[CGF_BLK_FROWS];
  endclass

  typedef struct {
    longint first_cyc;
    bit [CGF_WORD-1:0] data;
    int index;
    int slot;
    int blk;
    bit sof;
    bit sync;
    bit complete;
  } word_t;

  typedef enum int {
    EvStart,
    EvGroup,
    EvDone
  } ev_kind_e;

  typedef struct {
    longint cyc;
    ev_kind_e kind;
    int blk;
    int hp;
    int group;
  } ev_t;

  blk_c blks[int];
  word_t words[$];
  int open_words;
  ev_t events[$];
  longint next_free;

  // Run settings
  int seed;
  int blocks_to_run;
  string gearbox;
  string run_name;
  bit reset_test;
  bit resync_test;
  bit jump_test;
  bit noslot_test;
  bit pair_test;
  string pair_variant;
  int pair_rs_first;
  int pair_rs_last;
  int pair_bypass_at;
  bit gb_valid[CGF_GB_PERIOD];

  // Sequencer state
  longint cyc;
  int gb_phase;
  int line;
  int mfas;
  int slot_count;
  int blk_tag;
  int prev_tag;
  int prev_par_blk;
  bit seq_sync;
  int cur_blk;
  int blk_ids;
  int starts_seen;
  longint line_count;
  int tail_blk;
  bit traffic_on;
  bit slip_done;
  bit jump_done;
  bit noslot_done;
  bit decode_next;
  int forced_words;
  bit seq_rs;
  bit seq_prev_rs;
  bit seq_bypass;
  int pair_first = -1;
  int pair_second = -1;
  int last_write_blk = -1;
  rec_ev_t rec_q[$];

  // Reset control
  int reset_cycles_left;
  longint reset_at;
  bit reset_done;

  // Results
  int errors;

  cgf_first_fail #(.NAME("tb_buf")) first_fail (.clk(clk), .failed(errors != 0));

  int firsts;
  int outputs;
  int applied_words;
  int flipped_words;
  int flipped_bits;
  int err_words;
  int oof_words;
  int sof_words;
  int decoded_blocks;
  int straddled_words;
  int lost_at_reset;
  int rd_start_checks;
  int bitmaps_checked;
  int noslot_words;
  int rs_words;
  int rs_masked_words;
  int rs_err_words;
  int pair_words[2];
  int pair_masked[2];
  int pair_bad[2];
  int late_records;
  int late_words;
  longint rd_starts[$];
  int rd_start_slots[$];

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR tb_buf cycle %0d: %s", cyc, msg);
  endtask

  // Gearbox placement of the 119 empty cycles, fixed for the run
  task automatic build_gearbox();
    int gaps;
    for (int t = 0; t < CGF_GB_PERIOD; t++) gb_valid[t] = 1'b0;
    if (gearbox == "bunched") begin
      for (int t = 0; t < CGF_GB_WORDS; t++) gb_valid[t] = 1'b1;
    end else if (gearbox == "random") begin
      for (int t = 0; t < CGF_GB_PERIOD; t++) gb_valid[t] = 1'b1;
      gaps = 0;
      while (gaps < CGF_GB_PERIOD - CGF_GB_WORDS) begin
        int t = $urandom_range(CGF_GB_PERIOD - 1);
        if (gb_valid[t]) begin
          gb_valid[t] = 1'b0;
          gaps++;
        end
      end
    end else begin
      for (int t = 0; t < CGF_GB_PERIOD; t++)
      gb_valid[t] = ((t + 1) * CGF_GB_WORDS) / CGF_GB_PERIOD != (t * CGF_GB_WORDS) / CGF_GB_PERIOD;
    end
  endtask

  function automatic blk_c new_block(int slot, bit ok);
    blk_c b = new();
    b.id = blk_ids++;
    b.slot = slot;
    b.start_line = line_count;
    b.ok = ok;
    b.rs = seq_rs;
    b.prev_rs = seq_prev_rs;
    b.bypass = seq_bypass;
    b.next_index = 0;
    for (int k = 0; k < ParWords; k++)
    for (int i = 0; i < CGF_WORD; i += 32) b.par[k][i+:32] = $urandom;
    blks[b.id] = b;
    return b;
  endfunction

  // Received parity store as the seal rule gives it: word 117 seals a slot, its word 0 opens it
  bit [CGF_WORD-1:0] store_data[CGF_SLOTS][StoreWords];
  bit store_known[CGF_SLOTS][StoreWords];
  bit store_sealed[CGF_SLOTS];
  int store_owner[CGF_SLOTS];
  int sealed_drops;
  int drop_blk = -1;

  function automatic void store_write(int tag, int k, bit [CGF_WORD-1:0] data, int src);
    if (tag == NoSlot) return;
    if (k == 0) store_sealed[tag] = 1'b0;
    else if (store_sealed[tag]) begin
      if (k < StoreWords) begin
        sealed_drops++;
        drop_blk = store_owner[tag];
      end
      return;
    end
    if (k >= StoreWords) return;
    store_data[tag][k]  = data;
    store_known[tag][k] = 1'b1;
    if (k == StoreWords - 1) begin
      store_sealed[tag] = 1'b1;
      store_owner[tag]  = src;
    end
  endfunction

  // Parity compares seen and counts checked
  typedef struct {
    longint cyc;
    int slot;
    bit [31:0] data;
  } par_ev_t;

  par_ev_t rpar_q[$];
  longint store_wr_cyc[CGF_SLOTS];
  int ro_prev_blk = -1;
  int ro_prev_row = -1;
  int cnt_blk[CGF_SLOTS];
  int cnt_n;
  bit cnt_own;
  int cnt_slot;
  int rpar_checked;
  int cpar_checked;
  int counts_own;
  bit drop_blk_counted;

  // Stream bit p of a slot's store, stream bit 512k in data bit 511 of word k
  function automatic bit store_bit(int tag, int p, ref bit known);
    known &= store_known[tag][p/CGF_WORD];
    return store_data[tag][p/CGF_WORD][CGF_WORD-1-p%CGF_WORD];
  endfunction

  // A start whose next info lane does not begin an info word would complete a word that was never
  // opened
  function automatic bit mid_word(int at);
    for (int lane = at * CGF_WLANES; lane < CGF_FRAME_LANES; lane++) begin
      if (lane % CGF_ROW_LANES < CGF_INFO_LANES)
        return ((lane / CGF_ROW_LANES) * CGF_INFO_LANES + lane % CGF_ROW_LANES) % CGF_WLANES != 0;
    end
    return 1'b0;
  endfunction

  // Restart the framing mid-block, out of frame until the next frame start
  task automatic restart_sequencer();
    blk_c b;
    do line = $urandom_range(CGF_FRAME_WORDS - 1); while (mid_word(line));
    mfas = 8 * $urandom_range(31) + 6;
    slot_count = CGF_SLOTS - 1;
    blk_tag = slot_count;
    prev_tag = NoSlot;
    prev_par_blk = -1;
    seq_sync = 1'b0;
    b = new_block(slot_count, 1'b0);
    cur_blk = b.id;
    tail_blk = -1;
    for (int s = 0; s < CGF_SLOTS; s++) store_sealed[s] = 1'b0;
  endtask

  // Flips of one block: every half-pass gets its own set, some undoing earlier flips
  task automatic make_flips(blk_c b);
    for (int r = 0; r < GridBits; r++) b.bitmap[r] = '0;
    for (int hp = 0; hp < CGF_HALF_PASSES; hp++) begin
      int count = (hp == 0) ? $urandom_range(300, 100) : $urandom_range(60);
      for (int i = 0; i < count; i++) begin
        int r;
        int c;
        if (hp > 0 && b.flip_hp.size() > 0 && $urandom_range(3) == 0) begin
          int j = $urandom_range(b.flip_hp.size() - 1);
          r = b.flip_row[j];
          c = b.flip_col[j];
        end else begin
          do begin
            r = $urandom_range(CGF_ROWS - 1);
            c = $urandom_range(CGF_COLS - 1);
          end while (r == 0 && c < CGF_VZ);
        end
        b.flip_hp.push_back(hp);
        b.flip_row.push_back(r);
        b.flip_col.push_back(c);
      end
    end

    // Row pass 1 always touches both sides of its split and the first and last info words
    if (CGF_RP1_HIDDEN > 0) begin
      b.flip_hp.push_back(0);
      b.flip_row.push_back(CGF_RP1_HIDDEN * CGF_NSOLV - 1 - $urandom_range(CGF_NSOLV - 1));
      b.flip_col.push_back($urandom_range(CGF_COLS - 1));
    end
    b.flip_hp.push_back(0);
    b.flip_row.push_back(CGF_RP1_HIDDEN * CGF_NSOLV + $urandom_range(CGF_NSOLV - 1));
    b.flip_col.push_back($urandom_range(CGF_INFO_COLS - 1));
    b.flip_hp.push_back(0);
    b.flip_row.push_back(0);
    b.flip_col.push_back(CGF_VZ + $urandom_range(RowZeroSpan));
    b.flip_hp.push_back(0);
    b.flip_row.push_back(CGF_INFO_ROWS - 1);
    b.flip_col.push_back(CGF_INFO_COLS - 1 - $urandom_range(LastRowSpan));

    // With a single info bit, every other block ends with that bit flipped
    if (CGF_INFO_BITS < CGF_WORD && b.id % 2 == 0) begin
      int hits = 0;
      foreach (b.flip_hp[i]) if (b.flip_row[i] == 0 && b.flip_col[i] == CGF_VZ) hits++;
      if (hits % 2 == 0) begin
        b.flip_hp.push_back($urandom_range(CGF_HALF_PASSES - 1));
        b.flip_row.push_back(0);
        b.flip_col.push_back(CGF_VZ);
      end
    end

    foreach (b.flip_hp[i]) b.bitmap[b.flip_row[i]][b.flip_col[i]] ^= 1'b1;
  endtask

  function automatic void push_event(longint at, ev_kind_e kind, int blk, int hp, int group);
    ev_t e;
    e.cyc = at;
    e.kind = kind;
    e.blk = blk;
    e.hp = hp;
    e.group = group;
    events.push_back(e);
    if (at >= next_free) next_free = at + 1;
  endfunction

  // Row pass 1 up to the split, issued once the block's information is in
  task automatic schedule_hidden(blk_c b);
    longint t = cyc + 30 + $urandom_range(40);
    if (t < next_free + 1) t = next_free + 1;
    make_flips(b);
    for (int g = 0; g < CGF_RP1_HIDDEN; g++) begin
      push_event(t, EvGroup, b.id, 0, g);
      t += 1 + (($urandom_range(4) == 0) ? $urandom_range(3, 1) : 0);
    end
  endtask

  // Start, tail of row pass 1, 13 half-passes and the result, from the last input word
  task automatic schedule_decode(blk_c b);
    longint t = cyc + 4;
    longint pass_start;
    int gaps;
    if (t < next_free + 1) t = next_free + 1;
    push_event(t, EvStart, b.id, 0, 0);
    t += 2;
    for (int g = CGF_RP1_HIDDEN; g < CGF_GROUPS; g++) push_event(t++, EvGroup, b.id, 0, g);
    pass_start = t - (CGF_GROUPS - CGF_RP1_HIDDEN) + CGF_TAIL_CYCLES;
    for (int hp = 1; hp < CGF_HALF_PASSES; hp++) begin
      t = pass_start + (hp - 1) * CGF_HP_CYCLES;
      gaps = 0;
      for (int g = 0; g < CGF_GROUPS; g++) begin
        push_event(t++, EvGroup, b.id, hp, g);
        if (g[0] && gaps < 8 && $urandom_range(7) == 0) begin
          t++;
          gaps++;
        end
      end
    end
    push_event(pass_start + (CGF_HALF_PASSES - 1) * CGF_HP_CYCLES + 4, EvDone, b.id, 0, 0);
    b.started = 1'b1;
  endtask

  // Drive one scheduler event
  task automatic drive_event(ev_t e);
    blk_c b = blks[e.blk];
    case (e.kind)
      EvStart: begin
        itr_blk_start <= 1'b1;
        itr_blk_slot  <= 2'(b.slot);
      end
      EvDone: begin
        b.done = 1'b1;
        b.decoded = b.started && (b.must_decode || $urandom_range(7) != 0);
        b.uncorr = b.decoded && ($urandom_range(3) == 0);
        b.done_cyc = cyc + 1;
        if (b.decoded) decoded_blocks++;
        itr_blk_done <= 1'b1;
        itr_blk_slot <= 2'(b.slot);
        itr_blk_decoded <= b.decoded;
        itr_blk_uncorr <= b.uncorr;
      end
      default: begin
        logic [MapBits-1:0] map = '0;
        bit col = e.hp[0];
        foreach (b.flip_hp[i]) begin
          if (b.flip_hp[i] == e.hp) begin
            int comp = col ? b.flip_col[i] : b.flip_row[i];
            int pos = col ? b.flip_row[i] : b.flip_col[i];
            if (comp / CGF_NSOLV == e.group) map[(comp%CGF_NSOLV)*GridBits+pos] ^= 1'b1;
          end
        end
        itr_flip_valid <= 1'b1;
        itr_flip_col   <= col;
        itr_flip_first <= (e.hp == 0);
        itr_flip_group <= CGF_GW'(e.group);
        itr_flip_slot  <= 2'(b.slot);
        itr_flip_map   <= map;
      end
    endcase
  endtask

  // One line word through the lane walk
  task automatic line_word();
    bit   got_first = 1'b0;
    bit   got_done = 1'b0;
    blk_c b;

    // Block start. The third one of a noslot run gets no slot, and so do the third and fourth of
    // a noslot-pair run. The rotation holds.
    if (line == 0 && mfas % CGF_BLK_FRAMES == 0) begin
      bit no_slot = (noslot_test && !noslot_done && starts_seen == 2) ||
          (pair_test && starts_seen inside {2, 3});
      prev_tag = blk_tag;
      prev_par_blk = cur_blk;
      if (no_slot) begin
        blk_tag = NoSlot;
        noslot_done = 1'b1;
        $display("tb_buf: block start at cycle %0d gets no slot", cyc);
      end else begin
        slot_count = (slot_count + 1) % CGF_SLOTS;
        blk_tag = slot_count;
      end
      if (pair_test) begin
        seq_prev_rs = seq_rs;
        seq_rs = starts_seen + 1 >= pair_rs_first && starts_seen + 1 <= pair_rs_last;
        seq_bypass = starts_seen + 1 == pair_bypass_at;
      end
      b = new_block(blk_tag, seq_sync);
      if (pair_test) begin
        string mode = b.rs ? "RS" : "super-FEC";
        string prev_mode = b.prev_rs ? "RS" : "super-FEC";
        if (starts_seen == 2) pair_first = b.id;
        if (starts_seen == 3) pair_second = b.id;
        $display("tb_buf: block %0d at cycle %0d, slot tag %0d, %s after %s, bypass %0b", b.id,
                 cyc, blk_tag, mode, prev_mode, b.bypass);
      end
      b.must_decode = decode_next && seq_sync && blk_tag != NoSlot;
      if (b.must_decode) decode_next = 1'b0;
      cur_blk = b.id;
      starts_seen++;
    end

    for (int j = 0; j < CGF_WLANES; j++) begin
      int lane = line * CGF_WLANES + j;
      int row_lane = lane % CGF_ROW_LANES;
      if (row_lane < CGF_INFO_LANES) begin
        int info_lane = (lane / CGF_ROW_LANES) * CGF_INFO_LANES + row_lane;
        if (info_lane % CGF_WLANES == 0) begin
          word_t w;
          w.first_cyc = cyc + 1;
          for (int k = 0; k < CGF_WORD; k += 32) w.data[k+:32] = $urandom;
          w.index = (mfas % CGF_BLK_FRAMES) * CGF_FRAME_INFO_WORDS + info_lane / CGF_WLANES;
          w.slot = blk_tag;
          w.blk = cur_blk;
          w.sof = (info_lane == 0);
          w.sync = seq_sync;
          w.complete = 1'b0;
          words.push_back(w);
          open_words++;
          got_first = 1'b1;
        end
        if (info_lane % CGF_WLANES == CGF_WLANES - 1) got_done = 1'b1;
      end else if ((row_lane - CGF_INFO_LANES) % CGF_WLANES == CGF_WLANES - 1) begin
        par_word(lane / CGF_ROW_LANES, (row_lane - CGF_INFO_LANES) / CGF_WLANES);
      end
    end

    if (got_first) begin
      rxa_first <= 1'b1;
      firsts++;
    end
    if (got_done) complete_word(1'b0);

    line_count++;
    line++;
    if (line == CGF_FRAME_WORDS) begin
      line = 0;
      mfas = (mfas + 1) % 256;
      seq_sync = 1'b1;
      if (jump_test && !jump_done && starts_seen == 3 && mfas % CGF_BLK_FRAMES == 0) jump();
    end

    if (tail_blk >= 0 && blks[tail_blk].start_line + LastInputLine == line_count - 1) begin
      schedule_decode(blks[tail_blk]);
      tail_blk = -1;
    end
  endtask

  // The oldest open word completes
  task automatic complete_word(bit cut);
    int   k = words.size() - open_words;
    blk_c b;
    if (open_words == 0) begin
      fail("completion with no open word");
      return;
    end
    if (cut) words[k].sync = 1'b0;
    words[k].sync &= seq_sync;
    words[k].complete = 1'b1;
    open_words--;
    b = blks[words[k].blk];
    last_write_blk = b.id;

    rxa_info_valid <= 1'b1;
    rxa_info_data  <= words[k].data;
    rxa_info_index <= CGF_IWW'(words[k].index);
    rxa_info_slot  <= 2'(words[k].slot);
    rxa_info_sof   <= words[k].sof;
    rxa_info_sync  <= words[k].sync;

    rxa_info_rs      <= b.rs;
    rxa_info_prev_rs <= b.prev_rs;
    rxa_info_bypass  <= b.bypass;

    if (!words[k].sync || words[k].index != b.next_index) b.ok = 1'b0;
    b.next_index = words[k].index + 1;
    if (words[k].index == InfoWords - 1 && b.ok && b.slot != NoSlot) begin
      b.complete = 1'b1;
      schedule_hidden(b);
      tail_blk = b.id;
    end
  endtask

  // A parity word completes in this line word: frame rows 18 to 31 carry the current block's
  // stream under its tag, and frame rows 0 to 17 the stream before it under the tag before
  task automatic par_word(int row, int q);
    int frow = (mfas % CGF_BLK_FRAMES) * CGF_FRAME_ROWS + row;
    int k;
    int tag;
    int src;
    bit [CGF_WORD-1:0] data;
    if (frow >= CGF_PAR_LAG) begin
      k   = CGF_FRAME_ROWS * (frow - CGF_PAR_LAG) + q;
      tag = blk_tag;
      src = cur_blk;
    end else begin
      k   = OwnParWords + CGF_FRAME_ROWS * frow + q;
      tag = prev_tag;
      src = prev_par_blk;
    end
    if (src >= 0 && blks.exists(src)) data = blks[src].par[k];
    else for (int i = 0; i < CGF_WORD; i += 32) data[i+:32] = $urandom;
    rxa_par_valid <= 1'b1;
    rxa_par_data  <= data;
    rxa_par_index <= CGF_PWW'(k);
    rxa_par_slot  <= 2'(tag);
    store_write(tag, k, data, src);
    if (tag != NoSlot) store_wr_cyc[tag] = cyc;
    if (pair_test && q == CGF_FEC_LANES / CGF_WLANES - 1) make_record(row);
  endtask

  // RS record of a frame row whose FEC word 3 arrives now. It carries the tag of the row's info
  // words and is sent RecLatency cycles later, as cgf_rs gives it in every mode.
  task automatic make_record(int row);
    int frow = (mfas % CGF_BLK_FRAMES) * CGF_FRAME_ROWS + row;
    blk_c b = blks[cur_blk];
    rs_rec_t r;
    int bad = 0;
    r.sent = 1'b0;
    r.late = 1'b0;
    r.dec = seq_sync;
    r.uncorr = '0;
    r.fec_ones = 0;
    r.fec_zeros = 0;
    if (r.dec && $urandom_range(3) == 0) bad = $urandom_range(2, 1);
    for (int i = 0; i < bad; i++) r.uncorr[$urandom_range(Ways-1)] = 1'b1;
    for (int cw = 0; cw < Ways; cw++) begin
      int picked[$];
      r.count[cw] = (!r.dec || r.uncorr[cw] || $urandom_range(3) == 0) ? 0 :
          $urandom_range(Entries, 1);
      while (picked.size() < r.count[cw]) begin
        int lane = $urandom_range(CGF_ROW_LANES - 1);
        if (!(lane inside {picked})) picked.push_back(lane);
      end
      picked.sort();
      for (int e = 0; e < Entries; e++) begin
        bit [7:0] received = 8'($urandom);
        if (e < r.count[cw]) begin
          r.lane[cw][e]  = picked[e];
          r.value[cw][e] = 8'($urandom_range(255, 1));
          if (picked[e] >= CGF_INFO_LANES) begin
            r.fec_ones += $countones(r.value[cw][e] & received);
            r.fec_zeros += $countones(r.value[cw][e] & ~received);
          end
        end else begin
          r.lane[cw][e]  = r.dec ? $urandom_range(CGF_ROW_LANES - 1) : 0;
          r.value[cw][e] = r.dec ? received : 8'h00;
        end
      end
    end
    b.rec[frow] = r;
    rec_q.push_back('{cyc + RecLatency, b.id, frow});
  endtask

  // A record that comes once a later block's words are being written is marked late
  task automatic drive_record(rec_ev_t e);
    blk_c b = blks[e.blk];
    int symbols = 0;
    int corr = 0;
    b.rec[e.frow].sent = 1'b1;
    if (last_write_blk != b.id) begin
      b.rec[e.frow].late = 1'b1;
      if (b.id == pair_first) late_records++;
    end
    rs_rec_valid <= 1'b1;
    rs_rec_slot <= 2'(b.slot);
    rs_rec_frow <= 5'(e.frow);
    rs_rec_dec <= b.rec[e.frow].dec;
    rs_rec_uncorr <= b.rec[e.frow].uncorr;
    for (int cw = 0; cw < Ways; cw++) begin
      for (int en = 0; en < Entries; en++) begin
        rs_rec_ent_valid[Entries*cw+en] <= en < b.rec[e.frow].count[cw];
        rs_rec_ent_lane[8*(Entries*cw+en)+:8] <= 8'(b.rec[e.frow].lane[cw][en]);
        rs_rec_ent_value[8*(Entries*cw+en)+:8] <= b.rec[e.frow].value[cw][en];
      end
      symbols += b.rec[e.frow].count[cw];
      if (b.rec[e.frow].count[cw] > 0) corr++;
    end
    rs_rec_symbols <= 8'(symbols);
    rs_rec_corr_cws <= CGF_RS_RCW'(corr);
    rs_rec_uncorr_cws <= CGF_RS_RCW'($countones(b.rec[e.frow].uncorr));
    rs_rec_fec_ones <= CGF_RS_FBW'(b.rec[e.frow].fec_ones);
    rs_rec_fec_zeros <= CGF_RS_FBW'(b.rec[e.frow].fec_zeros);
  endtask

  // Expected RS corrections and flag of a word of an RS block. Each lane takes the entries of its
  // own frame row's record, and rows 0 to 17 of the first RS block after super-FEC have no RS
  // parity, so they are neither corrected nor counted as decoded.
  function automatic bit rs_expect(blk_c b, int index, ref bit [CGF_WORD-1:0] mask);
    bit err = 1'b0;
    mask = '0;
    for (int j = 0; j < CGF_WLANES; j++) begin
      int n = CGF_WLANES * index + j;
      int frow = n / CGF_INFO_LANES;
      int p = n % CGF_INFO_LANES;
      bit row_dec = b.rec[frow].sent && b.rec[frow].dec && (frow >= CGF_PAR_LAG || b.prev_rs);
      if (!row_dec || b.rec[frow].uncorr != '0) err = 1'b1;
      if (row_dec)
        for (int cw = 0; cw < Ways; cw++)
        for (int e = 0; e < b.rec[frow].count[cw]; e++)
        if (b.rec[frow].lane[cw][e] == p)
          mask[CGF_WORD-1-CGF_LANE*j-8*cw-:8] ^= b.rec[frow].value[cw][e];
    end
    return err;
  endfunction

  function automatic bit touches_late(blk_c b, int index);
    for (int n = CGF_WLANES * index; n < CGF_WLANES * (index + 1); n++)
    if (b.rec[n/CGF_INFO_LANES].late) return 1'b1;
    return 1'b0;
  endfunction

  // Receive MFAS jump: the count goes from frame 7 of the block to frame 3 of the next one with
  // no block start between. The frames that follow repeat frame rows 12 to 31 of the same slot,
  // and the FEC lanes of rows 12 to 17 carry other parity under the tag of the block before,
  // whose store is sealed by then. The block cut by the jump is not decoded.
  task automatic jump();
    blk_c b;
    mfas = (mfas + 3) % 256;
    b = new_block(blk_tag, 1'b0);
    cur_blk = b.id;
    b = new_block(NoSlot, 1'b0);
    prev_par_blk = b.id;
    if (tail_blk >= 0) begin
      push_event(next_free + 1, EvDone, tail_blk, 0, 0);
      tail_blk = -1;
    end
    jump_done = 1'b1;
    $display("tb_buf: receive MFAS jump at cycle %0d, no block start for four frames", cyc);
  endtask

  // Frame slip that starts the next block 60 line words early
  task automatic slip();
    if (open_words > 0) complete_word(1'b1);
    if (tail_blk >= 0) begin
      push_event(next_free + 1, EvDone, tail_blk, 0, 0);
      tail_blk = -1;
    end
    line = 0;
    mfas = (mfas / CGF_BLK_FRAMES + 1) * CGF_BLK_FRAMES % 256;
    slip_done = 1'b1;
    decode_next = 1'b1;
    $display("tb_buf: frame slip at cycle %0d, next block starts 60 line words early", cyc);
  endtask

  // Expected output word
  task automatic check_output();
    word_t w;
    bit [CGF_WORD-1:0] expect_data;
    bit expect_err;
    blk_c b;
    int pair;
    string how;
    if (words.size() == 0) begin
      fail("output word with no input word");
      return;
    end
    w = words.pop_front();
    outputs++;
    check_rpar(w);
    if (w.slot == NoSlot) noslot_words++;
    if (cyc != w.first_cyc + Delay)
      fail($sformatf(
           "word index %0d out after %0d cycles, expected %0d", w.index, cyc - w.first_cyc, Delay));
    if (!w.complete) fail("word read out before it completed");

    expect_data = w.data;
    expect_err = 1'b1;
    b = blks.exists(w.blk) ? blks[w.blk] : null;
    if (b != null && b.rs) begin
      bit [CGF_WORD-1:0] mask;
      expect_err = rs_expect(b, w.index, mask);
      if (!b.bypass) expect_data ^= mask;
      rs_words++;
      if (expect_data != w.data) rs_masked_words++;
      if (expect_err) rs_err_words++;
    end else if (b != null && b.started && b.done && b.decoded && w.sync) begin
      bit [CGF_WORD-1:0] mask = '0;
      int first_row = (CGF_WORD * w.index + CGF_VZ) / CGF_INFO_COLS;
      int last_row = (CGF_WORD * w.index + CGF_WORD - 1 + CGF_VZ) / CGF_INFO_COLS;
      if (b.done_cyc + RdStartLead > w.first_cyc + Delay)
        fail($sformatf("testbench decode of block %0d ended after its readout", b.id));
      for (int k = 0; k < CGF_WORD; k++) begin
        int p = CGF_WORD * w.index + k + CGF_VZ;
        if (p - CGF_VZ < CGF_INFO_BITS)
          mask[CGF_WORD-1-k] = b.bitmap[p/CGF_INFO_COLS][p%CGF_INFO_COLS];
      end
      if (!b.bypass) expect_data ^= mask;
      expect_err = b.uncorr;
      if (w.index == 0 && snap_state == 0) begin
        snap_state = 1;
        snap_slot  = b.slot;
        snap_blk   = b.id;
      end
      applied_words++;
      if (mask != '0 && b.must_decode) forced_words++;
      if (mask != '0) begin
        flipped_words++;
        flipped_bits += $countones(mask);
      end
      if (first_row != last_row) straddled_words++;
    end
    if (b != null && b.started && w.slot != NoSlot && w.index == InfoWords - 1) cnt_blk[w.slot] = b.id;

    if (buf_out_data === w.data) how = ", left as received";
    else if (expect_data == w.data) how = ", expected as received";
    else how = "";
    if (buf_out_data !== expect_data)
      fail($sformatf(
           "block %0d word %0d data differs in %0d bits%s",
           w.blk,
           w.index,
           $countones(
               buf_out_data ^ expect_data
           ),
           how
           ));
    if (buf_out_err !== expect_err)
      fail($sformatf(
           "block %0d word %0d err %0b, expected %0b", w.blk, w.index, buf_out_err, expect_err));

    pair = (w.blk == pair_first) ? 0 : (w.blk == pair_second) ? 1 : -1;
    if (pair >= 0) begin
      pair_words[pair]++;
      if (expect_data != w.data) pair_masked[pair]++;
      if (buf_out_data !== expect_data || buf_out_err !== expect_err) pair_bad[pair]++;
      if (pair == 0 && b != null && touches_late(b, w.index)) late_words++;
    end
    if (buf_out_oof !== !w.sync)
      fail($sformatf("word %0d oof %0b, expected %0b", w.index, buf_out_oof, !w.sync));
    if (buf_out_sof !== w.sof)
      fail($sformatf("word %0d sof %0b, expected %0b", w.index, buf_out_sof, w.sof));
    if (w.sync && w.index == 0) begin
      if (rd_starts.size() == 0 || rd_starts[0] != cyc - RdStartLead || rd_start_slots[0] != w.slot)
        fail($sformatf(
             "no buf_rd_start for slot %0d %0d cycles before its first word", w.slot, RdStartLead));
      else rd_start_checks++;
      if (rd_starts.size() > 0 && rd_starts[0] <= cyc - RdStartLead) begin
        void'(rd_starts.pop_front());
        void'(rd_start_slots.pop_front());
      end
    end
    if (rd_starts.size() > 0 && rd_starts[0] < cyc - RdStartLead)
      fail("buf_rd_start with no block start");
    if (buf_out_err) err_words++;
    if (buf_out_oof) oof_words++;
    if (buf_out_sof) sof_words++;

    // Reset in the middle of a decoded slot 0 readout, once
    if (reset_test && !reset_done && reset_at < 0 && b != null && b.decoded && b.slot == 0 &&
        w.index == 0 &&
        b.id > 2)
      reset_at = cyc + 300;
  endtask

  // Parity compares. A row compare belongs to the first word of its run that reaches the row, and
  // the column compares of a count to the block whose word 1911 ended the readout before it.
  // A store written while a compare was in flight is not compared, which the seal makes rare.
  function automatic bit store_quiet(int tag, longint since);
    return store_wr_cyc[tag] < since;
  endfunction

  task automatic check_rpar(word_t w);
    int last_row = (CGF_WORD * w.index + CGF_WORD - 1 + CGF_VZ) / CGF_INFO_COLS;
    bit need = w.slot != NoSlot && (w.blk != ro_prev_blk || last_row != ro_prev_row);
    if (!ParData) return;
    ro_prev_blk = w.blk;
    ro_prev_row = last_row;
    if (!need) return;
    if (rpar_q.size() == 0) begin
      fail($sformatf("no row parity compare for row %0d of word %0d", last_row, w.index));
      return;
    end
    begin
      par_ev_t e = rpar_q.pop_front();
      bit known = 1'b1;
      bit [31:0] expect_bits = '0;
      if (e.slot != w.slot) fail($sformatf("row parity compare of slot %0d for a word of slot %0d",
                                           e.slot, w.slot));
      for (int j = 0; j < CGF_PAR; j++) expect_bits[j] = store_bit(w.slot, CGF_PAR * last_row + j, known);
      if (known && store_quiet(w.slot, e.cyc - 4)) begin
        if (e.data !== expect_bits)
          fail($sformatf("row %0d parity of slot %0d is %h, expected %h", last_row, w.slot, e.data,
                         expect_bits));
        rpar_checked++;
      end
    end
  endtask

  task automatic check_cpar();
    int tile = cnt_n / CGF_PAR;
    int prow = cnt_n % CGF_PAR;
    bit known = 1'b1;
    bit [31:0] expect_bits;
    if (cnt_n == 0) begin
      cnt_slot = buf_pm_cpar_slot;
      cnt_own  = 1'b1;
    end
    cnt_n++;
    if (buf_pm_cpar_slot != cnt_slot) fail("column parity compares of two slots in one count");
    if (!ParData || cnt_slot >= CGF_SLOTS) return;
    for (int x = 0; x < CGF_TILE; x++)
    expect_bits[x] = store_bit(
        cnt_slot, CGF_ROW_PAR_BITS + CGF_PAR * (CGF_TILE * tile + x) + prow, known
    );
    if (known && store_quiet(cnt_slot, cyc - 50)) begin
      if (buf_pm_cpar_data !== expect_bits)
        fail($sformatf("column parity of slot %0d, tile column %0d, parity row %0d is %h, expected %h",
                       cnt_slot, tile, prow, buf_pm_cpar_data, expect_bits));
      cpar_checked++;
    end else begin
      cnt_own = 1'b0;
    end
  endtask

  // A count whose store still holds its own block's column parity, word for word
  task automatic check_count_done();
    int b_id;
    if (cnt_n != CountCompares)
      fail($sformatf("count of slot %0d made %0d compares", buf_pm_done_slot, cnt_n));
    cnt_n = 0;
    if (!ParData || buf_pm_done_slot >= CGF_SLOTS) return;
    b_id = cnt_blk[buf_pm_done_slot];
    if (!cnt_own || b_id < 0 || !blks.exists(b_id)) return;
    for (int k = ColParWord; k < StoreWords; k++)
    if (!store_known[buf_pm_done_slot][k] || store_data[buf_pm_done_slot][k] != blks[b_id].par[k])
      return;
    counts_own++;
    if (b_id == drop_blk) drop_blk_counted = 1'b1;
  endtask

  // Tile (I,J) sits in bank (I+J) mod CGF_NTILE at word I, bit CGF_TILE*y+x for row
  // CGF_TILE*I+y and column CGF_TILE*J+x
  task automatic check_bitmap();
    blk_c b;
    int   bad = 0;
    if (!blks.exists(snap_blk)) return;
    b = blks[snap_blk];
    for (int r = 0; r < GridBits; r++) begin
      for (int c = 0; c < GridBits; c++) begin
        int tile_row = r / CGF_TILE;
        int bank = (tile_row + c / CGF_TILE) % CGF_NTILE;
        if (bank_copy[bank][tile_row][CGF_TILE*(r%CGF_TILE)+c%CGF_TILE] != b.bitmap[r][c]) bad++;
      end
    end
    if (bad != 0) fail($sformatf("bitmap of block %0d differs in %0d bits", b.id, bad));
    bitmaps_checked++;
  endtask

  // Main loop
  longint watchdog;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks_to_run)) blocks_to_run = 5;
    if (!$value$plusargs("gearbox=%s", gearbox)) gearbox = "spread";
    reset_test  = $test$plusargs("reset");
    resync_test = $test$plusargs("resync");
    jump_test   = $test$plusargs("jump");
    noslot_test = $test$plusargs("noslot");
    pair_test = $value$plusargs("pair=%s", pair_variant);
    pair_bypass_at = -1;
    if (pair_test) begin
      // Block starts in RS mode and the one in bypass, counted from the first whole block. Starts
      // 3 and 4 get no slot.
      if (pair_variant == "bypass") begin
        pair_rs_first  = 2;
        pair_rs_last   = 4;
        pair_bypass_at = 4;
      end else if (pair_variant == "to-sfec") begin
        pair_rs_first = 2;
        pair_rs_last  = 3;
      end else if (pair_variant == "to-rs") begin
        pair_rs_first = 4;
        pair_rs_last  = 5;
      end else begin
        $display("FAIL tb_buf: no noslot-pair variant %s", pair_variant);
        $fatal(1);
      end
    end
    for (int s = 0; s < CGF_SLOTS; s++) begin
      cnt_blk[s] = -1;
      store_wr_cyc[s] = -1;
    end
    void'($urandom(seed));
    fill_words = CGF_NTILE;
    snap_words = CGF_NTILE;
    fill_chunks = CGF_TILE * CGF_TILE / 32;
    fill_entries = $size(dut.u_delay.g_bank[0].u_ram.mem);
    fill_ring = $size(dut.u_pace.u_ring.mem);
    fill_go = 1'b1;
    build_gearbox();
    run_name = gearbox;
    if (reset_test) run_name = {run_name, " reset"};
    if (resync_test) run_name = {run_name, " resync"};
    if (jump_test) run_name = {run_name, " jump"};
    if (noslot_test) run_name = {run_name, " noslot"};
    if (pair_test) run_name = {run_name, " noslot-pair ", pair_variant};
    $display("tb_buf: seed %0d, %s, %0d blocks", seed, run_name, blocks_to_run);

    cyc = 0;
    gb_phase = $urandom_range(CGF_GB_PERIOD - 1);
    blk_ids = 0;
    next_free = 0;
    reset_at = -1;
    traffic_on = 1'b1;
    watchdog = longint'(blocks_to_run + 4) * CGF_BLK_FRAMES * CGF_GB_PERIOD;
    if (reset_test) watchdog *= 2;
    watchdog += 3 * Delay;
    restart_sequencer();

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      rxa_first <= 1'b0;
      rxa_info_valid <= 1'b0;
      rxa_par_valid <= 1'b0;
      itr_flip_valid <= 1'b0;
      itr_blk_start <= 1'b0;
      itr_blk_done <= 1'b0;
      rs_rec_valid <= 1'b0;

      // Line side, also in the first cycle after a reset
      if (reset_cycles_left == 0 && traffic_on && gb_valid[gb_phase]) begin
        if (resync_test && !slip_done && starts_seen == 3 && mfas % CGF_BLK_FRAMES == 7 &&
            line == SlipLine)
          slip();
        else line_word();
      end
      gb_phase = (gb_phase + 1) % CGF_GB_PERIOD;

      // Scheduler
      while (events.size() > 0 && events[0].cyc <= cyc) begin
        ev_t e;
        e = events.pop_front();
        if (e.cyc < cyc) fail("scheduler event late");
        drive_event(e);
        if (events.size() > 0 && events[0].cyc == e.cyc) fail("two scheduler events in one cycle");
      end

      // RS records
      while (rec_q.size() > 0 && rec_q[0].cyc <= cyc) begin
        rec_ev_t e;
        e = rec_q.pop_front();
        if (e.cyc < cyc) fail("RS record late");
        if (blks.exists(e.blk)) drive_record(e);
        if (rec_q.size() > 0 && rec_q[0].cyc == e.cyc) fail("two RS records in one cycle");
      end

      @(posedge clk);
      cyc++;

      // Output side, values from the cycle before this edge
      if (buf_rd_start) begin
        rd_starts.push_back(cyc);
        rd_start_slots.push_back(buf_rd_slot);
      end
      if (ParData && buf_pm_rpar_valid) rpar_q.push_back('{cyc, int'(buf_pm_rpar_slot), buf_pm_rpar_data});
      if (buf_pm_cpar_valid) check_cpar();
      if (buf_pm_done) check_count_done();
      if (snap_state == 2) begin
        check_bitmap();
        snap_state = 0;
      end else if (snap_state == 1) begin
        snap_state = 2;
      end
      if (buf_out_valid) check_output();
      if (words.size() > 0 && words[0].first_cyc + Delay < cyc && reset_cycles_left == 0 && rst_n)
        fail($sformatf("word index %0d never came out", words[0].index));

      // Reset handling
      if (reset_cycles_left > 0) begin
        reset_cycles_left--;
        if (reset_cycles_left == 0) begin
          rst_n <= 1'b1;
          restart_sequencer();
          decode_next = 1'b1;
          starts_seen = 0;
        end
      end else if (reset_at >= 0 && cyc == reset_at) begin
        $display("tb_buf: reset at cycle %0d during a readout", cyc);
        rst_n <= 1'b0;
        reset_cycles_left = 6;
        reset_done = 1'b1;
        reset_at = -1;
        lost_at_reset += words.size();
        words.delete();
        rd_starts.delete();
        rd_start_slots.delete();
        rpar_q.delete();
        ro_prev_blk = -1;
        cnt_n = 0;
        for (int s = 0; s < CGF_SLOTS; s++) cnt_blk[s] = -1;
        open_words = 0;
        events.delete();
        rec_q.delete();
        next_free = 0;
        blks.delete();
      end

      // Stop the line after the last block's decode has its last input word
      if (traffic_on && starts_seen > blocks_to_run && mfas % CGF_BLK_FRAMES == 5 &&
          line == 0) begin
        traffic_on = 1'b0;
        if (open_words != 0) fail("traffic stopped inside a word");
      end
      if (!traffic_on && words.size() == 0 && events.size() == 0) break;
      if (cyc > watchdog) begin
        $display("FAIL tb_buf: watchdog at cycle %0d", cyc);
        $fatal(1);
      end
    end

    repeat (20) @(posedge clk);
    if (buf_out_valid) fail("output after the last word");

    // The run must have exercised what it claims
    if (decoded_blocks < 2) fail($sformatf("only %0d decoded blocks", decoded_blocks));
    if (flipped_words < MinFlippedWords)
      fail($sformatf("only %0d words carried flips", flipped_words));
    if (straddled_words < MinStraddled) fail("too few corrected words across two rows");
    if (bitmaps_checked < 2) fail($sformatf("only %0d bitmaps compared", bitmaps_checked));
    if (err_words == outputs) fail("no corrected word");
    if (oof_words == 0) fail("no out-of-frame word");
    if (reset_test && !reset_done) fail("reset scenario never ran");
    if (resync_test && !slip_done) fail("resync scenario never ran");
    if ((reset_test || resync_test) && forced_words == 0)
      fail("no corrected block after the reset or slip");
    if (rpar_q.size() != 0) fail($sformatf("%0d row parity compares with no word", rpar_q.size()));
    if (ParData && (rpar_checked < 2 * CGF_INFO_ROWS || cpar_checked < 2 * CountCompares ||
                    counts_own < 2))
      fail($sformatf("only %0d row and %0d column parity compares checked, %0d whole counts",
                     rpar_checked, cpar_checked, counts_own));
    if (jump_test && (!jump_done || sealed_drops == 0 || (ParData && !drop_blk_counted)))
      fail($sformatf("jump scenario: %0d writes to a sealed store, sealed block counted %0b",
                     sealed_drops, drop_blk_counted));
    if (noslot_test && (!noslot_done || noslot_words < InfoWords))
      fail($sformatf("noslot scenario: %0d words of a block with no slot", noslot_words));
    if (pair_test &&
        (pair_first < 0 || pair_second != pair_first + 1 || pair_words[0] != InfoWords ||
         pair_words[1] != InfoWords || late_records == 0 || late_words == 0 ||
         rs_masked_words == 0 || rs_err_words == 0 || rs_err_words == rs_words ||
         (blks[pair_first].rs && pair_masked[0] == 0)))
      fail($sformatf(
           "noslot-pair scenario: %0d and %0d words, %0d late records, %0d RS words, %0d corrected",
           pair_words[0], pair_words[1], late_records, rs_words, rs_masked_words));
    if (rd_starts.size() != 0) fail("buf_rd_start with no block start read out");
    if (outputs != firsts - lost_at_reset)
      fail($sformatf("%0d words out for %0d in", outputs, firsts));

    $display(
        "tb_buf: %0d words in, %0d out, %0d corrected by a decoded block (%0d words, %0d bits)",
        firsts, outputs, applied_words, flipped_words, flipped_bits);
    $display("tb_buf: %0d decoded blocks, %0d err, %0d oof, %0d sof, %0d block starts, %0d cycles",
             decoded_blocks, err_words, oof_words, sof_words, rd_start_checks, cyc);
    $display("tb_buf: %0d bitmaps of %0d by %0d compared", bitmaps_checked, GridBits, GridBits);
    $display("tb_buf: %0d row and %0d column parity compares, %0d counts of their own block's parity",
             rpar_checked, cpar_checked, counts_own);
    if (jump_test || noslot_test || pair_test)
      $display("tb_buf: %0d parity words held off a sealed store, %0d words of a block with no slot",
               sealed_drops, noslot_words);
    if (pair_test) begin
      $display("tb_buf: %0d words of RS blocks, %0d of them corrected and %0d flagged", rs_words,
               rs_masked_words, rs_err_words);
      $display(
          "tb_buf: blocks %0d and %0d with no slot, %0d and %0d words corrected, %0d and %0d wrong",
          pair_first, pair_second, pair_masked[0], pair_masked[1], pair_bad[0], pair_bad[1]);
      $display("tb_buf: %0d records of block %0d after words of block %0d, %0d words in their rows",
               late_records, pair_first, pair_second, late_words);
    end
    if (errors == 0) begin
      $display("PASS tb_buf %s seed %0d", run_name, seed);
      $finish;
    end else begin
      $display("FAIL tb_buf %s seed %0d: %0d errors", run_name, seed, errors);
      $fatal(1);
    end
  end

endmodule
