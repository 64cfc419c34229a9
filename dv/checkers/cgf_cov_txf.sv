// Transmit cover points: client underrun, early frame start, discarded words and mode changes
module cgf_cov_txf (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic info_here,
    input logic take,
    input logic slot0,
    input logic tvalid,
    input logic tuser,
    input logic drop,
    input logic mode_rs
);

  C10_underrun : cover property (@(posedge clk) disable iff (!rst_n) req && info_here && !take);
  C10_early_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n) req && info_here && !slot0 && tvalid && tuser);
  C10_discard : cover property (@(posedge clk) disable iff (!rst_n) drop);

  C13_tx_to_rs : cover property (@(posedge clk) disable iff (!rst_n) $rose(mode_rs));
  C13_tx_to_sf : cover property (@(posedge clk) disable iff (!rst_n) $fell(mode_rs));

endmodule

bind cgf_txf cgf_cov_txf u_cov_txf (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (txf_req),
    .info_here(txf_info_here),
    .take     (txf_take),
    .slot0    (txf_slot0),
    .tvalid   (s_axis_tvalid),
    .tuser    (s_axis_tuser[0]),
    .drop     (txf_drop),
    .mode_rs  (sts_fec_mode_tx)
);
