// cgf_bch unit testbench
module tb_bch;

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  import "DPI-C" function int bch_ref_init(input int m);
  import "DPI-C" function int bch_ref_syn(input int d);
  import "DPI-C" function int bch_ref_decode(
    input  int syn,
    input  int len,
    output int nerr,
    output int d0,
    output int d1,
    output int d2,
    output int kind
  );
  import "DPI-C" function int bch_ref_map_build();
  import "DPI-C" function int bch_ref_map_lookup(
    input  int syn,
    output int weight,
    output int d0,
    output int d1,
    output int d2
  );

  // The C reference model decodes GF(2^10) components only
`ifndef CGF_SMALL
  `include "cgf_model_dpi.svh"
`endif

  localparam int LANES = CGF_NSOLV;
  localparam int LEN_MAX = (1 << CGF_M) - 1;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  // Stimulus categories
  localparam int CATEGORY_LOW = 0;  // pattern of weight 0 to 3
  localparam int CATEGORY_HIGH = 1;  // pattern of weight 4 to 8
  localparam int CATEGORY_RANDOM = 2;  // random syndrome word
  localparam int CATEGORY_SWEEP = 3;  // exhaustive syndrome sweep

  typedef struct packed {
    logic [CGF_SW-1:0] syn;
    logic [CGF_M-1:0] len;
    logic fail;
    logic [1:0] nerr;
    logic [3*CGF_M-1:0] deg;
    logic [1:0] category;
    logic [2:0] kind;
  } component_t;

  typedef struct {
    int start;
    longint issued;
  } flight_t;

  component_t components[$];
  flight_t flight_q[$];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bch_in_valid = 1'b0;
  logic [LANES*CGF_SW-1:0] bch_in_syn = '0;
  logic [LANES*CGF_M-1:0] bch_in_len = '0;
  wire bch_out_valid;
  wire [LANES-1:0] bch_out_fail;
  wire [LANES*2-1:0] bch_out_nerr;
  wire [LANES*3*CGF_M-1:0] bch_out_deg;

  cgf_bch u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bch_in_valid (bch_in_valid),
      .bch_in_syn   (bch_in_syn),
      .bch_in_len   (bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail (bch_out_fail),
      .bch_out_nerr (bch_out_nerr),
      .bch_out_deg  (bch_out_deg)
  );

  always #5 clk = ~clk;

  // Watchdog
  longint cycle = 0;
  longint clocks = 0;
  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > WATCHDOG_CYCLES) begin
      $display("FAIL tb_bch: watchdog after %0d cycles", clocks);
      $fatal(1);
    end
  end

  // Seeded xorshift, so runs repeat on any simulator
  longint unsigned rng_state;

  function automatic int unsigned rng(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state % longint'(range));
  endfunction

  int errors = 0;
  int ref_errors = 0;
  int checked = 0;
  int dropped = 0;
  int resets = 0;
  int category_count[4] = '{0, 0, 0, 0};
  int category_success[4] = '{0, 0, 0, 0};
  int kind_success[5] = '{0, 0, 0, 0, 0};
  int miscorrections = 0;
  int model_checked = 0;
  int model_errors = 0;

  cgf_first_fail #(.NAME("tb_bch")) first_fail (
      .clk   (clk),
      .failed(errors != 0 || ref_errors != 0 || model_errors != 0)
  );

  function automatic logic [3*CGF_M-1:0] pack_deg(int d0, int d1, int d2);
    logic [3*CGF_M-1:0] deg;
    deg = '0;
    deg[0+:CGF_M] = CGF_M'(d0);
    deg[CGF_M+:CGF_M] = CGF_M'(d1);
    deg[2*CGF_M+:CGF_M] = CGF_M'(d2);
    return deg;
  endfunction

  // Expected value from the reference decoder
  function automatic component_t ref_component(int syn, int len, int category);
    component_t c;
    int nerr, d0, d1, d2, kind, rc;
    rc = bch_ref_decode(syn, len, nerr, d0, d1, d2, kind);
    if (rc < 0) begin
      $display("ERROR reference pattern does not match syndrome %h", syn);
      ref_errors++;
    end
    c.syn = CGF_SW'(syn);
    c.len = CGF_M'(len);
    c.fail = rc != 0;
    c.nerr = 2'(nerr);
    c.deg = pack_deg(d0, d1, d2);
    c.category = 2'(category);
    c.kind = 3'(kind);
    return c;
  endfunction

  // Expected value from a known pattern, cross-checked against the reference decoder
  function automatic component_t pattern_component(int syn, int len, int weight, int degs[3],
                                                   int category);
    component_t c;
    component_t r;
    logic ok;
    ok = weight == 0 || degs[weight-1] <= len;
    r = ref_component(syn, len, category);
    c = r;
    c.fail = !ok;
    c.nerr = ok ? 2'(weight) : 2'd0;
    c.deg = ok ?
        pack_deg(weight > 0 ? degs[0] : 0, weight > 1 ? degs[1] : 0, weight > 2 ? degs[2] : 0) : '0;
    if (r.fail != c.fail || r.nerr != c.nerr || r.deg != c.deg) begin
      $display("ERROR reference decoder disagrees with pattern: syn %h len %0d weight %0d", syn,
               len, weight);
      ref_errors++;
    end
    return c;
  endfunction

  // Random distinct degrees, sorted
  function automatic void draw_pattern(int weight, ref int degs[8]);
    int d;
    bit seen;
    for (int i = 0; i < weight; i++) begin
      do begin
        d = rng(CGF_Q);
        seen = 0;
        for (int k = 0; k < i; k++) if (degs[k] == d) seen = 1;
      end while (seen);
      degs[i] = d;
    end
    for (int i = 1; i < weight; i++)
    for (int k = i; k > 0 && degs[k-1] > degs[k]; k--) begin
      d = degs[k];
      degs[k] = degs[k-1];
      degs[k-1] = d;
    end
  endfunction

  // Lengths of the real rows and columns, random ones, and the edges around the top degree
  function automatic int draw_len(int top);
    int pick;
    int len;
    pick = rng(8);
    if (pick >= 5 && top >= 0) begin
      len = top - 1 + int'(rng(3));
      return len < 0 ? 0 : (len > LEN_MAX ? LEN_MAX : len);
    end
    case (pick)
      0: return 868;
      1: return 1014;
      2: return 1015;
      3: return 1022;
      default: return rng(LEN_MAX + 1);
    endcase
  endfunction

  // Every syndrome word against a map of all patterns of weight 0 to 3
  task automatic build_sweep();
    int collisions, found, weight, top;
    int degs[3];
    int lens[$];
    collisions = bch_ref_map_build();
    if (collisions != 0) begin
      $display("ERROR syndrome map has %0d collisions", collisions);
      ref_errors++;
    end
    for (int syn = 0; syn < (1 << CGF_SW); syn++) begin
      found = bch_ref_map_lookup(syn, weight, degs[0], degs[1], degs[2]);
      top   = (found != 0 && weight > 0) ? degs[weight-1] : -1;
      lens  = '{CGF_Q - 1, CGF_Q / 2, 0, LEN_MAX, int'(rng(LEN_MAX + 1))};
      if (top >= 0) begin
        if (top > 0) lens.push_back(top - 1);
        lens.push_back(top);
        lens.push_back(top + 1);
      end
      foreach (lens[i]) begin
        if (found != 0)
          components.push_back(pattern_component(syn, lens[i], weight, degs, CATEGORY_SWEEP));
        else begin
          component_t c;
          c = ref_component(syn, lens[i], CATEGORY_SWEEP);
          if (!c.fail) begin
            $display("ERROR reference decodes syndrome %h that has no pattern", syn);
            ref_errors++;
          end
          c.fail = 1'b1;
          c.nerr = 2'd0;
          c.deg  = '0;
          components.push_back(c);
        end
      end
    end
  endtask

  task automatic build_random(int count);
    int pick, weight, syn, top;
    int degs[8];
    int low [3];
    for (int n = 0; n < count; n++) begin
      pick = rng(100);
      if (pick < 45) begin
        weight = rng(4);
        draw_pattern(weight, degs);
        syn = 0;
        for (int i = 0; i < weight; i++) syn ^= bch_ref_syn(degs[i]);
        top = weight > 0 ? degs[weight-1] : -1;
        for (int i = 0; i < 3; i++) low[i] = degs[i];
        components.push_back(pattern_component(syn, draw_len(top), weight, low, CATEGORY_LOW));
      end else if (pick < 75) begin
        weight = 4 + rng(5);
        draw_pattern(weight, degs);
        syn = 0;
        for (int i = 0; i < weight; i++) syn ^= bch_ref_syn(degs[i]);
        components.push_back(ref_component(syn, draw_len(degs[weight-1]), CATEGORY_HIGH));
      end else begin
        syn = rng(1 << CGF_SW);
        components.push_back(ref_component(syn, draw_len(-1), CATEGORY_RANDOM));
      end
    end
  endtask

  // Degrees from the solver give back the syndrome, lie within the length and increase
  function automatic bit plausible(component_t c, logic [1:0] nerr, logic [3*CGF_M-1:0] deg);
    int syn;
    int d[3];
    syn = 0;
    for (int i = 0; i < 3; i++) d[i] = int'(deg[i*CGF_M+:CGF_M]);
    for (int i = 0; i < int'(nerr); i++) begin
      if (d[i] > int'(c.len) || d[i] >= CGF_Q) return 0;
      if (i > 0 && d[i] <= d[i-1]) return 0;
      syn ^= bch_ref_syn(d[i]);
    end
    return syn == int'(c.syn);
  endfunction

`ifndef CGF_SMALL
  // Bit for bit against the C reference model
  task automatic model_check(int lane, component_t c, logic fail, logic [1:0] nerr,
                             logic [3*CGF_M-1:0] deg);
    int model_fail, model_nerr, d0, d1, d2;
    model_fail = cgf_dpi_bch_decode(int'(c.syn), int'(c.len), model_nerr, d0, d1, d2);
    model_checked++;
    if (fail !== (model_fail != 0) || nerr !== 2'(model_nerr) || deg !== pack_deg(d0, d1, d2)) begin
      if (model_errors < 10)
        $display(
            "ERROR cycle %0d lane %0d syn %h len %0d: got %b/%0d/%h, model %0d/%0d/%0d %0d %0d",
            cycle,
            lane,
            c.syn,
            c.len,
            fail,
            nerr,
            deg,
            model_fail,
            model_nerr,
            d0,
            d1,
            d2
        );
      model_errors++;
    end
  endtask
`endif

  task automatic check_outputs();
    flight_t head;
    component_t c;
    logic fail;
    logic [1:0] nerr;
    logic [3*CGF_M-1:0] deg;
    bit due;
    due = flight_q.size() > 0 && flight_q[0].issued == cycle - longint'(CGF_BCH_LAT);
    if (bch_out_valid !== due) begin
      $display("ERROR cycle %0d: bch_out_valid %b, expected %b", cycle, bch_out_valid, due);
      errors++;
    end
    if (!due) return;
    head = flight_q.pop_front();
    for (int lane = 0; lane < LANES; lane++) begin
      c = components[head.start+lane];
      fail = bch_out_fail[lane];
      nerr = bch_out_nerr[lane*2+:2];
      deg = bch_out_deg[lane*3*CGF_M+:3*CGF_M];
      checked++;
      category_count[c.category]++;
      if (!fail) begin
        category_success[c.category]++;
        if (c.kind <= 4) kind_success[c.kind]++;
        if (int'(c.category) == CATEGORY_HIGH) miscorrections++;
        if (!plausible(c, nerr, deg)) begin
          $display("ERROR cycle %0d lane %0d: returned pattern not valid for syn %h len %0d",
                   cycle, lane, c.syn, c.len);
          errors++;
        end
      end
`ifndef CGF_SMALL
      model_check(lane, c, fail, nerr, deg);
`endif
      if (fail !== c.fail || nerr !== c.nerr || deg !== c.deg) begin
        if (errors < 20)
          $display(
              "ERROR cycle %0d lane %0d syn %h len %0d: got %b/%0d/%h, expected %b/%0d/%h",
              cycle,
              lane,
              c.syn,
              c.len,
              fail,
              nerr,
              deg,
              c.fail,
              c.nerr,
              c.deg
          );
        errors++;
      end
    end
  endtask

  task automatic drive_group(int start);
    for (int lane = 0; lane < LANES; lane++) begin
      bch_in_syn[lane*CGF_SW+:CGF_SW] = components[start+lane].syn;
      bch_in_len[lane*CGF_M+:CGF_M]   = components[start+lane].len;
    end
    bch_in_valid = 1'b1;
    flight_q.push_back('{start: start, issued: cycle});
  endtask

  task automatic drive_garbage(logic valid);
    for (int lane = 0; lane < LANES; lane++) begin
      bch_in_syn[lane*CGF_SW+:CGF_SW] = CGF_SW'(rng(1 << CGF_SW));
      bch_in_len[lane*CGF_M+:CGF_M]   = CGF_M'(rng(LEN_MAX + 1));
    end
    bch_in_valid = valid;
  endtask

  int next;
  int reset_at[2];
  int reset_left;
  bit issue;
  int seed;
  int random_count;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", random_count)) random_count = 220_000;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    if (bch_ref_init(CGF_M) != 0) begin
      $display("FAIL tb_bch: no reference field for m = %0d", CGF_M);
      $fatal(1);
    end

    // Stimulus
`ifdef CGF_SMALL
    build_sweep();
`else
    build_random(random_count);
`endif
    while (components.size() % LANES != 0)
    components.push_back(ref_component(0, 0, CATEGORY_RANDOM));
    $display("tb_bch: GF(2^%0d), %0d lanes, %0d components, seed %0d", CGF_M, LANES,
             components.size(), seed);

    // Start in reset with garbage on the inputs
    reset_at[0] = components.size() / 3 / LANES * LANES;
    reset_at[1] = 2 * components.size() / 3 / LANES * LANES;
    next = 0;
    reset_left = 5;
    while (next < components.size() || flight_q.size() > 0) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // Reset in mid-traffic drops every group in flight, which we then issue again
      if (resets < 2 && next >= reset_at[resets] && reset_left == 0) begin
        rst_n = 1'b0;
        reset_left = 3;
        resets++;
        dropped += flight_q.size();
        if (flight_q.size() > 0) next = flight_q[0].start;
        flight_q.delete();
      end

      // Issue a group in the first cycle after reset, otherwise leave random gaps
      issue = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left > 0) begin
          drive_garbage(rng(2) == 1);
          continue;
        end
        rst_n = 1'b1;
        issue = 1'b1;
      end
      if (next < components.size() && (issue || rng(8) != 0)) begin
        drive_group(next);
        next += LANES;
      end else drive_garbage(1'b0);
    end

    repeat (CGF_BCH_LAT + 2) begin
      @(negedge clk);
      cycle++;
      check_outputs();
    end

    $display("tb_bch: %0d components checked, %0d groups dropped by %0d resets", checked, dropped,
             resets);
`ifdef CGF_SMALL
    $display("tb_bch: sweep %0d components, %0d decoded", category_count[CATEGORY_SWEEP],
             category_success[CATEGORY_SWEEP]);
`else
    $display("tb_bch: weight 0-3 %0d components, %0d decoded", category_count[CATEGORY_LOW],
             category_success[CATEGORY_LOW]);
    $display("tb_bch: weight 4-8 %0d components, %0d miscorrected", category_count[CATEGORY_HIGH],
             miscorrections);
    $display("tb_bch: random syndromes %0d components, %0d decoded",
             category_count[CATEGORY_RANDOM], category_success[CATEGORY_RANDOM]);
    $display("tb_bch: %0d components compared with the C model, %0d differ", model_checked,
             model_errors);
    if (model_checked != checked) begin
      $display("ERROR only %0d of %0d components compared with the C model", model_checked,
               checked);
      errors++;
    end
    errors += model_errors;
`endif
    $display("tb_bch: decoded by kind: zero %0d, one %0d, two %0d, three %0d, three with a = 0 %0d",
             kind_success[0], kind_success[1], kind_success[2], kind_success[3], kind_success[4]);

    // Every class of answer must have been seen
    if (kind_success[0] == 0 || kind_success[1] == 0 || kind_success[2] == 0 ||
        kind_success[3] == 0 || (CGF_Q % 3 == 0 && kind_success[4] == 0)) begin
      $display("ERROR a solution class was never exercised");
      errors++;
    end
    if (checked < components.size()) begin
      $display("ERROR only %0d of %0d components checked", checked, components.size());
      errors++;
    end

    if (errors == 0 && ref_errors == 0) begin
      $display("PASS tb_bch GF(2^%0d)", CGF_M);
      $finish;
    end else begin
      $display("FAIL tb_bch GF(2^%0d): %0d errors, %0d reference errors", CGF_M, errors,
               ref_errors);
      $fatal(1);
    end
  end

endmodule
