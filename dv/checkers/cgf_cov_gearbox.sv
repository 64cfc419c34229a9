// Gearbox cover points of the terminal testbench: both arrival span limits and both jitter ends
module cgf_cov_gearbox (
    input logic clk,
    input int jitter,
    input longint tx_early,
    input longint tx_late,
    input longint rx_early,
    input longint rx_late,
    input int latency_min,
    input int latency_max
);

  `include "cgf_sched.vh"

  // The testbench measures every block latency, which is D_RX less the block's arrival span, so the
  // shortest span (4,366 cycles) gives the longest latency and the longest span (4,485) the shortest
  C7_shortest_span : cover property (@(posedge clk) $rose(latency_max == CGF_D_RX - 4366));
  C7_longest_span : cover property (@(posedge clk) $rose(latency_min == CGF_D_RX - 4485));

  // A word placed exactly J early or late, counted by the gearbox of each direction
  C7_rx_minus_32 : cover property (@(posedge clk) jitter == CGF_JITTER && rx_early != $past(rx_early));
  C7_rx_plus_32 : cover property (@(posedge clk) jitter == CGF_JITTER && rx_late != $past(rx_late));
  C7_tx_minus_32 : cover property (@(posedge clk) jitter == CGF_JITTER && tx_early != $past(tx_early));
  C7_tx_plus_32 : cover property (@(posedge clk) jitter == CGF_JITTER && tx_late != $past(tx_late));

endmodule

// The gearboxes are created after time zero, so their counters read as zero until then
bind tb_cgf_term cgf_cov_gearbox u_cov_gearbox (
    .clk        (clk),
    .jitter     (jitter),
    .tx_early   (tx_gearbox != null ? tx_gearbox.early_words : 64'd0),
    .tx_late    (tx_gearbox != null ? tx_gearbox.late_words : 64'd0),
    .rx_early   (rx_gearbox != null ? rx_gearbox.early_words : 64'd0),
    .rx_late    (rx_gearbox != null ? rx_gearbox.late_words : 64'd0),
    .latency_min(latency_min),
    .latency_max(latency_max)
);
