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
    CASE_DIFFERS
  } case_event_e;

  // Block landmarks in line words from the block's first word
  localparam int BLOCK_LAST_INPUT = 11 * CGF_FRAME_WORDS + 252;
  localparam longint BLOCK_LINE_BITS = longint'(CGF_BLK_WORDS) * CGF_WORD;
  localparam int LATENCY_LIMIT = 1536;
  localparam int ENC_LATENCY_LIMIT = 64;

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

    function new(placement_e placement, longint unsigned place_seed, int jitter_cycles,
                 longint unsigned jitter_seed, longint first_cycle, bit wander_mode = 1'b0);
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

    // Nominal cycle, moved by up to J while keeping order. Every eighth word is drawn at exactly -J or +J,
    // but a word can only move early into a gap, so -J is rarely reached.
    function longint place();
      longint nominal;
      longint at;
      int move = 0;
      nominal = origin + (words / CGF_GB_WORDS) * CGF_GB_PERIOD + word_cycle[words%CGF_GB_WORDS];
      if (wander) begin
        move = wander_step(nominal);
      end else if (jitter > 0) begin
        if (words % 8 == 3) move = rng.range(0, 1) != 0 ? jitter : -jitter;
        else move = rng.range(-jitter, jitter);
      end
      at = nominal + move;
      if (at <= last_cycle) at = last_cycle + 1;
      if (jitter > 0 && at == nominal - jitter) early_words++;
      if (jitter > 0 && at == nominal + jitter) late_words++;
      last_nominal = nominal;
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
