// RS(255,239) encoder of the 16 interleaved codewords of every frame row. The info words from
// the framer are regrouped into frame row windows, and two remainder accumulators (even and odd
// frame rows) take one window per cycle. A frame row's parity is read from its accumulator
// until the accumulator starts the frame row after next, and a read in the cycle of the last
// window takes the remainder as it is being written, so the parity is readable one cycle after
// the info word that holds lane 238. The window flags of a word are decoded from the index of
// the word before it, so the index decode stays out of the remainder step.
module cgf_rs_enc (
    clk,
    txf_info_valid,
    txf_info_data,
    txf_info_index,
    txf_par_rd,
    txf_par_fec,
    rs_enc_data
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"

  localparam integer ENC_HELD = CGF_WORD - CGF_LANE;
  localparam [CGF_IWW-1:0] ENC_FRAME_WORDS = CGF_FRAME_INFO_WORDS[CGF_IWW-1:0];

  input wire clk;
  input wire txf_info_valid;
  input wire [CGF_WORD-1:0] txf_info_data;
  input wire [CGF_IWW-1:0] txf_info_index;
  input wire txf_par_rd;
  input wire [2:0] txf_par_fec;
  output reg [CGF_WORD-1:0] rs_enc_data;

  // Window flags of the next info word in index order
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] enc_next_frame;
  wire [1:0] enc_next_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] enc_next_act;
  wire [1:0] enc_next_first;
  wire [1:0] enc_next_high;

  cgf_rs_win u_win (
      .rs_win_index(txf_info_index + 1'b1),
      .rs_win_frame(enc_next_frame),
      .rs_win_act  (enc_next_act),
      .rs_win_first(enc_next_first),
      .rs_win_last (enc_next_last),
      .rs_win_high (enc_next_high)
  );

  reg [1:0] enc_pred_act;
  reg [1:0] enc_pred_first;
  reg [1:0] enc_pred_high;

  always @(posedge clk) begin
    if (txf_info_valid) begin
      enc_pred_act   <= enc_next_act;
      enc_pred_first <= enc_next_first;
      enc_pred_high  <= enc_next_high;
    end
  end

  // Frame start
  reg enc_frame_start;
  integer f;

  always @* begin
    enc_frame_start = 1'b0;
    for (f = 0; f < CGF_BLK_FRAMES; f = f + 1)
    if (txf_info_index == ENC_FRAME_WORDS * f[CGF_IWW-1:0]) enc_frame_start = 1'b1;
  end

  // A word that does not follow the one before it (after a reset or a transmit slip) is always a
  // frame start, so we force the flags of frame word 0 there. They open frame row 0 in
  // accumulator 0 and leave accumulator 1 alone. The same covers word 0 after word 1911 of a
  // block, whose registered flags were decoded from index 1912.
  wire [1:0] enc_act = {enc_pred_act[1] && !enc_frame_start, enc_pred_act[0] || enc_frame_start};
  wire [1:0] enc_first = {
    enc_pred_first[1] && !enc_frame_start, enc_pred_first[0] || enc_frame_start
  };
  wire [1:0] enc_high = enc_pred_high & {2{!enc_frame_start}};

  // The last three lanes of the previous info word
  reg [ENC_HELD-1:0] enc_prev;

  always @(posedge clk) begin
    if (txf_info_valid) enc_prev <= txf_info_data[ENC_HELD-1:0];
  end

  // Shifts 1 and 3 for frame rows 0 and 2, 2 and 0 for frame rows 1 and 3
  wire [CGF_WORD-1:0] enc_shift1 = {enc_prev[0+:CGF_LANE], txf_info_data[CGF_WORD-1:CGF_LANE]};
  wire [CGF_WORD-1:0] enc_shift2 = {enc_prev[0+:2*CGF_LANE], txf_info_data[CGF_WORD-1:2*CGF_LANE]};
  wire [CGF_WORD-1:0] enc_shift3 = {enc_prev[0+:3*CGF_LANE], txf_info_data[CGF_WORD-1:3*CGF_LANE]};
  wire [CGF_WORD-1:0] enc_win0 = enc_high[0] ? enc_shift3 : enc_shift1;
  wire [CGF_WORD-1:0] enc_win1 = enc_high[1] ? txf_info_data : enc_shift2;

  // Remainder accumulators
  reg [CGF_RS_STATE-1:0] enc_rem0;
  reg [CGF_RS_STATE-1:0] enc_rem1;
  wire [CGF_RS_STATE-1:0] enc_step0;
  wire [CGF_RS_STATE-1:0] enc_step1;

  cgf_rs_step #(
      .ENCODE(1)
  ) u_step0 (
      .rs_step_state(enc_rem0),
      .rs_step_word (enc_win0),
      .rs_step_keep ({{(CGF_WLANES - 1) {1'b1}}, !enc_first[0]}),
      .rs_step_load (enc_first[0]),
      .rs_step_next (enc_step0)
  );

  cgf_rs_step #(
      .ENCODE(1)
  ) u_step1 (
      .rs_step_state(enc_rem1),
      .rs_step_word (enc_win1),
      .rs_step_keep ({{(CGF_WLANES - 1) {1'b1}}, !enc_first[1]}),
      .rs_step_load (enc_first[1]),
      .rs_step_next (enc_step1)
  );

  wire [CGF_RS_STATE-1:0] enc_next0 = txf_info_valid && enc_act[0] ? enc_step0 : enc_rem0;
  wire [CGF_RS_STATE-1:0] enc_next1 = txf_info_valid && enc_act[1] ? enc_step1 : enc_rem1;

  always @(posedge clk) begin
    enc_rem0 <= enc_next0;
    enc_rem1 <= enc_next1;
  end

  // Parity read, odd frame row in bit 2 and FEC word in bits 1:0
  wire [CGF_RS_STATE-1:0] enc_rd_rem = txf_par_fec[2] ? enc_next1 : enc_next0;
  wire [1:0] enc_rd_word = txf_par_fec[1:0];
  reg [CGF_WORD-1:0] enc_rd_data;
  integer b;
  integer k;

  always @* begin
    for (b = 0; b < CGF_RS_WAYS; b = b + 1) begin
      for (k = 0; k < CGF_WLANES; k = k + 1) begin
        enc_rd_data[CGF_WORD-CGF_RS_M-CGF_LANE*k-CGF_RS_M*b+:CGF_RS_M] =
            enc_rd_rem[CGF_RS_CW*b+CGF_RS_M*(CGF_RS_NSYM-1-CGF_WLANES*enc_rd_word-k)+:CGF_RS_M];
      end
    end
  end

  always @(posedge clk) begin
    if (txf_par_rd) rs_enc_data <= enc_rd_data;
  end

endmodule
