// Two-stage lookup of many bits of a 1024-bit row table, for the marks and the clean snapshot.
module cgf_rvt_lookup #(
    parameter integer COUNT = 48
) (
    clk,
    rvt_lut_table,
    rvt_lut_index,
    rvt_lut_bit_l1
);

  `include "cgf_code.vh"

  localparam integer LoW = CGF_RW / 2;
  localparam integer HiW = CGF_RW - LoW;
  localparam integer WordW = 1 << LoW;
  localparam integer Words = 1 << HiW;

  input wire clk;
  input wire [CGF_GRID-1:0] rvt_lut_table;
  input wire [COUNT*CGF_RW-1:0] rvt_lut_index;
  output reg [COUNT-1:0] rvt_lut_bit_l1;

  // Word pick, registered
  reg [COUNT*WordW-1:0] rvt_lut_word_l1;
  reg [  COUNT*LoW-1:0] rvt_lut_low_l1;

  always @(posedge clk) begin : word_pick
    integer n;
    integer w;
    reg [CGF_RW-1:0] index;
    for (n = 0; n < COUNT; n = n + 1) begin
      index = rvt_lut_index[n*CGF_RW+:CGF_RW];
      for (w = 0; w < Words; w = w + 1) begin
        if (index[CGF_RW-1:LoW] == w[HiW-1:0])
          rvt_lut_word_l1[n*WordW+:WordW] <= rvt_lut_table[w*WordW+:WordW];
      end
      rvt_lut_low_l1[n*LoW+:LoW] <= index[LoW-1:0];
    end
  end

  // Bit pick
  always @* begin : bit_pick
    integer n;
    reg [WordW-1:0] word;
    for (n = 0; n < COUNT; n = n + 1) begin
      word = rvt_lut_word_l1[n*WordW+:WordW];
      rvt_lut_bit_l1[n] = word[rvt_lut_low_l1[n*LoW+:LoW]];
    end
  end

endmodule
