// Line request patterns of one gearbox period, for the encoder and transmit framer testbenches
package tx_pattern_pkg;

  localparam int PERIOD = 374;
  localparam int PERIOD_WORDS = 255;

  typedef enum int {
    PAT_BURST,
    PAT_SPREAD,
    PAT_BUNCHED,
    PAT_RANDOM
  } pattern_e;

  // PAT_RANDOM shuffles the slots with $urandom, so the caller seeds it
  function automatic void make_pattern(input pattern_e kind, output bit pattern[PERIOD]);
    int order[PERIOD];
    case (kind)
      PAT_BURST: foreach (pattern[i]) pattern[i] = 1'b1;
      PAT_SPREAD:
      foreach (pattern[i])
      pattern[i] = ((i + 1) * PERIOD_WORDS) / PERIOD != (i * PERIOD_WORDS) / PERIOD;
      PAT_BUNCHED: foreach (pattern[i]) pattern[i] = i < PERIOD_WORDS;
      default: begin
        foreach (order[i]) order[i] = i;
        for (int i = PERIOD - 1; i > 0; i--) begin
          int j = $urandom_range(i, 0);
          int t = order[i];
          order[i] = order[j];
          order[j] = t;
        end
        foreach (pattern[i]) pattern[i] = 1'b0;
        for (int i = 0; i < PERIOD_WORDS; i++) pattern[order[i]] = 1'b1;
      end
    endcase
  endfunction

endpackage
