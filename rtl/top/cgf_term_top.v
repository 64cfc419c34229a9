// Terminal build: the shared core with line ports on one side and AXI4-Stream client ports on
// the other.
module cgf_term_top (
    clk,
    rst_n,
    presetn,
    pm_tick,
    rx_line_valid,
    rx_line_data,
    tx_line_req,
    tx_line_valid,
    tx_line_data,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tuser,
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
  localparam integer BLK_W = 5;

  input wire clk;
  input wire rst_n;
  input wire presetn;
  input wire pm_tick;

  input wire rx_line_valid;
  input wire [CGF_WORD-1:0] rx_line_data;

  input wire tx_line_req;
  output wire tx_line_valid;
  output wire [CGF_WORD-1:0] tx_line_data;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [CGF_WORD-1:0] s_axis_tdata;
  input wire [0:0] s_axis_tuser;

  output wire m_axis_tvalid;
  output wire [CGF_WORD-1:0] m_axis_tdata;
  output wire [2:0] m_axis_tuser;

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

  // Regenerator taps, unused here
  /* verilator lint_off UNUSEDSIGNAL */
  wire core_rst_n;
  wire core_rx_valid;
  wire core_info_valid;
  wire core_info_sof;
  wire [CGF_IWW-1:0] core_info_index;
  wire [BLK_W-1:0] core_info_blk;
  wire core_info_rs;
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
      .tx_line_req    (tx_line_req),
      .tx_line_valid  (tx_line_valid),
      .tx_line_data   (tx_line_data),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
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
      .rgn_slave      (1'b0),
      .rgn_mfas       ({CGF_FWW{1'b0}}),
      .rgn_rs         (1'b0),
      .fec_follow     (1'b0),
      .core_rst_n     (core_rst_n),
      .core_rx_valid  (core_rx_valid),
      .core_info_valid(core_info_valid),
      .core_info_sof  (core_info_sof),
      .core_info_index(core_info_index),
      .core_info_blk  (core_info_blk),
      .core_info_rs   (core_info_rs)
  );

endmodule
