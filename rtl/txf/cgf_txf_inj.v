// Transmit error injector and its flipped-bit counter
module cgf_txf_inj (
    clk,
    rst_n,
    inj_valid_s4,
    inj_word_s4,
    inj_mfas_s4,
    inj_line_s4,
    cfg_inj_rand_en,
    cfg_inj_rand_thr,
    cfg_inj_mask_en,
    cfg_inj_mask_mfas,
    cfg_inj_mask_word,
    cfg_inj_mask,
    inj_valid_s5,
    inj_line_s5,
    sts_inj_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer INJ_LFSR_BITS = 16;
  localparam [INJ_LFSR_BITS-1:0] INJ_SEED = 16'hACE1;
  localparam integer INJ_POS_BITS = $clog2(CGF_WORD);
  localparam integer INJ_CHUNK = 32;
  localparam integer INJ_CHUNKS = CGF_WORD / INJ_CHUNK;
  localparam integer INJ_CHUNK_CW = $clog2(INJ_CHUNK) + 1;
  localparam integer INJ_SUM_CW = INJ_POS_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire inj_valid_s4;
  input wire [CGF_FWW-1:0] inj_word_s4;
  input wire [CGF_FWW-1:0] inj_mfas_s4;
  input wire [CGF_WORD-1:0] inj_line_s4;
  input wire cfg_inj_rand_en;
  input wire [INJ_LFSR_BITS-1:0] cfg_inj_rand_thr;
  input wire cfg_inj_mask_en;
  input wire [CGF_FWW-1:0] cfg_inj_mask_mfas;
  input wire [CGF_FWW-1:0] cfg_inj_mask_word;
  input wire [CGF_WORD-1:0] cfg_inj_mask;
  output reg inj_valid_s5;
  output reg [CGF_WORD-1:0] inj_line_s5;
  output reg [31:0] sts_inj_count;

  // LFSR x^16+x^14+x^13+x^11+1 stepped n times, as masks over the current state
  function automatic [INJ_LFSR_BITS*INJ_LFSR_BITS-1:0] inj_jump;
    input integer steps;
    integer t;
    integer i;
    reg [INJ_LFSR_BITS*INJ_LFSR_BITS-1:0] sym;
    reg [INJ_LFSR_BITS-1:0] fresh;
    begin
      for (i = 0; i < INJ_LFSR_BITS; i = i + 1)
      sym[i*INJ_LFSR_BITS+:INJ_LFSR_BITS] = {{(INJ_LFSR_BITS - 1) {1'b0}}, 1'b1} << i;
      for (t = 0; t < steps; t = t + 1) begin
        fresh = sym[15*INJ_LFSR_BITS+:INJ_LFSR_BITS] ^ sym[13*INJ_LFSR_BITS+:INJ_LFSR_BITS] ^
            sym[12*INJ_LFSR_BITS+:INJ_LFSR_BITS] ^ sym[10*INJ_LFSR_BITS+:INJ_LFSR_BITS];
        sym = {sym[(INJ_LFSR_BITS-1)*INJ_LFSR_BITS-1:0], fresh};
      end
      inj_jump = sym;
    end
  endfunction

  function automatic [INJ_LFSR_BITS-1:0] inj_apply;
    input [INJ_LFSR_BITS*INJ_LFSR_BITS-1:0] mat;
    input [INJ_LFSR_BITS-1:0] s;
    integer i;
    begin
      for (i = 0; i < INJ_LFSR_BITS; i = i + 1)
      inj_apply[i] = ^(mat[i*INJ_LFSR_BITS+:INJ_LFSR_BITS] & s);
    end
  endfunction

  localparam [INJ_LFSR_BITS*INJ_LFSR_BITS-1:0] INJ_HALF = inj_jump(INJ_LFSR_BITS);
  localparam [INJ_LFSR_BITS*INJ_LFSR_BITS-1:0] INJ_FULL = inj_jump(2 * INJ_LFSR_BITS);

  // Draws: the first 16 steps decide a hit, the next 16 give the bit position
  reg [INJ_LFSR_BITS-1:0] inj_lfsr_q;
  wire [INJ_LFSR_BITS-1:0] inj_draw;
  wire [INJ_LFSR_BITS-1:0] inj_next;
  wire inj_hit;
  wire inj_mask_hit;
  wire [CGF_WORD-1:0] inj_err;

  assign inj_draw = inj_apply(INJ_HALF, inj_lfsr_q);
  assign inj_next = inj_apply(INJ_FULL, inj_lfsr_q);
  assign inj_hit = cfg_inj_rand_en && inj_draw < cfg_inj_rand_thr;
  assign inj_mask_hit = cfg_inj_mask_en && inj_mfas_s4 == cfg_inj_mask_mfas &&
      inj_word_s4 == cfg_inj_mask_word;
  assign inj_err = ({{(CGF_WORD - 1) {1'b0}}, inj_hit} << inj_next[INJ_POS_BITS-1:0]) ^
      (inj_mask_hit ? cfg_inj_mask : {CGF_WORD{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_lfsr_q <= INJ_SEED;
    else if (inj_valid_s4) inj_lfsr_q <= inj_next;
  end

  reg [CGF_WORD-1:0] inj_err_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inj_valid_s5 <= 1'b0;
    else inj_valid_s5 <= inj_valid_s4;
  end

  always @(posedge clk) begin
    inj_line_s5 <= inj_line_s4 ^ inj_err;
    inj_err_s5  <= inj_err;
  end

  // Flipped bits, counted over two stages
  reg inj_valid_s6;
  reg [INJ_CHUNKS*INJ_CHUNK_CW-1:0] inj_part;
  reg [INJ_CHUNKS*INJ_CHUNK_CW-1:0] inj_part_s6;
  reg [INJ_SUM_CW-1:0] inj_sum;
  reg [INJ_SUM_CW-1:0] inj_sum_s7;
  integer chunk;
  integer b;
  integer part;

  always @(*) begin
    for (chunk = 0; chunk < INJ_CHUNKS; chunk = chunk + 1) begin
      inj_part[chunk*INJ_CHUNK_CW+:INJ_CHUNK_CW] = {INJ_CHUNK_CW{1'b0}};
      for (b = 0; b < INJ_CHUNK; b = b + 1)
      inj_part[chunk*INJ_CHUNK_CW+:INJ_CHUNK_CW] = inj_part[chunk*INJ_CHUNK_CW+:INJ_CHUNK_CW] +
          {{(INJ_CHUNK_CW - 1) {1'b0}}, inj_err_s5[chunk*INJ_CHUNK+b]};
    end
  end

  always @(*) begin
    inj_sum = {INJ_SUM_CW{1'b0}};
    for (part = 0; part < INJ_CHUNKS; part = part + 1)
    inj_sum = inj_sum + {{(INJ_SUM_CW - INJ_CHUNK_CW) {1'b0}},
                         inj_part_s6[part*INJ_CHUNK_CW+:INJ_CHUNK_CW]};
  end

  always @(posedge clk) begin
    inj_part_s6 <= inj_part;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_valid_s6 <= 1'b0;
      inj_sum_s7   <= {INJ_SUM_CW{1'b0}};
    end else begin
      inj_valid_s6 <= inj_valid_s5;
      inj_sum_s7   <= inj_valid_s6 ? inj_sum : {INJ_SUM_CW{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sts_inj_count <= 32'd0;
    else sts_inj_count <= sts_inj_count + {{(32 - INJ_SUM_CW) {1'b0}}, inj_sum_s7};
  end

endmodule
