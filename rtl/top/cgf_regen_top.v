// Regenerator build: the shared core with its readout feeding the framer, line ports only.
// The transmit request is the receive line valid delayed so that every word leaves D_REGEN
// cycles after it arrived, and the framer follows the receive frame and MFAS at each readout
// frame start. Words that arrived out of frame are sent as ODU-AIS.
module cgf_regen_top (
    clk,
    rst_n,
    presetn,
    pm_tick,
    rx_line_valid,
    rx_line_data,
    tx_line_valid,
    tx_line_data,
    fec_follow,
    psel,
    penable,
    paddr,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "cgf_frame.vh"

  parameter integer CGF_LOF_FRAMES = 2568;

  localparam integer APB_AW = 12;
  localparam integer APB_DW = 32;

  input wire clk;
  input wire rst_n;
  input wire presetn;
  input wire pm_tick;

  input wire rx_line_valid;
  input wire [CGF_WORD-1:0] rx_line_data;

  output wire tx_line_valid;
  output wire [CGF_WORD-1:0] tx_line_data;

  input wire fec_follow;

  input wire psel;
  input wire penable;
  input wire [APB_AW-1:0] paddr;
  input wire pwrite;
  input wire [APB_DW-1:0] pwdata;
  input wire [APB_DW/8-1:0] pstrb;
  input wire [2:0] pprot;
  output wire [APB_DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  localparam integer BLK_W = 5;
  localparam integer USER_W = 3;

  // Core taps and the link back into the framer
  wire core_rst_n;
  wire core_rx_valid;
  wire core_info_valid;
  wire core_info_sof;
  wire [CGF_IWW-1:0] core_info_index;
  wire [BLK_W-1:0] core_info_blk;
  wire core_info_rs;
  wire buf_out_valid;
  wire [CGF_WORD-1:0] buf_out_data;
  wire [USER_W-1:0] buf_out_user;
  wire rgn_tx_req;
  wire rgn_s_tvalid;
  wire [CGF_WORD-1:0] rgn_s_tdata;
  wire [0:0] rgn_s_tuser;
  wire [CGF_FWW-1:0] rgn_mfas;
  wire rgn_rs;

  // Every readout word is offered at its own slot, so the ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire rgn_s_tready;
  /* verilator lint_on UNUSEDSIGNAL */

  cgf_core #(
      .CGF_LOF_FRAMES(CGF_LOF_FRAMES)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .pm_tick        (pm_tick),
      .rx_line_valid  (rx_line_valid),
      .rx_line_data   (rx_line_data),
      .tx_line_req    (rgn_tx_req),
      .tx_line_valid  (tx_line_valid),
      .tx_line_data   (tx_line_data),
      .s_axis_tvalid  (rgn_s_tvalid),
      .s_axis_tready  (rgn_s_tready),
      .s_axis_tdata   (rgn_s_tdata),
      .s_axis_tuser   (rgn_s_tuser),
      .m_axis_tvalid  (buf_out_valid),
      .m_axis_tdata   (buf_out_data),
      .m_axis_tuser   (buf_out_user),
      .psel           (psel),
      .penable        (penable),
      .paddr          (paddr),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .rgn_slave      (1'b1),
      .rgn_mfas       (rgn_mfas),
      .rgn_rs         (rgn_rs),
      .fec_follow     (fec_follow),
      .core_rst_n     (core_rst_n),
      .core_rx_valid  (core_rx_valid),
      .core_info_valid(core_info_valid),
      .core_info_sof  (core_info_sof),
      .core_info_index(core_info_index),
      .core_info_blk  (core_info_blk),
      .core_info_rs   (core_info_rs)
  );

  cgf_regen_link u_link (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .core_rx_valid  (core_rx_valid),
      .core_info_valid(core_info_valid),
      .core_info_sof  (core_info_sof),
      .core_info_index(core_info_index),
      .core_info_blk  (core_info_blk),
      .core_info_rs   (core_info_rs),
      .buf_out_valid  (buf_out_valid),
      .buf_out_data   (buf_out_data),
      .buf_out_user   (buf_out_user),
      .rgn_tx_req     (rgn_tx_req),
      .rgn_s_tvalid   (rgn_s_tvalid),
      .rgn_s_tdata    (rgn_s_tdata),
      .rgn_s_tuser    (rgn_s_tuser),
      .rgn_mfas       (rgn_mfas),
      .rgn_rs         (rgn_rs)
  );

endmodule
