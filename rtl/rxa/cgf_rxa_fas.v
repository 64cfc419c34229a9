// FAS search and frame state. Each line word is joined with the one before it, and FAS
// is compared at every one of the 512 shifts of that window. While hunting we take the
// lowest exact match and restart the frame there. Presync and sync only count the wrong
// FAS bits at the current shift in frame word 0 (presync needs none, sync allows up to
// CGF_FAS_TOL). The frame word count flies on in every state, so a hunt without a hit
// keeps the last frame position.
module cgf_rxa_fas (
    clk,
    rst_n,
    rx_line_valid,
    rx_line_data,
    rxa_valid_s3,
    rxa_window_s3,
    rxa_shift_s3,
    rxa_fword_s3,
    rxa_sync_s3
);

  `include "cgf_frame.vh"

  localparam integer SHIFT_W = 9;
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_HUNT = 2'd0;
  localparam [STATE_W-1:0] ST_PRESYNC = 2'd1;
  localparam [STATE_W-1:0] ST_SYNC = 2'd2;
  localparam integer ERR_W = 3;
  localparam [ERR_W-1:0] ERR_OOF = 3'd4;
  localparam integer FWORD_LAST_I = CGF_FRAME_WORDS - 1;
  localparam [CGF_FWW-1:0] FWORD_LAST = FWORD_LAST_I[CGF_FWW-1:0];
  localparam integer GROUP_BITS = 6;
  localparam integer GROUPS = CGF_FAS_BITS / GROUP_BITS;
  localparam integer GROUP_W = 3;
  localparam integer WRONG_W = 6;
  localparam [WRONG_W-1:0] FAS_TOL = CGF_FAS_TOL[WRONG_W-1:0];
  localparam integer FAS_LOW_I = CGF_WORD - CGF_FAS_BITS;
  localparam [SHIFT_W:0] FAS_LOW = FAS_LOW_I[SHIFT_W:0];

  input wire clk;
  input wire rst_n;
  input wire rx_line_valid;
  input wire [CGF_WORD-1:0] rx_line_data;
  output reg rxa_valid_s3;
  output reg [2*CGF_WORD-1:0] rxa_window_s3;
  output reg [SHIFT_W-1:0] rxa_shift_s3;
  output reg [CGF_FWW-1:0] rxa_fword_s3;
  output wire rxa_sync_s3;

  // Stage 1: input word and the one before it
  reg rxa_valid_s1;
  reg rxa_seen_q;
  reg rxa_prev_ok_s1;
  reg [CGF_WORD-1:0] rxa_cur_s1;
  reg [CGF_WORD-1:0] rxa_prev_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxa_valid_s1   <= 1'b0;
      rxa_seen_q     <= 1'b0;
      rxa_prev_ok_s1 <= 1'b0;
    end else begin
      rxa_valid_s1 <= rx_line_valid;
      if (rx_line_valid) begin
        rxa_seen_q     <= 1'b1;
        rxa_prev_ok_s1 <= rxa_seen_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_line_valid) begin
      rxa_cur_s1  <= rx_line_data;
      rxa_prev_s1 <= rxa_cur_s1;
    end
  end

  // Stage 2: FAS match at every shift
  // Shift o takes o bits from the previous word. The first word after reset has no
  // valid previous word, so only shift 0 may match there.
  wire [2*CGF_WORD-1:0] window_s1 = {rxa_prev_s1, rxa_cur_s1};
  wire [CGF_WORD-1:0] match_s1;
  reg rxa_valid_s2;
  reg [CGF_WORD-1:0] rxa_match_s2;
  reg [2*CGF_WORD-1:0] rxa_window_s2;

  genvar o;
  generate
    for (o = 0; o < CGF_WORD; o = o + 1) begin : g_match
      if (o == 0) begin : g_first
        assign match_s1[o] = window_s1[CGF_WORD-1+o-:CGF_FAS_BITS] == CGF_FAS;
      end else begin : g_rest
        assign match_s1[o] = rxa_prev_ok_s1 && window_s1[CGF_WORD-1+o-:CGF_FAS_BITS] == CGF_FAS;
      end
    end
  endgenerate

  // Wrong FAS bits at the locked shift, counted per group
  function [GROUP_W-1:0] group_ones;
    input [GROUP_BITS-1:0] bits;
    integer i;
    begin
      group_ones = {GROUP_W{1'b0}};
      for (i = 0; i < GROUP_BITS; i = i + 1) begin
        group_ones = group_ones + {{(GROUP_W - 1) {1'b0}}, bits[i]};
      end
    end
  endfunction

  // The shift is read while the previous word may still be in stage 2. It only moves on a
  // hunt hit, and the next frame word 0 is a frame later, so the early read is safe.
  wire [  CGF_FAS_BITS-1:0] fas_seen_s1 = window_s1[{1'b0, rxa_shift_s3}+FAS_LOW+:CGF_FAS_BITS];
  wire [  CGF_FAS_BITS-1:0] fas_diff_s1 = fas_seen_s1 ^ CGF_FAS;
  wire [GROUPS*GROUP_W-1:0] fas_wrong_s1;
  reg  [GROUPS*GROUP_W-1:0] rxa_fas_wrong_s2;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign fas_wrong_s1[g*GROUP_W+:GROUP_W] = group_ones(fas_diff_s1[g*GROUP_BITS+:GROUP_BITS]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rxa_valid_s2 <= 1'b0;
    else rxa_valid_s2 <= rxa_valid_s1;
  end

  always @(posedge clk) begin
    rxa_match_s2     <= match_s1;
    rxa_window_s2    <= window_s1;
    rxa_fas_wrong_s2 <= fas_wrong_s1;
  end

  // Lowest matching shift, as a binary tree with leaf 512+o for shift o
  wire [2*CGF_WORD-1:1] tree_hit;
  wire [SHIFT_W-1:0] tree_shift[1:2*CGF_WORD-1];

  genvar n;
  generate
    for (n = 1; n < 2 * CGF_WORD; n = n + 1) begin : g_tree
      if (n >= CGF_WORD) begin : g_leaf
        assign tree_hit[n] = rxa_match_s2[n-CGF_WORD];
        localparam integer LEAF_SHIFT = n - CGF_WORD;
        assign tree_shift[n] = LEAF_SHIFT[SHIFT_W-1:0];
      end else begin : g_node
        assign tree_hit[n]   = tree_hit[2*n] | tree_hit[2*n+1];
        assign tree_shift[n] = tree_hit[2*n] ? tree_shift[2*n] : tree_shift[2*n+1];
      end
    end
  endgenerate

  wire hunt_hit = tree_hit[1];
  wire [SHIFT_W-1:0] hunt_shift = tree_shift[1];

  // Stage 3: frame state, shift and frame word
  reg [STATE_W-1:0] rxa_state_q;
  reg [ERR_W-1:0] rxa_err_q;

  wire [CGF_FWW-1:0] fword_next = (rxa_fword_s3 == FWORD_LAST) ? {CGF_FWW{1'b0}} : rxa_fword_s3 + 1'b1;
  wire fas_due = fword_next == {CGF_FWW{1'b0}};

  // FAS check at the locked shift
  function [WRONG_W-1:0] wrong_sum;
    input [GROUPS*GROUP_W-1:0] counts;
    integer i;
    begin
      wrong_sum = {WRONG_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        wrong_sum = wrong_sum + {{(WRONG_W - GROUP_W) {1'b0}}, counts[i*GROUP_W+:GROUP_W]};
      end
    end
  endfunction

  wire [WRONG_W-1:0] fas_wrong = wrong_sum(rxa_fas_wrong_s2);
  wire fas_exact = fas_wrong == {WRONG_W{1'b0}};
  wire fas_good = fas_wrong <= FAS_TOL;

  reg [STATE_W-1:0] state_d;
  reg [ERR_W-1:0] err_d;
  reg restart;

  always @* begin
    state_d = rxa_state_q;
    err_d   = rxa_err_q;
    restart = 1'b0;
    case (rxa_state_q)
      ST_HUNT: begin
        if (hunt_hit) begin
          restart = 1'b1;
          state_d = ST_PRESYNC;
        end
      end
      ST_PRESYNC: begin
        if (fas_due) begin
          state_d = fas_exact ? ST_SYNC : ST_HUNT;
          err_d   = {ERR_W{1'b0}};
        end
      end
      default: begin
        if (fas_due) begin
          if (fas_good) begin
            err_d = {ERR_W{1'b0}};
          end else if (rxa_err_q == ERR_OOF) begin
            err_d   = {ERR_W{1'b0}};
            state_d = ST_HUNT;
          end else begin
            err_d = rxa_err_q + 1'b1;
          end
        end
      end
    endcase
  end

  // After reset the first word is frame word 0 at shift 0
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxa_valid_s3 <= 1'b0;
      rxa_state_q  <= ST_HUNT;
      rxa_err_q    <= {ERR_W{1'b0}};
      rxa_shift_s3 <= {SHIFT_W{1'b0}};
      rxa_fword_s3 <= FWORD_LAST;
    end else begin
      rxa_valid_s3 <= rxa_valid_s2;
      if (rxa_valid_s2) begin
        rxa_state_q  <= state_d;
        rxa_err_q    <= err_d;
        rxa_fword_s3 <= restart ? {CGF_FWW{1'b0}} : fword_next;
        if (restart) rxa_shift_s3 <= hunt_shift;
      end
    end
  end

  always @(posedge clk) begin
    rxa_window_s3 <= rxa_window_s2;
  end

  assign rxa_sync_s3 = rxa_state_q == ST_SYNC;

endmodule
