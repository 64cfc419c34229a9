// Receive cover points: aligner states, multiframe wrap and the mode vote
module cgf_cov_rxa (
    input logic clk,
    input logic rst_n,
    input logic [1:0] fas_state,
    input logic sts_oof,
    input logic sts_lof,
    input logic sts_oom,
    input logic mf_have,
    input logic [7:0] mfas,
    input logic [1:0] slot,
    input logic vote,
    input logic agreed,
    input logic [7:0] winner,
    input logic [7:0] frame_ok,
    input logic [7:0] ann[8],
    input logic mode_rs
);

  // Frames in sync whose byte differs from the agreed one
  logic [7:0] dissent;

  always_comb begin
    for (int i = 0; i < 8; i++) dissent[i] = frame_ok[i] && ann[i] != winner;
  end

  // Aligner states and alarms
  C1_hunt : cover property (@(posedge clk) disable iff (!rst_n) fas_state == 2'd0);
  C1_presync : cover property (@(posedge clk) disable iff (!rst_n) fas_state == 2'd1);
  C1_sync : cover property (@(posedge clk) disable iff (!rst_n) fas_state == 2'd2);
  C1_oof : cover property (@(posedge clk) disable iff (!rst_n) $rose(sts_oof));
  C1_lof : cover property (@(posedge clk) disable iff (!rst_n) $rose(sts_lof));
  C1_oom : cover property (@(posedge clk) disable iff (!rst_n) $rose(sts_oom));

  // The slot counter runs on across MFAS 255 to 0
  C6_mfas_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      mf_have && $past(mf_have) && $past(mfas) == 8'hff && mfas == 8'h00 && slot != $past(slot));

  // Receive mode changes and a vote won with errored bytes among the frames in sync
  C13_rx_to_rs : cover property (@(posedge clk) disable iff (!rst_n) $rose(mode_rs));
  C13_rx_to_sf : cover property (@(posedge clk) disable iff (!rst_n) $fell(mode_rs));
  C13_vote_errored : cover property (@(posedge clk) disable iff (!rst_n) vote && agreed && dissent != 0);

endmodule

bind cgf_rxa cgf_cov_rxa u_cov_rxa (
    .clk      (clk),
    .rst_n    (rst_n),
    .fas_state(u_fas.rxa_state_q),
    .sts_oof  (u_unpack.sts_oof),
    .sts_lof  (u_unpack.sts_lof),
    .sts_oom  (u_unpack.sts_oom),
    .mf_have  (u_unpack.rxa_mf_have_q),
    .mfas     (u_unpack.rxa_mfas_q),
    .slot     (u_unpack.rxa_slot_q),
    .vote     (u_mode.mode_vote_q),
    .agreed   (u_mode.agreed),
    .winner   (u_mode.winner),
    .frame_ok (u_mode.mode_ok_q),
    .ann      (u_mode.mode_ann_q),
    .mode_rs  (u_mode.mode_rs_q)
);
