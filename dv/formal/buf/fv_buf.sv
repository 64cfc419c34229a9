// Formal harness for cgf_buf at the reduced size: the readout pacing ring and one flip bitmap
module fv_buf (
    clk,
    rst_n,
    pace_first,
    watch,
    bm_upd,
    bm_upd_first,
    bm_upd_col,
    bm_upd_pair,
    bm_upd_mask,
    bm_fetch,
    bm_fetch_tile,
    bm_fetch_line
);
  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  localparam int Delay = CGF_D_RX - CGF_RXA_LAT - 12;
  localparam int TileW = $clog2(CGF_NTILE);
  localparam int LineW = $clog2(CGF_TILE);
  localparam int TileBits = CGF_TILE * CGF_TILE;
  localparam int MaskW = CGF_NTILE * TileBits;
  localparam int AgeW = 13;

  input logic clk;
  input logic rst_n;
  input logic pace_first;
  input logic watch;
  input logic bm_upd;
  input logic bm_upd_first;
  input logic bm_upd_col;
  input logic [TileW-1:0] bm_upd_pair;
  input logic [MaskW-1:0] bm_upd_mask;
  input logic bm_fetch;
  input logic [TileW-1:0] bm_fetch_tile;
  input logic [LineW-1:0] bm_fetch_line;

  // Reset in the first cycle only
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
  end

  // Pacing: the pulse of one freely chosen cycle is followed to the output
  logic pace_go;

  cgf_buf_pace #(
      .DELAY(Delay)
  ) u_pace (
      .clk           (clk),
      .rst_n         (rst_n),
      .buf_pace_first(pace_first),
      .buf_pace_go_q (pace_go)
  );

  // Watched cycle: its pulse, and the ring phase and write address it met
  localparam int Lag = (Delay - 2) / 64;
  localparam int ReadPhase = (Delay - 2) % 64;
  wire [5:0] pace_phase = u_pace.buf_pace_phase_q;
  wire [6:0] pace_waddr = u_pace.buf_pace_waddr_q;
  logic armed;
  logic taken;
  logic [5:0] phase0;
  logic [6:0] waddr0;
  logic [AgeW-1:0] age;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b0;
      taken <= 1'b0;
      phase0 <= '0;
      waddr0 <= '0;
      age <= '0;
    end else begin
      if (!armed && watch) begin
        armed <= 1'b1;
        taken <= pace_first;
        phase0 <= pace_phase;
        waddr0 <= pace_waddr;
        age <= AgeW'(1);
      end else if (armed && age != AgeW'(Delay + 1)) begin
        age <= age + 1'b1;
      end
    end
  end

  // The ring model keeps one word, which must be the one that takes the watched pulse
  always_comb begin
    if (rst_n && !armed && watch) assume (u_pace.u_ring.fv_addr == pace_waddr);
    if (rst_n && armed) assume (u_pace.u_ring.fv_addr == waddr0);
  end

  // Where the watched pulse is at each age, for induction: packing flops, ring word, read data,
  // unpacking flops
  wire tracking = armed && age < AgeW'(Delay);
  wire [AgeW-1:0] offset = AgeW'(phase0) + age;
  wire [AgeW-1:0] written = AgeW'(64) - AgeW'(phase0);
  wire [AgeW-1:0] fetched = AgeW'(Delay - 1) - AgeW'(phase0);
  wire [5:0] bit0 = 6'd63 - phase0;
  wire [AgeW-1:0] unpack_at = age - AgeW'(Delay - 64);

  // One bitmap with its banks
  logic [CGF_GRID-1:0] bm_row;
  logic bm_upd_rd;
  logic bm_upd_wr;
  logic bm_drop;

  cgf_buf_bitmap u_bitmap (
      .clk              (clk),
      .rst_n            (rst_n),
      .buf_bm_upd       (bm_upd),
      .buf_bm_upd_first (bm_upd_first),
      .buf_bm_upd_col   (bm_upd_col),
      .buf_bm_upd_pair  (bm_upd_pair),
      .buf_bm_upd_mask  (bm_upd_mask),
      .buf_bm_fetch     (bm_fetch),
      .buf_bm_fetch_tile(bm_fetch_tile),
      .buf_bm_fetch_line(bm_fetch_line),
      .buf_bm_row       (bm_row),
      .buf_bm_upd_rd    (bm_upd_rd),
      .buf_bm_upd_wr    (bm_upd_wr),
      .buf_bm_drop      (bm_drop)
  );

  // Update read one cycle back, for the read-modify-write check
  logic rd_d;
  logic col_d;
  logic [TileW-1:0] pair_d;
  always_ff @(posedge clk) begin
    rd_d <= bm_upd_rd && rst_n;
    col_d <= bm_upd_col;
    pair_d <= bm_upd_pair;
  end

  // Properties, and the helper invariants that make them inductive
  logic a_pace_delay_ok;
  logic h_phase_ok;
  logic h_waddr_ok;
  logic h_full_ok;
  logic h_nowrap_ok;
  logic h_rdq_ok;
  logic h_age_ok;
  logic h_pack_ok;
  logic h_word_ok;
  logic h_rdata_ok;
  logic h_unpack_ok;
  logic a_port_single_ok;
  logic a_rmw_ok;

  always_comb begin
    // Exactly Delay cycles after the watched cycle, the go pulse repeats its pulse
    a_pace_delay_ok = (!(armed && age == AgeW'(Delay)) || pace_go == taken);
     h_phase_ok = (!tracking || pace_phase == offset[5:0]);
    h_waddr_ok = (!tracking || pace_waddr == waddr0 + 7'(offset >> 6));
    h_nowrap_ok = (!tracking || u_pace.buf_pace_full_q ||
                   8'(waddr0) + 8'(offset >> 6) == 8'(pace_waddr));
    h_age_ok = (armed ? (age >= AgeW'(1) && age <= AgeW'(Delay + 1)) : age == '0);
    h_rdq_ok = (u_pace.buf_pace_rd_q == (pace_phase == ReadPhase + 1));
    h_full_ok = (u_pace.buf_pace_full_q || pace_waddr < Lag ||
            (pace_waddr == Lag && pace_phase <= ReadPhase));
    h_pack_ok = (!(tracking && age < written) || u_pace.buf_pace_pack_q[age-1] == taken);
    h_word_ok = (!(tracking && age >= written && age <= fetched) ||
            (u_pace.u_ring.fv_word[bit0] == taken && u_pace.u_ring.fv_addr == waddr0));
    h_rdata_ok = (!(tracking && age == fetched) ||
            (u_pace.buf_pace_rdata[bit0] == taken && u_pace.buf_pace_live_q && u_pace.buf_pace_rd_q));
    h_unpack_ok = (!(tracking && age > fetched) || u_pace.buf_pace_unpack_q[unpack_at] == taken);

    // One access a cycle on the one-port banks
    a_port_single_ok = (32'(bm_fetch) + 32'(bm_upd_rd) + 32'(bm_upd_wr) <= 1);

    // An update write follows its own read in the cycle before, with nothing between
    a_rmw_ok = (!(bm_upd_wr && !u_bitmap.buf_bm_wr_first_q) ||
            (rd_d && col_d == u_bitmap.buf_bm_wr_col_q && pair_d == u_bitmap.buf_bm_wr_pair_q));
  end

  always_ff @(posedge clk) begin
    if (!init && rst_n) begin
      a_pace_delay :
      assert (a_pace_delay_ok);
      h_phase :
      assert (h_phase_ok);
      h_waddr :
      assert (h_waddr_ok);
      h_full :
      assert (h_full_ok);
      h_nowrap :
      assert (h_nowrap_ok);
      h_rdq :
      assert (h_rdq_ok);
      h_age :
      assert (h_age_ok);
      h_pack :
      assert (h_pack_ok);
      h_word :
      assert (h_word_ok);
      h_rdata :
      assert (h_rdata_ok);
      h_unpack :
      assert (h_unpack_ok);
      a_port_single :
      assert (a_port_single_ok);
      a_rmw :
      assert (a_rmw_ok);
    end
  end

endmodule
