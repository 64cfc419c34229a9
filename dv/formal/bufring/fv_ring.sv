// Formal harness for the delay ring of cgf_buf and the start of its pacing, at full size
module fv_ring (
    clk,
    rst_n,
    first,
    wr
);
  `include "cgf_frame.vh"
  `include "cgf_sched.vh"
  `include "cgf_ring.vh"

  localparam int Delay = CGF_D_RX - CGF_RXA_LAT - 12;
  localparam int BankWords = CGF_RING_BANK_WORDS;
  localparam int RingWords = CGF_RING_WORDS;
  localparam int PosW = 13;
  localparam int ReadPhase = (Delay - 2) % 64;

  input logic clk;
  input logic rst_n;
  input logic first;
  input logic wr;

  // Reset in the first cycle only
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Pacing and delay ring, wired as in cgf_buf, with free word data and tags
  logic go;

  cgf_buf_pace #(
      .DELAY(Delay)
  ) u_pace (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_pace_first(first),
      .buf_pace_go_q (go)
  );

  cgf_buf_delay u_delay (
      .clk               (clk),
      .rst_n             (rst_n),
      .buf_dly_wr        (wr),
      .buf_dly_wr_data   (),
      .buf_dly_wr_index  (),
      .buf_dly_wr_slot   (),
      .buf_dly_wr_sof    (),
      .buf_dly_wr_sync   (),
      .buf_dly_wr_rs     (),
      .buf_dly_wr_bypass (),
      .buf_dly_wr_base   (),
      .buf_dly_go        (go),
      .buf_dly_rd_valid_q(),
      .buf_dly_rd_data_q (),
      .buf_dly_rd_index_q(),
      .buf_dly_rd_slot_q (),
      .buf_dly_rd_base_q (),
      .buf_dly_rd_sof_q  (),
      .buf_dly_rd_sync_q (),
      .buf_dly_rd_rs_q   (),
      .buf_dly_rd_bypass_q()
  );

  wire [1:0] wr_bank = u_delay.buf_dly_wbank_q;
  wire [10:0] wr_off = u_delay.buf_dly_woff_q;
  wire [1:0] rd_bank = u_delay.buf_dly_rbank_q;
  wire [10:0] rd_off = u_delay.buf_dly_roff_q;
  wire [2:0] bank_wr = {
    u_delay.g_bank[2].buf_dly_bank_wr,
    u_delay.g_bank[1].buf_dly_bank_wr,
    u_delay.g_bank[0].buf_dly_bank_wr
  };
  wire [2:0] bank_rd = {
    u_delay.g_bank[2].buf_dly_bank_rd,
    u_delay.g_bank[1].buf_dly_bank_rd,
    u_delay.g_bank[0].buf_dly_bank_rd
  };

  // Counts of writes and reads modulo the ring, the trail between them and the cycles since reset
  logic [PosW-1:0] wr_pos;
  logic [PosW-1:0] rd_pos;
  logic [PosW-1:0] trail;
  logic [PosW-1:0] since;

  function automatic logic [PosW-1:0] ring_step(logic [PosW-1:0] pos);
    return (pos == PosW'(RingWords - 1)) ? '0 : pos + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pos <= '0;
      rd_pos <= '0;
      trail  <= '0;
      since  <= '0;
    end else begin
      if (wr) wr_pos <= ring_step(wr_pos);
      if (go) rd_pos <= ring_step(rd_pos);
      if (wr && !go) trail <= ring_step(trail);
      else if (go && !wr) trail <= (trail == '0) ? PosW'(RingWords - 1) : trail - 1'b1;
      if (since != PosW'(Delay)) since <= since + 1'b1;
    end
  end

  // The trail bound in a cycle with both, which the envelope task proves for the gearbox envelope
  always_comb begin
    if (rst_n && wr && go) assume (trail >= PosW'(BankWords) && trail <= PosW'(2 * BankWords));
  end

  // Properties and helper invariants
  logic a_wr_pointer_ok;
  logic a_rd_pointer_ok;
  logic a_bank_apart_ok;
  logic a_bank_port_ok;
  logic a_go_quiet_ok;
  logic h_trail_ok;
  logic h_pace_count_ok;
  logic h_pace_idle_ok;
  logic h_pace_rdq_ok;

  always_comb begin
    a_wr_pointer_ok = wr_bank <= 2'd2 && 32'(wr_off) < BankWords &&
        32'(wr_bank) * BankWords + 32'(wr_off) == 32'(wr_pos);
    a_rd_pointer_ok = rd_bank <= 2'd2 && 32'(rd_off) < BankWords &&
        32'(rd_bank) * BankWords + 32'(rd_off) == 32'(rd_pos);
    a_bank_apart_ok = !(wr && go) || wr_bank != rd_bank;
    a_bank_port_ok = (bank_wr & bank_rd) == 3'b000;
    a_go_quiet_ok = since == PosW'(Delay) || !go;

    h_trail_ok = (wr_pos >= rd_pos) ? trail == wr_pos - rd_pos :
        trail == wr_pos + PosW'(RingWords) - rd_pos;
    h_pace_count_ok = since <= PosW'(Delay) && (since == PosW'(Delay) ||
        {u_pace.buf_pace_waddr_q, u_pace.buf_pace_phase_q} == since);
    h_pace_idle_ok = since >= PosW'(Delay) || (u_pace.buf_pace_unpack_q == '0 &&
        (since >= PosW'(Delay - 1) || (!u_pace.buf_pace_full_q && !u_pace.buf_pace_live_q)));
    h_pace_rdq_ok = u_pace.buf_pace_rd_q == (u_pace.buf_pace_phase_q == 6'(ReadPhase + 1));
  end

  always_ff @(posedge clk) begin
    if (!init && rst_n) begin
      a_wr_pointer : assert (a_wr_pointer_ok);
      a_rd_pointer : assert (a_rd_pointer_ok);
      a_bank_apart : assert (a_bank_apart_ok);
      a_bank_port : assert (a_bank_port_ok);
      a_go_quiet : assert (a_go_quiet_ok);
      h_trail : assert (h_trail_ok);
      h_pace_count : assert (h_pace_count_ok);
      h_pace_idle : assert (h_pace_idle_ok);
      h_pace_rdq : assert (h_pace_rdq_ok);
    end
  end

endmodule
