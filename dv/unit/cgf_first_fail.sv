// Stops a unit testbench at its first failed check when +first_fail is given (the mutant runs)
module cgf_first_fail #(
    parameter string NAME = "tb"
) (
    input logic clk,
    input logic failed
);
  bit enabled;
  initial enabled = $test$plusargs("first_fail");

  always @(posedge clk)
    if (enabled && failed) $fatal(1, "FAIL %s: stopped at the first failed check", NAME);
endmodule
