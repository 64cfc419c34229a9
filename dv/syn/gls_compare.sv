// Lockstep compare of a gate-level netlist against its RTL, shared by the tb_gls_* testbenches
module gls_compare #(
    parameter integer WIDTH = 1,
    parameter integer CHECK_DELAY = 4
) (
    input wire clk,
    input wire checking,
    input wire [WIDTH-1:0] gate_out,
    input wire [WIDTH-1:0] rtl_out
);

  integer errors = 0;
  integer compares = 0;
  integer cycle = 0;
  integer rtl_unknown = 0;
  reg [WIDTH-1:0] compared = {WIDTH{1'b0}};

  always @(posedge clk) cycle <= cycle + 1;

  task fail(input [8*64-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("ERROR: %0s (cycle %0d)", what, cycle);
    end
  endtask

  // Sampled just before the rising edge. Every netlist output must be known, and must equal
  // the RTL wherever the RTL is known. A bit that the RTL never drives to a known value is
  // never compared, so the run also fails when any output bit went without a compare (a bit of
  // compared stays 0 or X until the RTL bit is first known).
  integer bit_index;
  always @(negedge clk) begin
    #(CHECK_DELAY);
    if (checking) begin
      compares = compares + 1;
      if (^gate_out === 1'bx) fail("netlist output unknown");
      if (^rtl_out === 1'bx) rtl_unknown = rtl_unknown + 1;
      compared = compared | ~(rtl_out ^ rtl_out);
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        if ((rtl_out[bit_index] === 1'b0 || rtl_out[bit_index] === 1'b1) &&
            gate_out[bit_index] !== rtl_out[bit_index]) begin
          if (errors < 20)
            $display(
                "ERROR: output bit %0d netlist %b RTL %b (cycle %0d)",
                bit_index,
                gate_out[bit_index],
                rtl_out[bit_index],
                cycle
            );
          errors = errors + 1;
        end
      end
    end
  end

  // Closing line that make gls-<unit> looks for
  task finish_run(input [8*32-1:0] name);
    begin
      if (compares == 0) fail("no compares");
      if (compared !== {WIDTH{1'b1}}) fail("an output bit was never known in the RTL");
      if (errors == 0)
        $display(
            "PASS: gls %0s (%0d cycles, %0d compares of %0d output bits, %0d with an RTL bit unknown)",
            name,
            cycle,
            compares,
            WIDTH,
            rtl_unknown
        );
      else $display("FAIL: gls %0s (%0d errors)", name, errors);
      $finish;
    end
  endtask

endmodule
