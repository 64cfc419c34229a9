// Loopback and port gating unit testbench
module tb_cgf_csr_loop;

  localparam int DEPTH = 512;
  localparam int CAPACITY = DEPTH + 2;
  localparam longint WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic loop_run = 1'b0;
  logic csr_loop_line = 1'b0;
  logic csr_loop_client = 1'b0;

  logic rx_line_valid = 1'b0;
  logic [511:0] rx_line_data = '0;
  logic tx_line_req = 1'b0;
  wire tx_line_valid;
  wire [511:0] tx_line_data;
  logic s_axis_tvalid = 1'b0;
  wire s_axis_tready;
  logic [511:0] s_axis_tdata = '0;
  logic [0:0] s_axis_tuser = '0;
  wire m_axis_tvalid;
  wire [511:0] m_axis_tdata;
  wire [2:0] m_axis_tuser;

  wire loop_rx_valid;
  wire [511:0] loop_rx_data;
  wire loop_tx_req;
  logic txf_line_valid = 1'b0;
  logic [511:0] txf_line_data = '0;
  wire loop_s_tvalid;
  logic loop_s_tready = 1'b0;
  wire [511:0] loop_s_tdata;
  wire [0:0] loop_s_tuser;
  logic buf_out_valid = 1'b0;
  logic [511:0] buf_out_data = '0;
  logic [2:0] buf_out_user = '0;

  int errors = 0;

  cgf_first_fail #(.NAME("tb_cgf_csr_loop")) first_fail (.clk(clk), .failed(errors != 0));

  longint cycle = 0;

  initial forever #1 clk = ~clk;

  cgf_csr_loop dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .loop_run       (loop_run),
      .csr_loop_line  (csr_loop_line),
      .csr_loop_client(csr_loop_client),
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
      .loop_rx_valid  (loop_rx_valid),
      .loop_rx_data   (loop_rx_data),
      .loop_tx_req    (loop_tx_req),
      .txf_line_valid (txf_line_valid),
      .txf_line_data  (txf_line_data),
      .loop_s_tvalid  (loop_s_tvalid),
      .loop_s_tready  (loop_s_tready),
      .loop_s_tdata   (loop_s_tdata),
      .loop_s_tuser   (loop_s_tuser),
      .buf_out_valid  (buf_out_valid),
      .buf_out_data   (buf_out_data),
      .buf_out_user   (buf_out_user)
  );

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR: %s (cycle %0d)", message, cycle);
  endtask

  function automatic logic [512:0] word_of(input int n);
    logic [511:0] data;
    for (int k = 0; k < 16; k++) data[32*k+:32] = 32'(n * 16 + k) ^ 32'h9E37_79B9;
    return {1'(n % 239 == 0), data};
  endfunction

  // Receive words pushed and client words popped, checked in order against the pushed list
  int pushed = 0;
  int popped = 0;
  int push_percent = 0;
  int pop_percent = 0;
  int expect_next = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL: csr loop watchdog at %0d cycles", cycle);
      $fatal(1);
    end
    if (loop_s_tvalid && loop_s_tready && csr_loop_client) begin
      if ({loop_s_tuser, loop_s_tdata} !== word_of(expect_next))
        fail($sformatf(
             "looped word %0d differs from receive word %0d (holds word %0d)",
             popped,
             expect_next,
             (loop_s_tdata[31:0] ^ 32'h9E37_79B9) / 16
             ));
      expect_next++;
      popped++;
    end
  end

  always @(negedge clk) begin
    buf_out_valid <= $urandom_range(99) < push_percent;
    loop_s_tready <= $urandom_range(99) < pop_percent;
  end

  always @(posedge clk) begin
    if (buf_out_valid && csr_loop_client && loop_run) pushed <= pushed + 1;
  end

  always @(negedge clk) begin
    {buf_out_user[0], buf_out_data} <= word_of(pushed);
    buf_out_user[2:1] <= 2'($urandom());
  end

  // Port gating and line loopback, combinational, checked every cycle
  always @(negedge clk) begin
    rx_line_valid  <= 1'($urandom_range(1));
    rx_line_data   <= {16{$urandom()}};
    tx_line_req    <= 1'($urandom_range(1));
    txf_line_valid <= 1'($urandom_range(1));
    txf_line_data  <= {16{$urandom()}};
    s_axis_tvalid  <= 1'($urandom_range(1));
    s_axis_tdata   <= {16{$urandom()}};
    s_axis_tuser   <= 1'($urandom());
  end

  always @(posedge clk) begin
    if (loop_tx_req !== (tx_line_req && loop_run)) fail("tx_line_req gating");
    if (tx_line_valid !== (txf_line_valid && loop_run) || tx_line_data !== txf_line_data)
      fail("tx_line_valid gating");
    if (m_axis_tvalid !== (buf_out_valid && loop_run) || m_axis_tdata !== buf_out_data ||
        m_axis_tuser !== buf_out_user)
      fail("m_axis gating");
    if (csr_loop_line) begin
      if (loop_rx_valid !== (txf_line_valid && loop_run) || loop_rx_data !== txf_line_data)
        fail("line loopback does not take the transmit words");
    end else if (loop_rx_valid !== (rx_line_valid && loop_run) || loop_rx_data !== rx_line_data) begin
      fail("receive line words not passed through");
    end
    if (!csr_loop_client) begin
      if (loop_s_tvalid !== s_axis_tvalid || loop_s_tdata !== s_axis_tdata || loop_s_tuser !== s_axis_tuser ||
          s_axis_tready !== loop_s_tready)
        fail("client words not passed through");
    end else if (s_axis_tready !== 1'b0) begin
      fail("s_axis_tready high in client loopback");
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Drain whatever is queued and return how many words came out
  task automatic drain(output int count);
    int start = popped;
    push_percent = 0;
    pop_percent  = 100;
    wait_cycles(CAPACITY * 2 + 20);
    count = popped - start;
  endtask

  task automatic restart_client();
    @(negedge clk);
    csr_loop_client = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (loop_s_tvalid !== s_axis_tvalid)
      fail("client FIFO still drives the framer after loopback off");
    csr_loop_client = 1'b1;
    expect_next = pushed;
  endtask

  initial begin
    int count;
    #5;
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);

    // Quiet ports before the run
    wait_cycles(50);
    @(negedge clk);
    loop_run = 1'b1;
    wait_cycles(50);

    // Line loopback on and off
    @(negedge clk);
    csr_loop_line = 1'b1;
    wait_cycles(50);
    @(negedge clk);
    csr_loop_line = 1'b0;

    // Client loopback at random rates, pops faster than pushes
    restart_client();
    push_percent = 45;
    pop_percent  = 70;
    wait_cycles(5000);
    drain(count);
    if (expect_next != pushed)
      fail($sformatf("%0d receive words, %0d looped", pushed, expect_next));
    $display("csr loop: %0d words looped at random rates", popped);

    // Full rate on both sides
    restart_client();
    push_percent = 100;
    pop_percent  = 100;
    wait_cycles(3000);
    drain(count);
    if (expect_next != pushed)
      fail($sformatf("full rate: %0d receive words, %0d looped", pushed, expect_next));

    // Fill with the framer stalled: the first CAPACITY words are kept and the rest dropped
    restart_client();
    count = pushed;
    push_percent = 100;
    pop_percent = 0;
    wait_cycles(CAPACITY + 100);
    push_percent = 0;
    wait_cycles(5);
    count = pushed - count;
    begin
      int kept;
      drain(kept);
      if (kept != CAPACITY)
        fail($sformatf("FIFO kept %0d of %0d words, expected %0d", kept, count, CAPACITY));
    end

    // Flush on loopback off, and datapath reset
    restart_client();
    push_percent = 100;
    pop_percent  = 0;
    wait_cycles(20);
    restart_client();
    push_percent = 0;
    wait_cycles(5);
    if (loop_s_tvalid !== 1'b0) fail("FIFO not empty after the loopback was cleared");
    @(negedge clk);
    loop_run = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (loop_s_tvalid !== 1'b0) fail("FIFO valid in reset");
    rst_n = 1'b1;
    wait_cycles(5);

    if (errors == 0) $display("PASS: csr loop (%0d words looped, %0d cycles)", popped, cycle);
    else begin
      $display("FAIL: csr loop (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
