// cgf_bch outputs stay known from reset on while idle inputs carry X
module tb_bch_xprop;

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  // Icarus evaluates the full-size tables slowly, so that build gets a shorter run
`ifdef CGF_SMALL
  localparam integer CYCLES = 2000;
`else
  localparam integer CYCLES = 300;
`endif

  reg clk;
  reg rst_n;
  reg bch_in_valid;
  reg [CGF_NSOLV*CGF_SW-1:0] bch_in_syn;
  reg [CGF_NSOLV*CGF_M-1:0] bch_in_len;
  wire bch_out_valid;
  wire [CGF_NSOLV-1:0] bch_out_fail;
  wire [CGF_NSOLV*2-1:0] bch_out_nerr;
  wire [CGF_NSOLV*3*CGF_M-1:0] bch_out_deg;

  cgf_bch u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .bch_in_valid (bch_in_valid),
      .bch_in_syn   (bch_in_syn),
      .bch_in_len   (bch_in_len),
      .bch_out_valid(bch_out_valid),
      .bch_out_fail (bch_out_fail),
      .bch_out_nerr (bch_out_nerr),
      .bch_out_deg  (bch_out_deg)
  );

  integer cycle;
  integer errors;
  integer valid_seen;
  integer seed;
  integer lane;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Valid inputs are known, idle inputs are X
  task drive;
    input valid;
    begin
      bch_in_valid = valid;
      for (lane = 0; lane < CGF_NSOLV; lane = lane + 1) begin
        bch_in_syn[lane*CGF_SW+:CGF_SW] = valid ? $random(seed) : {CGF_SW{1'bx}};
        bch_in_len[lane*CGF_M+:CGF_M]   = valid ? $random(seed) : {CGF_M{1'bx}};
      end
    end
  endtask

  initial begin
    seed = 1;
    errors = 0;
    valid_seen = 0;
    rst_n = 1'b0;
    bch_in_valid = 1'bx;
    bch_in_syn = {CGF_NSOLV * CGF_SW{1'bx}};
    bch_in_len = {CGF_NSOLV * CGF_M{1'bx}};

    // Reset with X on every input, then traffic with idle gaps
    repeat (3) @(negedge clk);
    drive(1'b1);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^{bch_out_valid, bch_out_fail, bch_out_nerr, bch_out_deg} === 1'bx) begin
        if (errors < 10) $display("ERROR cycle %0d: unknown output", cycle);
        errors = errors + 1;
      end
      if (bch_out_valid === 1'b1) valid_seen = valid_seen + 1;

      // A short reset in mid-traffic
      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 2) rst_n = 1'b1;
      drive(($random(seed) & 3) != 0);
    end

    if (valid_seen < CYCLES / 2) begin
      $display("ERROR only %0d valid outputs", valid_seen);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS tb_bch_xprop GF(2^%0d): %0d cycles, %0d valid outputs", CGF_M, CYCLES,
               valid_seen);
      $finish;
    end else begin
      $display("FAIL tb_bch_xprop: %0d errors", errors);
      $fatal(1);
    end
  end

  // Watchdog
  initial begin
    #(20 * CYCLES + 1000);
    $display("FAIL tb_bch_xprop: watchdog");
    $fatal(1);
  end

endmodule
