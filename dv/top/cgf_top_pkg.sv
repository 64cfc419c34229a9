// Terminal top testbench: shared constants, model imports, gearbox and stimulus helpers
package cgf_top_pkg;

  `include "cgf_frame.vh"
  `include "cgf_sched.vh"
  `include "cgf_model_dpi.svh"

  // Helpers of our own on the model (cgf_top_dpi.c)
  import "DPI-C" function chandle cgf_top_raw_new();
  import "DPI-C" function void cgf_top_raw_free(input chandle raw);
  import "DPI-C" function void cgf_top_raw_push(
    input chandle raw,
    input bit [511:0] line
  );
  import "DPI-C" function int cgf_top_raw_pop(
    input chandle raw,
    output bit [511:0] data
  );
  import "DPI-C" function longint cgf_top_line_bit(
    input int row,
    input int col
  );
  import "DPI-C" function int cgf_top_block_errors(
    input longint seed,
    input int block,
    input real ber
  );
  import "DPI-C" function longint cgf_top_block_error_bit(input int index);

  // Line errors by block and received value, for the corrected-bit counters (cgf_top_pm.c)
  import "DPI-C" function chandle cgf_top_pm_new();
  import "DPI-C" function void cgf_top_pm_free(input chandle pm);
  import "DPI-C" function void cgf_top_pm_push(
    input chandle pm,
    input bit [511:0] sent,
    input bit [511:0] received
  );
  import "DPI-C" function int cgf_top_pm_block(
    input chandle pm,
    input int block,
    output int ones,
    output int zeros
  );
  import "DPI-C" function void cgf_top_pm_rs_on(input chandle pm);
  import "DPI-C" function int cgf_top_pm_miscorrected(input chandle pm);
  import "DPI-C" function int cgf_top_pm_frow(
    input chandle pm,
    input int frow,
    output int ones,
    output int zeros,
    output int fec_ones,
    output int fec_zeros,
    output int symbols,
    output int corr_cws,
    output int uncorr_cws,
    output int exp_ones,
    output int exp_zeros,
    output int heavy_cws,
    output int disagree_cws
  );

  // Far-end line with frames lost and restarts at other frame phases (cgf_top_far.c)
  import "DPI-C" function chandle cgf_top_far_new(
    input longint seed,
    input int mfas
  );
  import "DPI-C" function chandle cgf_top_far_new_fec(
    input longint seed,
    input int frame,
    input int mode,
    input int request_block,
    input int request_mode,
    input int request_lead
  );
  import "DPI-C" function void cgf_top_far_free(input chandle source);
  import "DPI-C" function int cgf_top_far_drop(
    input chandle source,
    input int first,
    input int frames
  );
  import "DPI-C" function int cgf_top_far_restart(
    input chandle source,
    input int frame,
    input int bit_at,
    input int mfas,
    input int phase
  );
  import "DPI-C" function void cgf_top_far_word(
    input chandle source,
    output bit [511:0] word
  );

  // Words of the regenerator model's receive side with their receive block and first line word, and
  // what became of each block (cgf_top_dpi.c)
  import "DPI-C" function int cgf_top_align_pop_word(
    input chandle align,
    output bit [511:0] data,
    output int flags,
    output int index,
    output int block,
    output longint line,
    output int fixed
  );
  import "DPI-C" function int cgf_top_align_block(
    input chandle align,
    input int block,
    output int first_mfas,
    output int slot,
    output int decoded,
    output int uncorr,
    output int ones,
    output int zeros
  );
  import "DPI-C" function void cgf_top_align_state(
    input chandle align,
    output int in_frame,
    output int in_mf,
    output int shift,
    output int hits,
    output int frame_word,
    output int mfas
  );
  import "DPI-C" function int cgf_top_align_rx_block(
    input chandle align,
    input int block,
    output int mode,
    output int prev_mode,
    output int bypass,
    output int rs_corrected,
    output int rs_uncorr
  );
  import "DPI-C" function void cgf_top_align_bypass(
    input chandle align,
    input int on
  );

  // Reverting events of a directed case in the reference decoder (cgf_top_case.c)
  import "DPI-C" function void cgf_top_case_clear();
  import "DPI-C" function void cgf_top_case_add(
    input int row,
    input int col
  );
  import "DPI-C" function int cgf_top_case_run(input int reverting);
  import "DPI-C" function int cgf_top_case_events(input int kind);

  typedef enum int {
    CASE_UNDOS,
    CASE_RECORDS,
    CASE_FULL_GROUPS,
    CASE_TURNOVERS,
    CASE_LAST_VETOES,
    CASE_MARKS,
    CASE_FLIPS,
    CASE_UNCORR,
    CASE_DIFFERS,
    CASE_DISTINCT_GROUPS
  } case_event_e;

  // Block landmarks in line words from the block's first word
  localparam int BLOCK_LAST_INPUT = 11 * CGF_FRAME_WORDS + 252;
  localparam longint BLOCK_LINE_BITS = longint'(CGF_BLK_WORDS) * CGF_WORD;
  localparam int LATENCY_LIMIT = 1536;
  localparam int ENC_LATENCY_LIMIT = 64;

  // Register map
  localparam int REG_ID = 'h000;
  localparam int REG_SCRATCH = 'h004;
  localparam int REG_FEC_CTRL = 'h008;
  localparam int REG_FEC_CMD = 'h00C;
  localparam int REG_LOOP_CTRL = 'h010;
  localparam int REG_INJ_CTRL = 'h014;
  localparam int REG_INJ_THR = 'h018;
  localparam int REG_SD_THR = 'h020;
  localparam int REG_SF_THR = 'h024;
  localparam int REG_INJ_MASK0 = 'h040;
  localparam int REG_STATUS = 'h080;
  localparam int REG_INT_STATUS = 'h090;
  localparam int REG_INT_ENABLE = 'h094;
  localparam logic [31:0] ID_VALUE = 32'h4347_4601;
  localparam logic [31:0] SCRATCH_VALUE = 32'h5CA7_C4ED;

  typedef enum int {
    PLACE_SPREAD,
    PLACE_SHORT,
    PLACE_LONG,
    PLACE_RANDOM
  } placement_e;

  // splitmix64, so every stream is fixed by its own seed
  class cgf_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h243f6a8885a308d3;
    endfunction

    function longint unsigned next();
      longint unsigned z;
      state = state + 64'h9e3779b97f4a7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
      z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
      return z ^ (z >> 31);
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      return lo + int'(next() % longint'(hi - lo + 1));
    endfunction
  endclass

  // Word cycles of a line gearbox, 255 words in every 374 cycles
  class cgf_gearbox;
    int word_cycle[CGF_GB_WORDS];
    int jitter;
    cgf_rng rng;
    longint origin;
    longint words;
    longint next_cycle;
    longint last_cycle;
    longint early_words;
    longint late_words;
    bit wander;
    int offset;
    int target;
    longint last_nominal;
    // Cycles of the words of the current period, and the stretch of every block span by 2J
    longint batch_at[$];
    longint batch_nominal[$];
    bit stretch;
    // Words drawn so far and their drawn cycles in order, with scatter
    bit scatter;
    longint drawn;
    longint draws[$];

    function new(placement_e placement, longint unsigned place_seed, int jitter_cycles,
                 longint unsigned jitter_seed, longint first_cycle, bit wander_mode = 1'b0,
                 bit stretch_mode = 1'b0, bit scatter_mode = 1'b0);
      bit slot[CGF_GB_PERIOD];
      int order[CGF_GB_PERIOD];
      int count = 0;
      cgf_rng shuffle = new(place_seed);

      case (placement)
        PLACE_SPREAD:
        foreach (slot[i])
          slot[i] = ((i + 1) * CGF_GB_WORDS) / CGF_GB_PERIOD != (i * CGF_GB_WORDS) / CGF_GB_PERIOD;
        // Block start right before the gaps: nothing between its words 0 and 252
        PLACE_SHORT: foreach (slot[i]) slot[i] = i < CGF_GB_WORDS;
        // All gaps between words 0 and 1 of the period
        PLACE_LONG: foreach (slot[i]) slot[i] = i == 0 || i > CGF_GB_PERIOD - CGF_GB_WORDS;
        default: begin
          foreach (order[i]) order[i] = i;
          for (int i = CGF_GB_PERIOD - 1; i > 0; i--) begin
            int j = shuffle.range(0, i);
            int t = order[i];
            order[i] = order[j];
            order[j] = t;
          end
          foreach (slot[i]) slot[i] = 1'b0;
          for (int i = 0; i < CGF_GB_WORDS; i++) slot[order[i]] = 1'b1;
        end
      endcase
      foreach (slot[i]) begin
        if (slot[i]) begin
          word_cycle[count] = i;
          count++;
        end
      end

      jitter = jitter_cycles;
      wander = wander_mode;
      stretch = stretch_mode;
      scatter = scatter_mode;
      drawn = 0;
      offset = 0;
      target = jitter;
      last_nominal = -1;
      origin = first_cycle + jitter;
      rng = new(jitter_seed);
      words = 0;
      early_words = 0;
      late_words = 0;
      last_cycle = -1;
      next_cycle = place();
    endfunction

    function longint nominal_of(longint period, int index);
      return origin + period * CGF_GB_PERIOD + word_cycle[index];
    endfunction

    function longint word_nominal(longint word);
      return nominal_of(word / CGF_GB_WORDS, int'(word % CGF_GB_WORDS));
    endfunction

    // Draws for a whole period, every word from -J to +J. A backward pass pulls earlier words ahead of
    // any word drawn early and a forward pass pushes later words behind any word drawn late, so every
    // word keeps its draw unless a neighbour's draw moves it, and stays within J of its nominal cycle.
    // With stretch, periods 0 mod 8 (block starts, the receiver locks only there) hold word 0 at -J and
    // periods 3 mod 8 hold word 252 (a block's last input word) at +J.
    function void fill_batch(longint period);
      longint at[CGF_GB_WORDS];
      longint limit = -1;
      longint last = last_cycle;
      for (int k = 0; k < CGF_GB_WORDS; k++) at[k] = nominal_of(period, k) + rng.range(-jitter, jitter);
      if (stretch && period % 8 == 0) at[0] = nominal_of(period, 0) - jitter;
      if (stretch && (period + 1) % 8 == 0) limit = nominal_of(period + 1, 0) - jitter;

      for (int k = CGF_GB_WORDS - 1; k >= 0; k--) begin
        if (limit >= 0 && at[k] >= limit) at[k] = limit - 1;
        limit = at[k];
      end
      if (stretch && period % 8 == 3) at[252] = nominal_of(period, 252) + jitter;
      for (int k = 0; k < CGF_GB_WORDS; k++) begin
        if (at[k] <= last) at[k] = last + 1;
        last = at[k];
        batch_at.push_back(at[k]);
        batch_nominal.push_back(nominal_of(period, k));
      end
    endfunction

    // Nominal cycle, moved by up to J while keeping order
    function longint place();
      longint nominal;
      longint at;
      int move = 0;
      if (scatter) return place_scattered();
      if (jitter > 0 && !wander) begin
        if (batch_at.size() == 0) fill_batch(words / CGF_GB_WORDS);
        at = batch_at.pop_front();
        nominal = batch_nominal.pop_front();
        if (at <= last_cycle) $fatal(1, "FAIL: gearbox word %0d out of order", words);
        if (at == nominal - jitter) early_words++;
        if (at == nominal + jitter) late_words++;
        last_nominal = nominal;
        return at;
      end
      nominal = origin + (words / CGF_GB_WORDS) * CGF_GB_PERIOD + word_cycle[words%CGF_GB_WORDS];
      if (wander) move = wander_step(nominal);
      at = nominal + move;
      if (at <= last_cycle) at = last_cycle + 1;
      if (jitter > 0 && at == nominal - jitter) early_words++;
      if (jitter > 0 && at == nominal + jitter) late_words++;
      last_nominal = nominal;
      return at;
    endfunction

    // With scatter, every word is drawn on its own over -J to +J and the drawn cycles are sent in order,
    // so a word takes -J only where the words before it leave room (bunched gaps do, after the gap).
    // Either end of the range is drawn a quarter of the time each, the rest evenly.
    function int scatter_draw();
      int pick = rng.range(0, 3);
      if (pick == 0) return -jitter;
      if (pick == 1) return jitter;
      return rng.range(-jitter, jitter);
    endfunction

    // The earliest draw is final once no later word can be drawn before it
    function longint place_scattered();
      longint at;
      longint move;
      while (draws.size() == 0 || word_nominal(drawn) - jitter <= draws[0]) begin
        longint cycle_drawn = word_nominal(drawn) + (jitter > 0 ? scatter_draw() : 0);
        int k = draws.size();
        while (k > 0 && draws[k-1] > cycle_drawn) k--;
        draws.insert(k, cycle_drawn);
        drawn++;
      end
      at = draws.pop_front();
      if (at <= last_cycle) at = last_cycle + 1;
      move = at - word_nominal(words);
      if (move > jitter || move < -jitter)
        $fatal(1, "FAIL: gearbox word %0d moved by %0d cycles", words, move);
      if (jitter > 0 && move == -jitter) early_words++;
      if (jitter > 0 && move == jitter) late_words++;
      return at;
    endfunction

    // Offset that sweeps from -J to +J and back. It rises by one cycle a word and falls only into the gap
    // before a word, so the order holds and both ends are reached in every few hundred words.
    function int wander_step(longint nominal);
      if (target > offset) begin
        offset++;
      end else if (target < offset) begin
        int room = last_nominal < 0 ? offset - target : int'(nominal - last_nominal) - 1;
        offset -= offset - target < room ? offset - target : room;
      end
      if (offset == target) target = -target;
      return offset;
    endfunction

    // True when the gearbox moves a word in this cycle
    function bit tick(longint cycle);
      if (cycle > next_cycle)
        $fatal(1, "FAIL: gearbox word due in cycle %0d asked for in cycle %0d", next_cycle, cycle);
      if (cycle != next_cycle) return 1'b0;
      last_cycle = next_cycle;
      words++;
      next_cycle = place();
      return 1'b1;
    endfunction

    // The next word opens a gearbox period
    function bit period_start();
      return words % CGF_GB_WORDS == 0;
    endfunction
  endclass

  // Plusargs that the terminal and regenerator testbenches share
  task automatic read_run_args(inout string test_name, inout longint unsigned seed, inout placement_e placement,
                               inout longint unsigned place_seed, inout int blocks, inout real ber,
                               inout longint ber_seed, inout int ber_first, inout int ber_last,
                               inout longint reset_word, inout longint preset_word);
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
    void'($value$plusargs("blocks=%d", blocks));
    if ($value$plusargs("ber=%f", value)) ber = value;
    void'($value$plusargs("ber_seed=%d", ber_seed));
    void'($value$plusargs("ber_first=%d", ber_first));
    void'($value$plusargs("ber_last=%d", ber_last));
    void'($value$plusargs("reset_word=%d", reset_word));
    void'($value$plusargs("preset_word=%d", preset_word));
    if (ber_last < 0) ber_last = blocks;
  endtask

  // APB4 master, one transfer at a time. The testbench calls step once a cycle with the port's inputs
  // and the register reset level, copies the outputs to the port, and keeps its own books on what step
  // returns (APB_DONE with the finished transfer in op, APB_CUT for one lost to presetn).
  typedef struct {
    bit write;
    int addr;
    logic [31:0] data;
    int tag;
  } apb_op_t;

  typedef enum int {
    APB_RESET,
    APB_CUT,
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_phase_e;

  class cgf_apb;
    apb_op_t queue[$];
    apb_op_t op;
    bit busy;
    int tags;
    logic [31:0] data[int];
    bit slverr[int];
    longint start[int];
    bit psel;
    bit penable;
    logic [11:0] paddr;
    bit pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;

    function new();
      busy = 1'b0;
      tags = 0;
      psel = 1'b0;
      penable = 1'b0;
      paddr = '0;
      pwrite = 1'b0;
      pwdata = '0;
      pstrb = '0;
    endfunction

    function int push(bit write, int addr, logic [31:0] value);
      apb_op_t next;
      next.write = write;
      next.addr  = addr;
      next.data  = value;
      next.tag   = tags++;
      queue.push_back(next);
      return next.tag;
    endfunction

    function apb_phase_e step(bit reset_level, bit pready, logic [31:0] prdata, bit pslverr, longint cycle);
      if (!reset_level) begin
        bit cut = busy;
        psel = 1'b0;
        penable = 1'b0;
        busy = 1'b0;
        return cut ? APB_CUT : APB_RESET;
      end
      if (psel && penable) begin
        if (!pready) return APB_ACCESS;
        data[op.tag]   = prdata;
        slverr[op.tag] = pslverr;
        busy = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
        return APB_DONE;
      end
      if (psel) begin
        penable = 1'b1;
        return APB_ACCESS;
      end
      if (queue.size() == 0) return APB_IDLE;
      op = queue.pop_front();
      busy = 1'b1;
      start[op.tag] = cycle;
      psel = 1'b1;
      penable = 1'b0;
      paddr = 12'(op.addr);
      pwrite = op.write;
      pwdata = op.write ? op.data : '0;
      pstrb = op.write ? 4'hF : 4'h0;
      return APB_SETUP;
    endfunction

    // Empty when the read with this tag was answered with want, else what went wrong
    function string check_read(int tag, logic [31:0] want, string what);
      if (tag < 0) return "";
      if (!data.exists(tag)) return $sformatf("%s: register read not answered", what);
      if (slverr[tag] || data[tag] !== want)
        return $sformatf("%s: read 0x%08x (pslverr %0b), expected 0x%08x", what, data[tag], slverr[tag], want);
      return "";
    endfunction
  endclass

  // Highest bit in which two line words differ, -1 if none
  function automatic int first_diff(input bit [511:0] seen, input bit [511:0] want);
    for (int b = 511; b >= 0; b--) if (seen[b] != want[b]) return b;
    return -1;
  endfunction

  // Client payload of info slot n
  function automatic bit [511:0] client_word(longint unsigned seed, longint n);
    bit [511:0] word;
    cgf_rng rng = new(seed * 64'h2545f4914f6cdd1d ^ longint'(n));
    for (int k = 0; k < 8; k++) word[64*k+:64] = rng.next();
    return word;
  endfunction

  // Info slot whose first lane is in line word w of a frame and that lane's place in the word
  function automatic int frame_word_slot(int w, output int lane_in_word);
    lane_in_word = 0;
    for (int i = 0; i < CGF_WLANES; i++) begin
      int lane = CGF_WLANES * w + i;
      int col = lane % CGF_ROW_LANES;
      int info_lane = (lane / CGF_ROW_LANES) * CGF_INFO_LANES + col;
      if (col < CGF_INFO_LANES && info_lane % CGF_WLANES == 0) begin
        lane_in_word = i;
        return info_lane / CGF_WLANES;
      end
    end
    return -1;
  endfunction

  // Line word of a frame that holds the first lane of info slot s
  function automatic int slot_frame_word(int s);
    int info_lane = CGF_WLANES * s;
    int lane = (info_lane / CGF_INFO_LANES) * CGF_ROW_LANES + info_lane % CGF_INFO_LANES;
    return lane / CGF_WLANES;
  endfunction

endpackage
