// Reset cover points: each reset alone with a block arriving, in decode and in readout, and a
// transfer in the first cycle after each reset
module cgf_cov_core (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic rx_line_valid,
    input logic info_valid,
    input logic decoding,
    input logic readout,
    input logic psel,
    input logic s_axis_tvalid
);

  // The resets are sampled on the clock, so a fall shows at the first edge with the reset low
  logic info_q;
  logic decoding_q;
  logic readout_q;

  always_ff @(posedge clk) begin
    info_q <= info_valid;
    decoding_q <= decoding;
    readout_q <= readout;
  end

  C8_rst_alone_info : cover property (@(posedge clk) $fell(rst_n) && presetn && info_q);
  C8_rst_alone_decode : cover property (@(posedge clk) $fell(rst_n) && presetn && decoding_q);
  C8_rst_alone_readout : cover property (@(posedge clk) $fell(rst_n) && presetn && readout_q);
  C8_preset_alone_traffic : cover property (@(posedge clk) $fell(presetn) && rst_n && info_q && readout_q);

  C9_line_after_rst : cover property (@(posedge clk) $rose(rst_n) && rx_line_valid);
  C9_client_after_rst : cover property (@(posedge clk) $rose(rst_n) && s_axis_tvalid);
  C9_apb_after_preset : cover property (@(posedge clk) $rose(presetn) && psel);

endmodule

bind cgf_core cgf_cov_core u_cov_core (
    .clk          (clk),
    .rst_n        (rst_n),
    .presetn      (presetn),
    .rx_line_valid(rx_line_valid),
    .info_valid   (u_rxa.rxa_info_valid),
    .decoding     (u_itr.itr_busy),
    .readout      (m_axis_tvalid),
    .psel         (psel),
    .s_axis_tvalid(s_axis_tvalid)
);
