// Formal harness for cgf_csr: APB4 handshake, resets, interrupts and the mode controls
module cgf_csr_fv (
    input logic clk,
    input logic rst_n,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic [11:0] paddr,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic sts_oof,
    input logic sts_lof,
    input logic sts_oom,
    input logic sts_sd,
    input logic sts_sf,
    input logic sts_tx_underrun,
    input logic sts_flip_oob,
    input logic sts_fec_mode_tx,
    input logic sts_fec_mode_rx,
    input logic sts_fec_pending,
    input logic [31:0] sts_inj_count,
    input logic [15:0] sts_tx_discard,
    input logic [31:0] sts_rs_corrected,
    input logic [31:0] sts_rs_uncorrectable,
    input logic buf_pm_done,
    input logic buf_pm_done_decoded,
    input logic buf_pm_done_uncorr,
    input logic txf_info_valid,
    input logic txf_s_tvalid,
    input logic txf_s_tready,
    input logic pm_lat_valid,
    input logic [255:0] pm_latched
);

  localparam logic [11:0] ADDR_SCRATCH = 12'h004;
  localparam logic [11:0] ADDR_FEC_CTRL = 12'h008;
  localparam logic [11:0] ADDR_FEC_CMD = 12'h00C;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h090;

  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire csr_both_rst_n;
  wire csr_dp_rst_n;
  wire csr_dp_run;
  wire csr_fec_mode;
  wire [5:0] csr_fec_lead;
  wire csr_fec_commit;
  wire csr_fec_bypass;

  cgf_csr u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .presetn             (presetn),
      .psel                (psel),
      .penable             (penable),
      .paddr               (paddr),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .csr_both_rst_n      (csr_both_rst_n),
      .csr_dp_rst_n        (csr_dp_rst_n),
      .csr_dp_run          (csr_dp_run),
      .csr_inj_rand_en     (),
      .csr_inj_rand_thr    (),
      .csr_inj_mask_en     (),
      .csr_inj_mask_mfas   (),
      .csr_inj_mask_word   (),
      .csr_inj_mask        (),
      .csr_fec_mode        (csr_fec_mode),
      .csr_fec_lead        (csr_fec_lead),
      .csr_fec_commit      (csr_fec_commit),
      .csr_fec_bypass      (csr_fec_bypass),
      .csr_loop_line       (),
      .csr_loop_client     (),
      .csr_sd_thr          (),
      .csr_sf_thr          (),
      .sts_oof             (sts_oof),
      .sts_lof             (sts_lof),
      .sts_oom             (sts_oom),
      .sts_sd              (sts_sd),
      .sts_sf              (sts_sf),
      .sts_tx_underrun     (sts_tx_underrun),
      .sts_flip_oob        (sts_flip_oob),
      .sts_fec_mode_tx     (sts_fec_mode_tx),
      .sts_fec_mode_rx     (sts_fec_mode_rx),
      .sts_fec_pending     (sts_fec_pending),
      .sts_inj_count       (sts_inj_count),
      .sts_tx_discard      (sts_tx_discard),
      .sts_rs_corrected    (sts_rs_corrected),
      .sts_rs_uncorrectable(sts_rs_uncorrectable),
      .buf_pm_done         (buf_pm_done),
      .buf_pm_done_decoded (buf_pm_done_decoded),
      .buf_pm_done_uncorr  (buf_pm_done_uncorr),
      .txf_info_valid      (txf_info_valid),
      .txf_s_tvalid        (txf_s_tvalid),
      .txf_s_tready        (txf_s_tready),
      .pm_lat_valid        (pm_lat_valid),
      .pm_latched          (pm_latched)
  );

  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  // Power-up: both resets low together for three clocks
  logic [1:0] boot = 2'd0;

  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;

  always_comb if (boot != 2'd3) assume (!rst_n && !presetn);

  // Resets as the interface page counts them. Bit k of a history is the input sampled k edges
  // ago, and both histories restart from reset while both inputs are low.
  wire both_low = !rst_n && !presetn;
  logic [4:0] reg_seen;
  logic [4:0] dp_seen;

  always_ff @(posedge clk or posedge both_low) begin
    if (both_low) begin
      reg_seen <= '0;
      dp_seen  <= '0;
    end else begin
      reg_seen <= {reg_seen[3:0], presetn};
      dp_seen  <= {dp_seen[3:0], rst_n};
    end
  end

`ifdef FV_PULSE
  // Datapath reset of any width, register side out of reset
  always_comb if (boot == 2'd3) assume (presetn);
`else
  // Each reset input stays low for at least three clocks
  always_comb begin
    if (!reg_seen[0] && reg_seen[1]) assume (!presetn);
    if (!reg_seen[0] && !reg_seen[1] && reg_seen[2]) assume (!presetn);
    if (!dp_seen[0] && dp_seen[1]) assume (!rst_n);
    if (!dp_seen[0] && !dp_seen[1] && dp_seen[2]) assume (!rst_n);
  end
`endif

  // Register side out of reset from cycle 3 after presetn rises, in reset from cycle 3 after it
  // falls, samples and takes events only outside cycles 2 to 4
  wire reg_out = reg_seen[2];
  wire reg_ready = reg_seen[1] && reg_seen[2];
  wire reg_quiet = reg_seen[1] && reg_seen[2] && reg_seen[3] && reg_seen[4];
  wire dp_quiet = dp_seen[1] && dp_seen[2] && dp_seen[3] && dp_seen[4];

  // APB4 master
  wire access = psel && penable;
  logic setup_q;
  logic wait_q;
  logic done_q;
  logic [48:0] request_q;

  always_ff @(posedge clk) begin
    setup_q   <= psel && !penable;
    wait_q    <= access && !pready;
    done_q    <= access && pready;
    request_q <= {paddr, pwrite, pwdata, pstrb};
  end

  always_comb begin
    if (penable) assume (psel);
    if (psel && !pwrite) assume (pstrb == 4'd0);
    if (!init && (setup_q || wait_q))
      assume (access && {paddr, pwrite, pwdata, pstrb} == request_q);
    if (!init && done_q) assume (!penable);
    if (!init && !setup_q && !wait_q) assume (!penable);
  end

  // One accepted transfer
  wire accepted = access && pready;
  wire accepted_write = accepted && pwrite && !pslverr;
  wire [31:0] lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Interrupt events as the interface page lists them, against our own copy of the samples
  logic [12:0] shadow_q;
  logic [15:0] discard_q;
  logic [31:0] rs_uncorr_q;
  logic xfer_q;

  always_ff @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) begin
      shadow_q    <= 13'b0000000000101;
      discard_q   <= '0;
      rs_uncorr_q <= '0;
      xfer_q      <= 1'b0;
    end else begin
      xfer_q <= txf_s_tvalid && txf_s_tready;
      if (dp_quiet) begin
        shadow_q <= {
          2'b0,
          sts_fec_mode_rx,
          sts_fec_mode_tx,
          sts_flip_oob,
          2'b0,
          sts_sf,
          sts_sd,
          1'b0,
          sts_oom,
          sts_lof,
          sts_oof
        };
        discard_q <= sts_tx_discard;
        rs_uncorr_q <= sts_rs_uncorrectable;
      end
    end
  end

  wire [12:0] events = {
    pm_lat_valid,
    sts_rs_uncorrectable != rs_uncorr_q,
    sts_fec_mode_rx != shadow_q[10],
    sts_fec_mode_tx != shadow_q[9],
    sts_flip_oob && !shadow_q[8],
    sts_tx_discard != discard_q,
    txf_info_valid && !xfer_q,
    sts_sf && !shadow_q[5],
    sts_sd && !shadow_q[4],
    buf_pm_done && buf_pm_done_decoded && buf_pm_done_uncorr,
    sts_oom && !shadow_q[2],
    sts_lof && !shadow_q[1],
    sts_oof && !shadow_q[0]
  } & {13{dp_quiet && reg_quiet}};
  wire [12:0] clears = accepted_write && paddr[11:2] == ADDR_INT_STATUS[11:2] ? pwdata[12:0] & lanes[12:0] : '0;

  // Software-visible registers
  wire [12:0] int_status = u_csr.csr_int_status_q;
  wire [12:0] int_enable = u_csr.csr_int_enable_q;
  wire [31:0] scratch = u_csr.csr_scratch_q;
  wire [6:0] fec_ctrl = {u_csr.csr_fec_mode_q, u_csr.csr_fec_lead_q};

  logic [12:0] events_q;
  logic [12:0] clears_q;
  logic [12:0] int_status_q;
  logic [12:0] int_enable_q;
  logic [31:0] scratch_q;
  logic [6:0] fec_ctrl_q;
  logic fec_mode_q;
  logic [5:0] fec_lead_q;
  logic fec_bypass_q;
  logic accepted_q;
  logic reg_out_q;
  logic both_q;
  logic scratch_write_q;
  logic [31:0] scratch_want_q;
  logic ctrl_write_q;
  logic bypass_want_q;
  logic commit_q;

  always_ff @(posedge clk) begin
    events_q <= events;
    clears_q <= clears;
    int_status_q <= int_status;
    int_enable_q <= int_enable;
    scratch_q <= scratch;
    fec_ctrl_q <= fec_ctrl;
    fec_mode_q <= csr_fec_mode;
    fec_lead_q <= csr_fec_lead;
    fec_bypass_q <= csr_fec_bypass;
    accepted_q <= accepted;
    reg_out_q <= reg_out;
    both_q <= csr_both_rst_n;
    scratch_write_q <= accepted_write && paddr[11:2] == ADDR_SCRATCH[11:2];
    scratch_want_q <= (scratch & ~lanes) | (pwdata & lanes);
    ctrl_write_q <= accepted_write && paddr[11:2] == ADDR_FEC_CTRL[11:2] && pstrb[2];
    bypass_want_q <= pwdata[16];
    commit_q <= accepted_write && paddr[11:2] == ADDR_FEC_CMD[11:2] && pstrb[0] && pwdata[0];
  end

  wire settled = !init && reg_out && reg_out_q;

  always_ff @(posedge clk) begin
    if (!init) begin
`ifdef FV_PULSE
      // No commit reaches a datapath in reset, and no sample is taken from it
      a_commit_dp_out : assert (!csr_fec_commit || csr_dp_rst_n);
      a_dp_hold_in_reset : assert (csr_dp_rst_n || u_csr.csr_dp_hold);
`else
      // Ready exactly while the register side is out of reset
      a_ready : assert (pready == reg_ready);
      a_reg_reset : assert (u_csr.csr_reg_rst_n == reg_out);
      a_error_in_access : assert (!pslverr || accepted);
      a_read_quiet : assert (accepted && !pwrite || prdata == '0);

      // Nothing is taken outside an accepted transfer
      a_scratch_held : assert (!settled || accepted_q || scratch == scratch_q);
      a_enable_held : assert (!settled || accepted_q || int_enable == int_enable_q);
      a_ctrl_held : assert (!settled || accepted_q || fec_ctrl == fec_ctrl_q);
      a_scratch_write : assert (!settled || !scratch_write_q || scratch == scratch_want_q);

      // Reset chains against the input histories
      a_dp_chain :
      assert ({u_csr.u_rst.rst_dp_chain_q, u_csr.u_rst.u_dp_sync.sync_q} == {
                           dp_seen[4:2], dp_seen[1:0]});
      a_reg_chain :
      assert ({u_csr.u_rst.rst_reg_chain_q, u_csr.u_rst.u_reg_sync.sync_q} == {
                            reg_seen[4:2], reg_seen[1:0]});

      // Samples of the datapath as the interface page describes them
      a_samples :
      assert ({u_csr.csr_mode_rx_q, u_csr.csr_mode_tx_q, u_csr.csr_flip_oob_q,
                           u_csr.csr_sf_q, u_csr.csr_sd_q, u_csr.csr_oom_q, u_csr.csr_lof_q,
                           u_csr.csr_oof_q} == {shadow_q[10:8], shadow_q[5:4], shadow_q[2:0]});
      a_sample_counts :
      assert (u_csr.csr_discard_q == discard_q &&
                                u_csr.csr_rs_uncorr_q == rs_uncorr_q &&
                                u_csr.csr_tx_xfer_q == xfer_q);

      // Sticky bits: set by an event, cleared by writing 1, the event winning a tie
      a_status_rule : assert (!settled || int_status == ((int_status_q & ~clears_q) | events_q));
      a_irq : assert (!settled || irq == |(int_status_q & int_enable_q));

      // Committed mode and lead move only with the commit pulse, which follows an accepted commit
      a_commit_source : assert (!csr_fec_commit || commit_q);
      a_mode_with_commit :
      assert (!both_q || !csr_both_rst_n || csr_fec_commit ||
                                   {csr_fec_mode, csr_fec_lead} == {fec_mode_q, fec_lead_q});
      a_commit_dp_out : assert (!csr_fec_commit || csr_dp_rst_n);

      // Bypass follows FEC_CTRL.BYPASS from the cycle after the access
      a_bypass_write :
      assert (!both_q || !csr_both_rst_n ||
                               csr_fec_bypass == (ctrl_write_q ? bypass_want_q : fec_bypass_q));
`endif
    end
  end

endmodule
