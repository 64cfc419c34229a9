// Frame row windows of an info word. We regroup the info lanes of each frame row into 60
// windows of four lanes, the last one ending exactly on lane 238, so the first window carries
// one unused lane. Window w of a frame row with shift h is lanes 4w-h to 4w+3-h of the frame,
// the top h lanes coming from the previous info word. Even frame rows go to accumulator 0 and
// odd ones to accumulator 1, and only frame rows 2 and 3 share a word (frame word 179).
module cgf_rs_win (
    rs_win_index,
    rs_win_frame,
    rs_win_act,
    rs_win_first,
    rs_win_last,
    rs_win_high
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"

  // Last window and shift of frame row r
  function automatic integer win_last;
    input integer r;
    begin
      win_last = (CGF_INFO_LANES * (r + 1) + CGF_WLANES - 1) / CGF_WLANES - 1;
    end
  endfunction

  localparam integer WIN_END0 = win_last(0);
  localparam integer WIN_END1 = win_last(1);
  localparam integer WIN_END2 = win_last(2);
  localparam integer WIN_END3 = win_last(3);
  localparam integer WIN_START1 = WIN_END1 - CGF_RS_WINDOWS + 1;
  localparam integer WIN_START2 = WIN_END2 - CGF_RS_WINDOWS + 1;
  localparam integer WIN_START3 = WIN_END3 - CGF_RS_WINDOWS + 1;
  localparam [CGF_RS_FWW-1:0] WIN_LAST0 = WIN_END0[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_LAST1 = WIN_END1[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_LAST2 = WIN_END2[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_LAST3 = WIN_END3[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_FIRST0 = {CGF_RS_FWW{1'b0}};
  localparam [CGF_RS_FWW-1:0] WIN_FIRST1 = WIN_START1[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_FIRST2 = WIN_START2[CGF_RS_FWW-1:0];
  localparam [CGF_RS_FWW-1:0] WIN_FIRST3 = WIN_START3[CGF_RS_FWW-1:0];
  localparam integer WIN_FW = 3;

  input wire [CGF_IWW-1:0] rs_win_index;
  output reg [WIN_FW-1:0] rs_win_frame;
  output wire [1:0] rs_win_act;
  output wire [1:0] rs_win_first;
  output wire [1:0] rs_win_last;
  output wire [1:0] rs_win_high;

  // Frame of the block and word of the frame, the word fits in 8 bits
  reg [CGF_IWW-1:0] win_base;
  reg [WIN_FW-1:0] win_frame;
  integer f;
  // Only the low bits of this scratch value are compared
  /* verilator lint_off UNUSEDSIGNAL */
  integer base;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    win_frame = {WIN_FW{1'b0}};
    win_base  = {CGF_IWW{1'b0}};
    for (f = 1; f < CGF_BLK_FRAMES; f = f + 1) begin
      base = f * CGF_FRAME_INFO_WORDS;
      if (rs_win_index >= base[CGF_IWW-1:0]) begin
        win_frame = f[WIN_FW-1:0];
        win_base  = base[CGF_IWW-1:0];
      end
    end
    rs_win_frame = win_frame;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CGF_IWW-1:0] win_offset = rs_win_index - win_base;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CGF_RS_FWW-1:0] win_word = win_offset[CGF_RS_FWW-1:0];

  // Row of each accumulator
  wire win_row0 = win_word <= WIN_LAST0;
  wire win_row1 = win_word >= WIN_FIRST1 && win_word <= WIN_LAST1;
  wire win_row2 = win_word >= WIN_FIRST2 && win_word <= WIN_LAST2;
  wire win_row3 = win_word >= WIN_FIRST3;

  assign rs_win_act = {win_row1 || win_row3, win_row0 || win_row2};
  assign rs_win_high = {win_row3, win_row2};
  assign rs_win_first = {
    win_word == WIN_FIRST1 || win_word == WIN_FIRST3,
    win_word == WIN_FIRST0 || win_word == WIN_FIRST2
  };
  assign rs_win_last = {
    win_word == WIN_LAST1 || win_word == WIN_LAST3, win_word == WIN_LAST0 || win_word == WIN_LAST2
  };

endmodule
