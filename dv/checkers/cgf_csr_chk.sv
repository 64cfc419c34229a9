// APB4 protocol, interrupt and reset sequencing assertions for cgf_csr
module cgf_csr_chk (
    input logic clk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic [11:0] paddr,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [12:0] int_status,
    input logic [12:0] int_enable,
    input logic both_rst_n,
    input logic reg_rst_n,
    input logic reg_hold,
    input logic dp_rst_n,
    input logic dp_run,
    input logic dp_hold,
    input logic fec_commit,
    input logic [527:0] controls
);

  wire access = psel && penable;

  // Master side of APB4, checked on whatever drives the port
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!presetn) psel && !penable |=> psel && penable);

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!presetn) penable |-> psel);

  a_held_while_waiting :
  assert property (@(posedge clk) disable iff (!presetn) access && !pready |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!presetn) access && pready |=> !penable);

  a_read_no_strobe :
  assert property (@(posedge clk) disable iff (!presetn) psel && !pwrite |-> pstrb == 4'b0000);

  // Slave side
  a_error_in_access_only :
  assert property (@(posedge clk) pslverr |-> access && pready);

  a_read_data_quiet :
  assert property (@(posedge clk) !(access && pready && !pwrite) |-> prdata == 32'h0);

  a_not_ready_in_reset :
  assert property (@(posedge clk) !reg_rst_n |-> !pready);

  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!both_rst_n) reg_rst_n && !reg_hold |-> pready);

  // Interrupt
  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!reg_rst_n) ##1 irq == $past(
      |(int_status & int_enable)
  ));

  // Reset sequencing: each reset is asserted only with its crossings already held
  a_dp_reset_after_hold :
  assert property (@(posedge clk) disable iff (!both_rst_n) $fell(
      dp_rst_n
  ) |-> $past(
      dp_hold
  ) && $past(
      !dp_run
  ));

  a_reg_reset_after_hold :
  assert property (@(posedge clk) disable iff (!both_rst_n) $fell(reg_rst_n) |-> $past(reg_hold));

  a_dp_quiet_in_reset :
  assert property (@(posedge clk) !dp_rst_n |-> !dp_run && dp_hold);

  a_controls_held :
  assert property (@(posedge clk) disable iff (!both_rst_n) reg_hold |=> $stable(controls));

  a_commit_one_cycle :
  assert property (@(posedge clk) disable iff (!both_rst_n) fec_commit |=> !fec_commit);

endmodule

bind cgf_csr cgf_csr_chk u_csr_chk (
    .clk       (clk),
    .presetn   (presetn),
    .psel      (psel),
    .penable   (penable),
    .paddr     (paddr),
    .pwrite    (pwrite),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .prdata    (prdata),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq       (irq),
    .int_status(csr_int_status_q),
    .int_enable(csr_int_enable_q),
    .both_rst_n(csr_both_rst_n),
    .reg_rst_n (csr_reg_rst_n),
    .reg_hold  (csr_reg_hold),
    .dp_rst_n  (csr_dp_rst_n),
    .dp_run    (csr_dp_run),
    .dp_hold   (csr_dp_hold),
    .fec_commit(csr_fec_commit),
    .controls  ({csr_inj_mask, csr_inj_rand_thr})
);
