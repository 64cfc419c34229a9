// Gate-level cgf_csr against the RTL in Icarus, netlist started from X
module tb_gls_csr;

  localparam integer PM_REGS = 8;
  localparam integer TRANSFERS = 1000;
  localparam integer SETTLE = 10;

  // Register offsets and reset values from the register table
  localparam [11:0] ID = 12'h000;
  localparam [11:0] SCRATCH = 12'h004;
  localparam [11:0] FEC_CTRL = 12'h008;
  localparam [11:0] LOOP_CTRL = 12'h010;
  localparam [11:0] SD_THR = 12'h020;
  localparam [11:0] SF_THR = 12'h024;
  localparam [11:0] INT_STATUS = 12'h090;
  localparam [11:0] INT_ENABLE = 12'h094;
  localparam [31:0] ID_VALUE = 32'h4347_4601;
  localparam [31:0] FEC_CTRL_RESET = 32'h0000_2000;
  localparam [31:0] SD_RESET = 32'h0041_8937;
  localparam [31:0] SF_RESET = 32'h00C4_9BA5;

  reg clk = 1'b0;
  reg rst_n;
  reg presetn;
  reg psel;
  reg penable;
  reg [11:0] paddr;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  reg sts_oof;
  reg sts_lof;
  reg sts_oom;
  reg sts_sd;
  reg sts_sf;
  reg sts_tx_underrun;
  reg sts_flip_oob;
  reg sts_fec_mode_tx;
  reg sts_fec_mode_rx;
  reg sts_fec_pending;
  reg [31:0] sts_inj_count;
  reg [15:0] sts_tx_discard;
  reg [31:0] sts_rs_corrected;
  reg [31:0] sts_rs_uncorrectable;
  reg buf_pm_done;
  reg buf_pm_done_decoded;
  reg buf_pm_done_uncorr;
  reg txf_info_valid;
  reg txf_s_tvalid;
  reg txf_s_tready;
  reg pm_lat_valid;
  reg [PM_REGS*32-1:0] pm_latched;


  localparam integer OUT_W = 3 + 3 + 1 + 16 + 1 + 8 + 8 + 512 + 1 + 6 + 1 + 1 + 1 + 1 + 32 + 32;

  wire [31:0] gate_prdata;
  wire [31:0] rtl_prdata;
  wire [OUT_W-1:0] gate_out;
  wire [OUT_W-1:0] rtl_out;

  integer seed = 7;
  reg checking = 1'b0;

  always #5 clk = ~clk;

  // Copy 0 is the netlist and copy 1 the RTL. Each copy declares its own outputs and takes the
  // inputs of the testbench by name.
  wire [2*OUT_W-1:0] copy_out;
  wire [2*32-1:0] copy_prdata;

  for (genvar side = 0; side < 2; side = side + 1) begin : copy
    wire [31:0] prdata;
    wire pready;
    wire pslverr;
    wire irq;
    wire csr_both_rst_n;
    wire csr_dp_rst_n;
    wire csr_dp_run;
    wire csr_inj_rand_en;
    wire [15:0] csr_inj_rand_thr;
    wire csr_inj_mask_en;
    wire [7:0] csr_inj_mask_mfas;
    wire [7:0] csr_inj_mask_word;
    wire [511:0] csr_inj_mask;
    wire csr_fec_mode;
    wire [5:0] csr_fec_lead;
    wire csr_fec_commit;
    wire csr_fec_bypass;
    wire csr_loop_line;
    wire csr_loop_client;
    wire [31:0] csr_sd_thr;
    wire [31:0] csr_sf_thr;

    if (side == 0) begin : gate
      cgf_csr_gate u_csr (.*);
    end else begin : rtl
      cgf_csr #(.PM_REGS(PM_REGS)) u_csr (.*);
    end

    assign copy_prdata[side*32+:32] = prdata;
    assign copy_out[side*OUT_W+:OUT_W] = {
      csr_sf_thr,
      csr_sd_thr,
      csr_loop_client,
      csr_loop_line,
      csr_fec_bypass,
      csr_fec_commit,
      csr_fec_lead,
      csr_fec_mode,
      csr_inj_mask,
      csr_inj_mask_word,
      csr_inj_mask_mfas,
      csr_inj_mask_en,
      csr_inj_rand_thr,
      csr_inj_rand_en,
      csr_dp_run,
      csr_dp_rst_n,
      csr_both_rst_n,
      irq,
      pslverr,
      pready
    };
  end

  assign gate_out = copy_out[OUT_W-1:0];
  assign rtl_out = copy_out[2*OUT_W-1:OUT_W];
  assign gate_prdata = copy_prdata[31:0];
  assign rtl_prdata = copy_prdata[63:32];

  gls_compare #(
      .WIDTH(OUT_W)
  ) u_check (
      .clk(clk),
      .checking(checking),
      .gate_out(gate_out),
      .rtl_out(rtl_out)
  );

  // prdata counts on reads only
  always @(negedge clk) begin
    #4;
    if (checking && psel && penable && !pwrite && gate_out[0] === 1'b1) begin
      if (^gate_prdata === 1'bx) u_check.fail("prdata unknown on a read");
      if (gate_prdata !== rtl_prdata) u_check.fail("prdata differs from the RTL");
    end
  end

  // APB transfer, inputs change at the falling edge
  reg [31:0] read_data;
  task apb(input write, input [11:0] addr, input [31:0] data, input [3:0] strb);
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      paddr = addr;
      pwrite = write;
      pwdata = write ? data : $random(seed);
      pstrb = write ? strb : 4'd0;
      pprot = $random(seed);
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      while (gate_out[0] !== 1'b1) @(posedge clk);
      read_data = gate_prdata;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task expect_read(input [11:0] addr, input [31:0] want);
    begin
      apb(1'b0, addr, 32'd0, 4'd0);
      if (read_data !== want) begin
        $display("ERROR: 0x%03x reads 0x%08x, expected 0x%08x", addr, read_data, want);
        u_check.fail("register read");
      end
    end
  endtask

  // Random status inputs, as the datapath would move them
  task shake_status;
    begin
      sts_oof = $random(seed);
      sts_lof = $random(seed);
      sts_oom = $random(seed);
      sts_sd = $random(seed);
      sts_sf = $random(seed);
      sts_tx_underrun = $random(seed);
      sts_flip_oob = $random(seed);
      sts_fec_mode_tx = $random(seed);
      sts_fec_mode_rx = $random(seed);
      sts_fec_pending = $random(seed);
      sts_inj_count = $random(seed);
      sts_tx_discard = $random(seed);
      sts_rs_corrected = $random(seed);
      sts_rs_uncorrectable = $random(seed);
      buf_pm_done = $random(seed);
      buf_pm_done_decoded = $random(seed);
      buf_pm_done_uncorr = $random(seed);
      txf_info_valid = $random(seed);
      txf_s_tvalid = $random(seed);
      txf_s_tready = $random(seed);
      pm_lat_valid = ($random(seed) & 15) == 0;
      pm_latched = {8{$random(seed)}};
    end
  endtask

  // Mapped offsets and a few unmapped ones
  function [11:0] pick_address(input integer draw);
    reg [5:0] index;
    begin
      index = draw[5:0];
      if (index < 10) pick_address = {index[3:0], 2'b00};
      else if (index < 26) pick_address = 12'h040 + {index - 6'd10, 2'b00};
      else if (index < 32) pick_address = 12'h080 + {index - 6'd26, 2'b00};
      else if (index < 40) pick_address = 12'h100 + {index - 6'd32, 2'b00};
      else if (index < 44) pick_address = 12'h00C;
      else pick_address = {draw[15:6], 2'b00};
    end
  endfunction

  // Inputs are first set after time 0, because an always @(*) block of the RTL only runs
  // when one of its inputs changes.
  task drive_idle;
    begin
      rst_n = 1'b0;
      presetn = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      paddr = 12'd0;
      pwrite = 1'b0;
      pwdata = 32'd0;
      pstrb = 4'd0;
      pprot = 3'd0;
      sts_oof = 1'b1;
      sts_lof = 1'b0;
      sts_oom = 1'b1;
      sts_sd = 1'b0;
      sts_sf = 1'b0;
      sts_tx_underrun = 1'b0;
      sts_flip_oob = 1'b0;
      sts_fec_mode_tx = 1'b0;
      sts_fec_mode_rx = 1'b0;
      sts_fec_pending = 1'b0;
      sts_inj_count = 32'd0;
      sts_tx_discard = 16'd0;
      sts_rs_corrected = 32'd0;
      sts_rs_uncorrectable = 32'd0;
      buf_pm_done = 1'b0;
      buf_pm_done_decoded = 1'b1;
      buf_pm_done_uncorr = 1'b0;
      txf_info_valid = 1'b0;
      txf_s_tvalid = 1'b0;
      txf_s_tready = 1'b1;
      pm_lat_valid = 1'b0;
      pm_latched = {PM_REGS * 32{1'b0}};
    end
  endtask

  integer transfer;
  integer draw;
  initial begin
    #1 drive_idle;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (SETTLE) @(negedge clk);

    expect_read(ID, ID_VALUE);
    expect_read(FEC_CTRL, FEC_CTRL_RESET);
    expect_read(SD_THR, SD_RESET);
    expect_read(SF_THR, SF_RESET);
    expect_read(LOOP_CTRL, 32'd0);
    apb(1'b1, SCRATCH, 32'hA5C3_0F96, 4'hF);
    expect_read(SCRATCH, 32'hA5C3_0F96);

    // LOF interrupt raised, seen on irq and cleared by its W1C bit
    apb(1'b1, INT_STATUS, 32'h1FFF, 4'hF);
    apb(1'b1, INT_ENABLE, 32'h0000_0002, 4'hF);
    sts_lof = 1'b1;
    repeat (4) @(negedge clk);
    if (gate_out[2] !== 1'b1) u_check.fail("irq low with LOF raised and enabled");
    sts_lof = 1'b0;
    expect_read(INT_STATUS, 32'h0000_0002);
    apb(1'b1, INT_STATUS, 32'h0000_0002, 4'hF);
    repeat (2) @(negedge clk);
    if (gate_out[2] !== 1'b0) u_check.fail("irq high after the LOF clear");

    // Random traffic, with each reset pulsed alone and then both together
    for (transfer = 0; transfer < TRANSFERS; transfer = transfer + 1) begin
      draw = $random(seed);
      shake_status;
      apb(draw[16], pick_address(draw), $random(seed), $random(seed));
      if (transfer == TRANSFERS / 4 || transfer == TRANSFERS / 2 ||
          transfer == 3 * TRANSFERS / 4) begin
        @(negedge clk);
        if (transfer != TRANSFERS / 2) rst_n = 1'b0;
        if (transfer != TRANSFERS / 4) presetn = 1'b0;
        repeat (3) @(negedge clk);
        rst_n   = 1'b1;
        presetn = 1'b1;
        repeat (SETTLE) @(negedge clk);
      end
    end

    u_check.finish_run("csr");
  end

endmodule
