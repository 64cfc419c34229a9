// Line and client port stage: reset gating of the ports and the two loopbacks.
// Line loopback feeds the transmit line words to the aligner on the transmit schedule. Client
// loopback queues the corrected receive words in a FIFO that the framer drains on its own
// request schedule, with s_axis held off meanwhile.
module cgf_csr_loop (
    clk,
    rst_n,
    loop_run,
    csr_loop_line,
    csr_loop_client,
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
    loop_rx_valid,
    loop_rx_data,
    loop_tx_req,
    txf_line_valid,
    txf_line_data,
    loop_s_tvalid,
    loop_s_tready,
    loop_s_tdata,
    loop_s_tuser,
    buf_out_valid,
    buf_out_data,
    buf_out_user
);

  parameter integer DEPTH = 512;

  localparam integer WORD = 512;
  localparam integer ENTRY = WORD + 1;
  localparam integer AW = $clog2(DEPTH);
  localparam integer CW = AW + 1;
  localparam integer USER_W = 3;

  input wire clk;
  input wire rst_n;
  input wire loop_run;
  input wire csr_loop_line;
  input wire csr_loop_client;

  input wire rx_line_valid;
  input wire [WORD-1:0] rx_line_data;
  input wire tx_line_req;
  output wire tx_line_valid;
  output wire [WORD-1:0] tx_line_data;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [WORD-1:0] s_axis_tdata;
  input wire [0:0] s_axis_tuser;
  output wire m_axis_tvalid;
  output wire [WORD-1:0] m_axis_tdata;
  output wire [USER_W-1:0] m_axis_tuser;

  output wire loop_rx_valid;
  output wire [WORD-1:0] loop_rx_data;
  output wire loop_tx_req;
  input wire txf_line_valid;
  input wire [WORD-1:0] txf_line_data;
  output wire loop_s_tvalid;
  input wire loop_s_tready;
  output wire [WORD-1:0] loop_s_tdata;
  output wire [0:0] loop_s_tuser;
  input wire buf_out_valid;
  input wire [WORD-1:0] buf_out_data;
  input wire [USER_W-1:0] buf_out_user;

  // Line side
  assign loop_tx_req   = tx_line_req & loop_run;
  assign tx_line_valid = txf_line_valid & loop_run;
  assign tx_line_data  = txf_line_data;

  assign loop_rx_valid = csr_loop_line ? tx_line_valid : rx_line_valid & loop_run;
  assign loop_rx_data  = csr_loop_line ? txf_line_data : rx_line_data;

  // Receive client side
  assign m_axis_tvalid = buf_out_valid & loop_run;
  assign m_axis_tdata  = buf_out_data;
  assign m_axis_tuser  = buf_out_user;

  // Client FIFO, the RAM behind a two-entry output queue so that the framer sees a word and
  // its valid from flops in every request cycle
  reg [AW-1:0] loop_wr_ptr_q;
  reg [AW-1:0] loop_rd_ptr_q;
  reg [CW-1:0] loop_count_q;
  reg loop_rd_pend_q;
  reg [1:0] loop_queue_valid_q;
  reg [ENTRY-1:0] loop_queue0_q;
  reg [ENTRY-1:0] loop_queue1_q;
  wire [ENTRY-1:0] loop_ram_rdata;
  wire loop_push;
  wire loop_pop;
  wire loop_full;
  wire loop_ram_read;
  wire [1:0] loop_held;

  assign loop_full = loop_count_q == DEPTH[CW-1:0];
  assign loop_push = csr_loop_client & m_axis_tvalid & ~loop_full;
  assign loop_pop = loop_queue_valid_q[0] & loop_s_tready;

  // Read ahead while fewer than two words are queued or on their way
  assign loop_held = {1'b0, loop_queue_valid_q[0]} + {1'b0, loop_queue_valid_q[1]} + {1'b0, loop_rd_pend_q}
      - {1'b0, loop_pop};
  assign loop_ram_read = csr_loop_client && loop_count_q != {CW{1'b0}} && loop_held < 2'd2;

  cgf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY)
  ) u_fifo (
      .clk      (clk),
      .ram_re   (loop_ram_read),
      .ram_raddr(loop_rd_ptr_q),
      .ram_rdata(loop_ram_rdata),
      .ram_we   (loop_push),
      .ram_waddr(loop_wr_ptr_q),
      .ram_wdata({buf_out_user[0], buf_out_data})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_wr_ptr_q      <= {AW{1'b0}};
      loop_rd_ptr_q      <= {AW{1'b0}};
      loop_count_q       <= {CW{1'b0}};
      loop_rd_pend_q     <= 1'b0;
      loop_queue_valid_q <= 2'b00;
    end else if (!csr_loop_client) begin
      loop_wr_ptr_q      <= {AW{1'b0}};
      loop_rd_ptr_q      <= {AW{1'b0}};
      loop_count_q       <= {CW{1'b0}};
      loop_rd_pend_q     <= 1'b0;
      loop_queue_valid_q <= 2'b00;
    end else begin
      if (loop_push) loop_wr_ptr_q <= loop_wr_ptr_q + 1'b1;
      if (loop_ram_read) loop_rd_ptr_q <= loop_rd_ptr_q + 1'b1;
      loop_count_q <= loop_count_q + {{CW - 1{1'b0}}, loop_push} - {{CW - 1{1'b0}}, loop_ram_read};
      loop_rd_pend_q <= loop_ram_read;

      // Queue: shift on a pop, then append the word arriving from the RAM
      case ({
        loop_rd_pend_q, loop_pop
      })
        2'b01:   loop_queue_valid_q <= {1'b0, loop_queue_valid_q[1]};
        2'b10:   loop_queue_valid_q <= {loop_queue_valid_q[0], 1'b1};
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (loop_pop) begin
      loop_queue0_q <= loop_queue_valid_q[1] ? loop_queue1_q : loop_ram_rdata;
      if (loop_queue_valid_q[1]) loop_queue1_q <= loop_ram_rdata;
    end else if (loop_rd_pend_q) begin
      if (!loop_queue_valid_q[0]) loop_queue0_q <= loop_ram_rdata;
      else loop_queue1_q <= loop_ram_rdata;
    end
  end

  // Transmit client side
  assign loop_s_tvalid = csr_loop_client ? loop_queue_valid_q[0] : s_axis_tvalid;
  assign loop_s_tdata  = csr_loop_client ? loop_queue0_q[WORD-1:0] : s_axis_tdata;
  assign loop_s_tuser  = csr_loop_client ? loop_queue0_q[WORD] : s_axis_tuser;
  assign s_axis_tready = loop_s_tready & ~csr_loop_client;

endmodule
