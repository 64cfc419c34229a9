// Descrambler key, one line word per call
module cgf_rxa_scr (
    scr_state,
    scr_frame_start,
    scr_key,
    scr_next
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SCR_W = 16;

  input wire [SCR_W-1:0] scr_state;
  input wire scr_frame_start;
  output wire [CGF_WORD-1:0] scr_key;
  output wire [SCR_W-1:0] scr_next;

  cgf_scr_key u_key (
      .scr_state      (scr_state),
      .scr_frame_start(scr_frame_start),
      .scr_key        (scr_key),
      .scr_next       (scr_next)
  );

endmodule
