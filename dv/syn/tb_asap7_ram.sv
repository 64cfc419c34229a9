// Random traffic on the ASAP7 RAM wrappers and macro models against a reference array
module tb_asap7_ram;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  localparam int Cycles = 4000;

  int errors_1p[5];
  int errors_rf[4];
  int reads_1p [5];
  int reads_rf [4];
  bit done_1p  [5];
  bit done_rf  [4];

  ram_1p_driver #(
      .DEPTH (32),
      .WIDTH (1024),
      .SEED  (1),
      .CYCLES(Cycles)
  ) u_bitmap (
      .clk   (clk),
      .errors(errors_1p[0]),
      .reads (reads_1p[0]),
      .done  (done_1p[0])
  );
  ram_1p_driver #(
      .DEPTH (1912),
      .WIDTH (540),
      .SEED  (2),
      .CYCLES(Cycles)
  ) u_delay (
      .clk   (clk),
      .errors(errors_1p[1]),
      .reads (reads_1p[1]),
      .done  (done_1p[1])
  );
  ram_1p_driver #(
      .DEPTH (512),
      .WIDTH (256),
      .SEED  (3),
      .CYCLES(Cycles)
  ) u_deep (
      .clk   (clk),
      .errors(errors_1p[2]),
      .reads (reads_1p[2]),
      .done  (done_1p[2])
  );
  ram_1p_driver #(
      .DEPTH (100),
      .WIDTH (40),
      .SEED  (4),
      .CYCLES(Cycles)
  ) u_flops (
      .clk   (clk),
      .errors(errors_1p[3]),
      .reads (reads_1p[3]),
      .done  (done_1p[3])
  );
  ram_1p_driver #(
      .DEPTH (300),
      .WIDTH (70),
      .SEED  (5),
      .CYCLES(Cycles)
  ) u_odd (
      .clk   (clk),
      .errors(errors_1p[4]),
      .reads (reads_1p[4]),
      .done  (done_1p[4])
  );

  ram_1r1w_driver #(
      .DEPTH (256),
      .WIDTH (512),
      .SEED  (11),
      .CYCLES(Cycles)
  ) u_ring (
      .clk   (clk),
      .errors(errors_rf[0]),
      .reads (reads_rf[0]),
      .done  (done_rf[0])
  );
  ram_1r1w_driver #(
      .DEPTH (128),
      .WIDTH (64),
      .SEED  (12),
      .CYCLES(Cycles)
  ) u_pace (
      .clk   (clk),
      .errors(errors_rf[1]),
      .reads (reads_rf[1]),
      .done  (done_rf[1])
  );
  ram_1r1w_driver #(
      .DEPTH (64),
      .WIDTH (100),
      .SEED  (13),
      .CYCLES(Cycles)
  ) u_wide (
      .clk   (clk),
      .errors(errors_rf[2]),
      .reads (reads_rf[2]),
      .done  (done_rf[2])
  );
  ram_1r1w_driver #(
      .DEPTH (40),
      .WIDTH (100),
      .SEED  (14),
      .CYCLES(Cycles)
  ) u_small (
      .clk   (clk),
      .errors(errors_rf[3]),
      .reads (reads_rf[3]),
      .done  (done_rf[3])
  );

  // Watchdog
  initial begin
    repeat (Cycles + 100) @(posedge clk);
    $display("FAIL: tb_asap7_ram watchdog expired");
    $fatal(1);
  end

  initial begin
    int errors;
    int reads;
    wait ((done_1p.and() == 1'b1) && (done_rf.and() == 1'b1));
    errors = errors_1p.sum() + errors_rf.sum();
    reads  = reads_1p.sum() + reads_rf.sum();
    foreach (reads_1p[i]) if (reads_1p[i] < Cycles / 8) errors++;
    foreach (reads_rf[i]) if (reads_rf[i] < Cycles / 8) errors++;
    if (errors != 0) begin
      $display("FAIL: tb_asap7_ram, %0d errors in %0d reads", errors, reads);
      $fatal(1);
    end
    $display("PASS: tb_asap7_ram, %0d checked reads", reads);
    $finish;
  end

endmodule

// One-port wrapper against a reference array. Read data must hold until the next read.
module ram_1p_driver #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int SEED   = 1,
    parameter int CYCLES = 1000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output bit   done
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] ref_mem[DEPTH];
  logic [WIDTH-1:0] expect_q;
  bit expect_valid;
  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  cgf_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .ram_en   (en),
      .ram_we   (we),
      .ram_addr (addr),
      .ram_wdata(wdata),
      .ram_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = WIDTH'({word, $urandom()});
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    errors = 0;
    reads = 0;
    done = 1'b0;
    expect_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill first so every read has a known value
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = AW'(a);
      wdata = random_word();
      ref_mem[a] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES - DEPTH; cycle++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expect_q) begin
        if (errors < 5)
          $display("ERROR: 1p %0dx%0d read data %h, expected %h", DEPTH, WIDTH, rdata, expect_q);
        errors++;
      end
      en = ($urandom_range(3) != 0);
      we = 1'($urandom_range(1));
      addr = AW'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (en && we) ref_mem[addr] = wdata;
      if (en && !we) begin
        expect_q = ref_mem[addr];
        expect_valid = 1'b1;
        reads++;
      end
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule

// 1R1W wrapper against a reference array. A read of the address written in the same cycle
// returns the old data.
module ram_1r1w_driver #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    parameter int SEED   = 1,
    parameter int CYCLES = 1000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output bit   done
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] ref_mem[DEPTH];
  logic [WIDTH-1:0] expect_q;
  bit expect_valid;
  logic re;
  logic we;
  logic [AW-1:0] raddr;
  logic [AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  cgf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .ram_re   (re),
      .ram_raddr(raddr),
      .ram_rdata(rdata),
      .ram_we   (we),
      .ram_waddr(waddr),
      .ram_wdata(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = WIDTH'({word, $urandom()});
    return word;
  endfunction

  initial begin
    void'($urandom(SEED));
    errors = 0;
    reads = 0;
    done = 1'b0;
    expect_valid = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = AW'(a);
      wdata = random_word();
      ref_mem[a] = wdata;
    end

    for (int cycle = 0; cycle < CYCLES - DEPTH; cycle++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expect_q) begin
        if (errors < 5)
          $display("ERROR: 1r1w %0dx%0d read data %h, expected %h", DEPTH, WIDTH, rdata, expect_q);
        errors++;
      end
      re = ($urandom_range(3) != 0);
      we = ($urandom_range(3) != 0);
      raddr = AW'($urandom_range(DEPTH - 1));
      waddr = ($urandom_range(3) == 0) ? raddr : AW'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (re) begin
        expect_q = ref_mem[raddr];
        expect_valid = 1'b1;
        reads++;
      end
      if (we) ref_mem[waddr] = wdata;
    end
    @(negedge clk);
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
