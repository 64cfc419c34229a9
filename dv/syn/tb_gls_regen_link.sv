// Gate-level cgf_regen_link against the RTL in Icarus, netlist started from X
module tb_gls_regen_link;

  localparam integer WORD = 512;
  localparam integer FWW = 8;
  localparam integer IWW = 11;
  localparam integer BLK_W = 5;
  localparam integer USER_W = 3;
  localparam integer TAGS_MAX = 24;
  localparam integer PACE_DELAY = 5818;
  localparam integer RUN_CYCLES = PACE_DELAY + 1500;

  reg clk = 1'b0;
  reg rst_n;
  reg core_rx_valid;
  reg core_info_valid;
  reg core_info_sof;
  reg [IWW-1:0] core_info_index;
  reg [BLK_W-1:0] core_info_blk;
  reg core_info_rs;
  reg buf_out_valid;
  reg [WORD-1:0] buf_out_data;
  reg [USER_W-1:0] buf_out_user;

  localparam integer OUT_W = 1 + 1 + WORD + 1 + FWW + 1;

  wire [OUT_W-1:0] gate_out;
  wire [OUT_W-1:0] rtl_out;

  integer seed = 11;
  reg checking = 1'b0;

  always #5 clk = ~clk;

  // Copy 0 is the netlist and copy 1 the RTL, each with its own outputs and the inputs of the
  // testbench connected by name
  wire [2*OUT_W-1:0] copy_out;

  for (genvar side = 0; side < 2; side = side + 1) begin : copy
    wire rgn_tx_req;
    wire rgn_s_tvalid;
    wire [WORD-1:0] rgn_s_tdata;
    wire rgn_s_tuser;
    wire [FWW-1:0] rgn_mfas;
    wire rgn_rs;

    if (side == 0) begin : gate
      cgf_regen_link_gate u_link (.*);
    end else begin : rtl
      cgf_regen_link u_link (.*);
    end

    assign copy_out[side*OUT_W+:OUT_W] = {
      rgn_rs, rgn_mfas, rgn_s_tuser, rgn_s_tdata, rgn_s_tvalid, rgn_tx_req
    };
  end

  assign gate_out = copy_out[OUT_W-1:0];
  assign rtl_out  = copy_out[2*OUT_W-1:OUT_W];

  gls_compare #(
      .WIDTH(OUT_W)
  ) u_check (
      .clk(clk),
      .checking(checking),
      .gate_out(gate_out),
      .rtl_out(rtl_out)
  );

  // Activity seen on the netlist, so that a quiet run cannot pass
  integer tx_requests = 0;
  integer tag_reads = 0;
  always @(posedge clk) begin
    if (gate_out[0] === 1'b1) tx_requests = tx_requests + 1;
    if (gate_out[WORD+2] === 1'b1) tag_reads = tag_reads + 1;
  end

  // A frame start tag is only read back after it was written, as the readout trails the
  // aligner by D_RX in the core. Reading an unwritten entry would give X in both copies.
  integer tags = 0;
  reg push;
  reg pop;

  task drive_random;
    begin
      core_rx_valid = ($random(seed) & 3) != 0;
      push = (($random(seed) & 15) == 0) && tags < TAGS_MAX;
      pop = (($random(seed) & 15) == 0) && tags > 0;
      core_info_valid = push | $random(seed);
      core_info_sof = push;
      core_info_index = $random(seed);
      core_info_blk = $random(seed);
      core_info_rs = $random(seed);
      buf_out_valid = pop | $random(seed);
      buf_out_user = {$random(seed), $random(seed), pop};
      buf_out_data = {16{$random(seed)}};
      tags = tags + push - pop;
    end
  endtask

  task drive_idle;
    begin
      core_rx_valid = 1'b0;
      core_info_valid = 1'b0;
      core_info_sof = 1'b0;
      core_info_index = {IWW{1'b0}};
      core_info_blk = {BLK_W{1'b0}};
      core_info_rs = 1'b0;
      buf_out_valid = 1'b0;
      buf_out_user = {USER_W{1'b0}};
      buf_out_data = {WORD{1'b0}};
    end
  endtask

  task reset_pulse;
    begin
      rst_n = 1'b0;
      tags  = 0;
      drive_idle;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // Inputs are first set after time 0 for the always @(*) blocks of the RTL
  integer run;
  integer step;
  initial begin
    #1 rst_n = 1'b0;
    drive_idle;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Two runs long enough for the pace ring to return its requests, with a reset between
    for (run = 0; run < 2; run = run + 1) begin
      for (step = 0; step < RUN_CYCLES; step = step + 1) begin
        @(negedge clk);
        drive_random;
      end
      @(negedge clk);
      reset_pulse;
    end

    if (tx_requests == 0) u_check.fail("no transmit request came out of the pace ring");
    if (tag_reads == 0) u_check.fail("no frame start reached the framer side");
    $display("gls regen_link: %0d transmit requests, %0d frame starts out", tx_requests, tag_reads);
    u_check.finish_run("regen_link");
  end

endmodule
