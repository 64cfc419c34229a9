// APB4 register file with interrupts and the two reset domains.
// Transfers complete in their first access cycle while the register side is out of reset.
// Datapath status is sampled into the register side and controls are copied out to the
// datapath, each copy frozen while the other side's reset is requested or held.
module cgf_csr (
    clk,
    rst_n,
    presetn,
    psel,
    penable,
    paddr,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    csr_both_rst_n,
    csr_dp_rst_n,
    csr_dp_run,
    csr_inj_rand_en,
    csr_inj_rand_thr,
    csr_inj_mask_en,
    csr_inj_mask_mfas,
    csr_inj_mask_word,
    csr_inj_mask,
    csr_fec_mode,
    csr_fec_lead,
    csr_fec_commit,
    csr_fec_bypass,
    csr_loop_line,
    csr_loop_client,
    csr_sd_thr,
    csr_sf_thr,
    sts_oof,
    sts_lof,
    sts_oom,
    sts_sd,
    sts_sf,
    sts_tx_underrun,
    sts_flip_oob,
    sts_fec_mode_tx,
    sts_fec_mode_rx,
    sts_fec_pending,
    sts_inj_count,
    sts_tx_discard,
    sts_rs_corrected,
    sts_rs_uncorrectable,
    buf_pm_done,
    buf_pm_done_decoded,
    buf_pm_done_uncorr,
    txf_info_valid,
    txf_s_tvalid,
    txf_s_tready,
    pm_lat_valid,
    pm_latched
);

  parameter integer PM_REGS = 8;
  parameter [31:0] SD_THR_RESET = 32'h00418937;
  parameter [31:0] SF_THR_RESET = 32'h00C49BA5;

  localparam integer AW = 12;
  localparam integer DW = 32;
  localparam integer SW = DW / 8;
  localparam integer IW = AW - 2;
  localparam integer MASK_REGS = 16;
  localparam integer MASK_W = MASK_REGS * DW;
  localparam integer FWW = 8;
  localparam integer LEAD_W = 6;
  localparam integer DISC_W = 16;
  localparam integer THR_W = 16;
  localparam integer PM_IW = $clog2(PM_REGS);
  localparam [3:0] MASK_LAST = 4'd15;

  // Register word indices (byte offset / 4)
  localparam [IW-1:0] REG_ID = 10'd0;
  localparam [IW-1:0] REG_SCRATCH = 10'd1;
  localparam [IW-1:0] REG_FEC_CTRL = 10'd2;
  localparam [IW-1:0] REG_FEC_CMD = 10'd3;
  localparam [IW-1:0] REG_LOOP_CTRL = 10'd4;
  localparam [IW-1:0] REG_INJ_CTRL = 10'd5;
  localparam [IW-1:0] REG_INJ_THR = 10'd6;
  localparam [IW-1:0] REG_INJ_COUNT = 10'd7;
  localparam [IW-1:0] REG_SD_THR = 10'd8;
  localparam [IW-1:0] REG_SF_THR = 10'd9;
  localparam [IW-1:0] REG_INJ_MASK = 10'd16;
  localparam [IW-1:0] REG_STATUS = 10'd32;
  localparam [IW-1:0] REG_TX_DISCARD = 10'd33;
  localparam [IW-1:0] REG_RS_CORR = 10'd34;
  localparam [IW-1:0] REG_RS_UNCORR = 10'd35;
  localparam [IW-1:0] REG_INT_STATUS = 10'd36;
  localparam [IW-1:0] REG_INT_ENABLE = 10'd37;
  localparam [IW-1:0] REG_PM = 10'd64;

  localparam [DW-1:0] ID_VALUE = 32'h43474601;

  // FEC_CTRL fields
  localparam integer FEC_MODE_BIT = 0;
  localparam integer FEC_LEAD_LSB = 8;
  localparam integer FEC_BYPASS_BIT = 16;
  localparam [LEAD_W-1:0] LEAD_RESET = 6'd32;
  localparam [LEAD_W-1:0] LEAD_MIN = 6'd32;
  localparam [LEAD_W-1:0] LEAD_MAX = 6'd62;

  // INJ_CTRL fields
  localparam integer INJ_RAND_BIT = 0;
  localparam integer INJ_MASK_BIT = 1;
  localparam integer INJ_MFAS_LSB = 16;
  localparam integer INJ_WORD_LSB = 24;

  // Interrupt bits
  localparam integer INT_OOF = 0;
  localparam integer INT_LOF = 1;
  localparam integer INT_OOM = 2;
  localparam integer INT_UNCORR = 3;
  localparam integer INT_SD = 4;
  localparam integer INT_SF = 5;
  localparam integer INT_TX_UNDERRUN = 6;
  localparam integer INT_TX_DISCARD = 7;
  localparam integer INT_FLIP_OOB = 8;
  localparam integer INT_MODE_TX = 9;
  localparam integer INT_MODE_RX = 10;
  localparam integer INT_RS_UNCORR = 11;
  localparam integer INT_PM_TICK = 12;
  localparam integer INTS = 13;

  input wire clk;
  input wire rst_n;
  input wire presetn;

  input wire psel;
  input wire penable;
  input wire [AW-1:0] paddr;
  input wire pwrite;
  input wire [DW-1:0] pwdata;
  input wire [SW-1:0] pstrb;
  input wire [2:0] pprot;
  output reg [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg irq;

  output wire csr_both_rst_n;
  output wire csr_dp_rst_n;
  output wire csr_dp_run;

  output reg csr_inj_rand_en;
  output reg [THR_W-1:0] csr_inj_rand_thr;
  output reg csr_inj_mask_en;
  output reg [FWW-1:0] csr_inj_mask_mfas;
  output reg [FWW-1:0] csr_inj_mask_word;
  output reg [MASK_W-1:0] csr_inj_mask;
  output reg csr_fec_mode;
  output reg [LEAD_W-1:0] csr_fec_lead;
  output reg csr_fec_commit;
  output wire csr_fec_bypass;
  output reg csr_loop_line;
  output reg csr_loop_client;
  output reg [DW-1:0] csr_sd_thr;
  output reg [DW-1:0] csr_sf_thr;

  input wire sts_oof;
  input wire sts_lof;
  input wire sts_oom;
  input wire sts_sd;
  input wire sts_sf;
  input wire sts_tx_underrun;
  input wire sts_flip_oob;
  input wire sts_fec_mode_tx;
  input wire sts_fec_mode_rx;
  input wire sts_fec_pending;
  input wire [DW-1:0] sts_inj_count;
  input wire [DISC_W-1:0] sts_tx_discard;
  input wire [DW-1:0] sts_rs_corrected;
  input wire [DW-1:0] sts_rs_uncorrectable;
  input wire buf_pm_done;
  input wire buf_pm_done_decoded;
  input wire buf_pm_done_uncorr;
  input wire txf_info_valid;
  input wire txf_s_tvalid;
  input wire txf_s_tready;
  input wire pm_lat_valid;
  input wire [PM_REGS*DW-1:0] pm_latched;

  // Resets
  wire csr_reg_rst_n;
  wire csr_reg_run;
  wire csr_reg_hold;
  wire csr_dp_hold;

  cgf_csr_rst u_rst (
      .clk         (clk),
      .rst_n       (rst_n),
      .presetn     (presetn),
      .rst_both_n  (csr_both_rst_n),
      .rst_dp_n    (csr_dp_rst_n),
      .rst_dp_run  (csr_dp_run),
      .rst_dp_hold (csr_dp_hold),
      .rst_reg_n   (csr_reg_rst_n),
      .rst_reg_run (csr_reg_run),
      .rst_reg_hold(csr_reg_hold)
  );

  // Registers
  reg [DW-1:0] csr_scratch_q;
  reg csr_fec_mode_q;
  reg [LEAD_W-1:0] csr_fec_lead_q;
  reg csr_fec_bypass_q;
  reg csr_loop_line_q;
  reg csr_loop_client_q;
  reg csr_inj_rand_en_q;
  reg csr_inj_mask_en_q;
  reg [FWW-1:0] csr_inj_mfas_q;
  reg [FWW-1:0] csr_inj_word_q;
  reg [THR_W-1:0] csr_inj_thr_q;
  reg [DW-1:0] csr_sd_thr_q;
  reg [DW-1:0] csr_sf_thr_q;
  reg [MASK_W-1:0] csr_inj_mask_q;
  reg [INTS-1:0] csr_int_status_q;
  reg [INTS-1:0] csr_int_enable_q;

  // Datapath samples
  reg csr_oof_q;
  reg csr_lof_q;
  reg csr_oom_q;
  reg csr_sd_q;
  reg csr_sf_q;
  reg csr_underrun_q;
  reg csr_flip_oob_q;
  reg csr_mode_tx_q;
  reg csr_mode_rx_q;
  reg csr_pending_q;
  reg [DISC_W-1:0] csr_discard_q;
  reg [DW-1:0] csr_rs_uncorr_q;
  reg csr_tx_xfer_q;

  // Transfer decode
  wire [IW-1:0] csr_index;
  wire csr_access;
  wire csr_write;
  wire [DW-1:0] csr_strobe_mask;
  wire [DW-1:0] csr_wdata_on;
  reg csr_mapped;
  reg csr_read_only;
  wire csr_commit_bit;
  wire csr_lead_ok;
  wire csr_commit_bad;
  wire csr_error;
  wire csr_write_ok;

  assign csr_index = paddr[AW-1:2];
  assign csr_access = psel & penable;

  assign pready = csr_reg_run;

  genvar lane;
  generate
    for (lane = 0; lane < SW; lane = lane + 1) begin : g_strobe
      assign csr_strobe_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  endgenerate

  assign csr_wdata_on = pwdata & csr_strobe_mask;

  always @(*) begin
    csr_mapped = 1'b0;
    csr_read_only = 1'b0;
    case (csr_index)
      REG_ID, REG_INJ_COUNT, REG_STATUS, REG_TX_DISCARD, REG_RS_CORR, REG_RS_UNCORR: begin
        csr_mapped = 1'b1;
        csr_read_only = 1'b1;
      end
      REG_SCRATCH, REG_FEC_CTRL, REG_FEC_CMD, REG_LOOP_CTRL, REG_INJ_CTRL, REG_INJ_THR, REG_SD_THR,
      REG_SF_THR, REG_INT_STATUS, REG_INT_ENABLE: begin
        csr_mapped = 1'b1;
      end
      default: begin
        if (csr_index[IW-1:4] == REG_INJ_MASK[IW-1:4]) begin
          csr_mapped = 1'b1;
        end else if (csr_index[IW-1:PM_IW] == REG_PM[IW-1:PM_IW]) begin
          csr_mapped = 1'b1;
          csr_read_only = 1'b1;
        end
      end
    endcase
  end

  // A commit is refused when the transmitter cannot take it
  assign csr_commit_bit = pstrb[0] & pwdata[0];
  assign csr_lead_ok = csr_fec_lead_q >= LEAD_MIN && csr_fec_lead_q <= LEAD_MAX;
  assign csr_commit_bad = csr_index == REG_FEC_CMD && csr_commit_bit && (csr_dp_hold || !csr_lead_ok);

  assign csr_error = !csr_mapped || (pwrite && (csr_read_only || csr_commit_bad));
  assign pslverr = csr_access & pready & csr_error;

  assign csr_write = csr_access & pready & pwrite;
  assign csr_write_ok = csr_write & ~csr_error;

  wire [DW-1:0] csr_fec_ctrl_rd;
  wire [DW-1:0] csr_loop_rd;
  wire [DW-1:0] csr_inj_ctrl_rd;
  wire [DW-1:0] csr_status_rd;

  assign csr_fec_ctrl_rd = {15'd0, csr_fec_bypass_q, 2'd0, csr_fec_lead_q, 7'd0, csr_fec_mode_q};
  assign csr_loop_rd = {30'd0, csr_loop_client_q, csr_loop_line_q};
  assign csr_inj_ctrl_rd = {
    csr_inj_word_q, csr_inj_mfas_q, 14'd0, csr_inj_mask_en_q, csr_inj_rand_en_q
  };
  assign csr_status_rd = {
    21'd0,
    csr_pending_q,
    csr_mode_rx_q,
    csr_mode_tx_q,
    1'b0,
    csr_flip_oob_q,
    csr_underrun_q,
    csr_sf_q,
    csr_sd_q,
    csr_oom_q,
    csr_lof_q,
    csr_oof_q
  };

  // Addressed register and its byte-lane merge with the write data
  wire [3:0] csr_mask_index;
  reg [DW-1:0] csr_current;
  wire [DW-1:0] csr_merged;

  assign csr_mask_index = MASK_LAST - csr_index[3:0];

  always @(*) begin
    case (csr_index)
      REG_ID: csr_current = ID_VALUE;
      REG_SCRATCH: csr_current = csr_scratch_q;
      REG_FEC_CTRL: csr_current = csr_fec_ctrl_rd;
      REG_LOOP_CTRL: csr_current = csr_loop_rd;
      REG_INJ_CTRL: csr_current = csr_inj_ctrl_rd;
      REG_INJ_THR: csr_current = {16'd0, csr_inj_thr_q};
      REG_INJ_COUNT: csr_current = sts_inj_count;
      REG_SD_THR: csr_current = csr_sd_thr_q;
      REG_SF_THR: csr_current = csr_sf_thr_q;
      REG_STATUS: csr_current = csr_status_rd;
      REG_TX_DISCARD: csr_current = {16'd0, sts_tx_discard};
      REG_RS_CORR: csr_current = sts_rs_corrected;
      REG_RS_UNCORR: csr_current = sts_rs_uncorrectable;
      REG_INT_STATUS: csr_current = {{DW - INTS{1'b0}}, csr_int_status_q};
      REG_INT_ENABLE: csr_current = {{DW - INTS{1'b0}}, csr_int_enable_q};
      default: begin
        if (csr_index[IW-1:4] == REG_INJ_MASK[IW-1:4])
          csr_current = csr_inj_mask_q[csr_mask_index*DW+:DW];
        else csr_current = pm_latched[csr_index[PM_IW-1:0]*DW+:DW];
      end
    endcase
  end

  assign csr_merged = (csr_current & ~csr_strobe_mask) | csr_wdata_on;

  // Register writes
  always @(posedge clk or negedge csr_reg_rst_n) begin
    if (!csr_reg_rst_n) begin
      csr_scratch_q     <= {DW{1'b0}};
      csr_fec_mode_q    <= 1'b0;
      csr_fec_lead_q    <= LEAD_RESET;
      csr_loop_line_q   <= 1'b0;
      csr_loop_client_q <= 1'b0;
      csr_inj_rand_en_q <= 1'b0;
      csr_inj_mask_en_q <= 1'b0;
      csr_inj_mfas_q    <= {FWW{1'b0}};
      csr_inj_word_q    <= {FWW{1'b0}};
      csr_inj_thr_q     <= {THR_W{1'b0}};
      csr_sd_thr_q      <= SD_THR_RESET;
      csr_sf_thr_q      <= SF_THR_RESET;
      csr_int_enable_q  <= {INTS{1'b0}};
    end else if (csr_write_ok) begin
      case (csr_index)
        REG_SCRATCH: csr_scratch_q <= csr_merged;
        REG_FEC_CTRL: begin
          csr_fec_mode_q <= csr_merged[FEC_MODE_BIT];
          csr_fec_lead_q <= csr_merged[FEC_LEAD_LSB+:LEAD_W];
        end
        REG_LOOP_CTRL: begin
          csr_loop_line_q   <= csr_merged[0];
          csr_loop_client_q <= csr_merged[1];
        end
        REG_INJ_CTRL: begin
          csr_inj_rand_en_q <= csr_merged[INJ_RAND_BIT];
          csr_inj_mask_en_q <= csr_merged[INJ_MASK_BIT];
          csr_inj_mfas_q    <= csr_merged[INJ_MFAS_LSB+:FWW];
          csr_inj_word_q    <= csr_merged[INJ_WORD_LSB+:FWW];
        end
        REG_INJ_THR: csr_inj_thr_q <= csr_merged[THR_W-1:0];
        REG_SD_THR: csr_sd_thr_q <= csr_merged;
        REG_SF_THR: csr_sf_thr_q <= csr_merged;
        REG_INT_ENABLE: csr_int_enable_q <= csr_merged[INTS-1:0];
        default: ;
      endcase
    end
  end

  // Injector mask
  always @(posedge clk or negedge csr_reg_rst_n) begin
    if (!csr_reg_rst_n) begin
      csr_inj_mask_q <= {MASK_W{1'b0}};
    end else if (csr_write_ok && csr_index[IW-1:4] == REG_INJ_MASK[IW-1:4]) begin
      csr_inj_mask_q[csr_mask_index*DW+:DW] <= csr_merged;
    end
  end

  // Bypass request, cleared only by both resets so that a register reset keeps bypass
  always @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) csr_fec_bypass_q <= 1'b0;
    else if (csr_write_ok && csr_index == REG_FEC_CTRL)
      csr_fec_bypass_q <= csr_merged[FEC_BYPASS_BIT];
  end

  // Datapath samples, frozen while the datapath reset is requested or held. They start at the
  // datapath's own reset values so that power-up raises no event.
  wire csr_sample;

  assign csr_sample = ~csr_dp_hold;

  always @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) begin
      csr_oof_q       <= 1'b1;
      csr_lof_q       <= 1'b0;
      csr_oom_q       <= 1'b1;
      csr_sd_q        <= 1'b0;
      csr_sf_q        <= 1'b0;
      csr_underrun_q  <= 1'b0;
      csr_flip_oob_q  <= 1'b0;
      csr_mode_tx_q   <= 1'b0;
      csr_mode_rx_q   <= 1'b0;
      csr_pending_q   <= 1'b0;
      csr_discard_q   <= {DISC_W{1'b0}};
      csr_rs_uncorr_q <= {DW{1'b0}};
    end else if (csr_sample) begin
      csr_oof_q       <= sts_oof;
      csr_lof_q       <= sts_lof;
      csr_oom_q       <= sts_oom;
      csr_sd_q        <= sts_sd;
      csr_sf_q        <= sts_sf;
      csr_underrun_q  <= sts_tx_underrun;
      csr_flip_oob_q  <= sts_flip_oob;
      csr_mode_tx_q   <= sts_fec_mode_tx;
      csr_mode_rx_q   <= sts_fec_mode_rx;
      csr_pending_q   <= sts_fec_pending;
      csr_discard_q   <= sts_tx_discard;
      csr_rs_uncorr_q <= sts_rs_uncorrectable;
    end
  end

  // The transfer of a slot's request cycle, compared with the slot in the next cycle. It is not
  // frozen with the samples, because a slot right after the hold would meet a stale transfer.
  always @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) csr_tx_xfer_q <= 1'b0;
    else csr_tx_xfer_q <= txf_s_tvalid & txf_s_tready;
  end

  // Events
  wire [INTS-1:0] csr_event;
  wire [INTS-1:0] csr_event_on;
  wire [INTS-1:0] csr_clear;

  assign csr_event[INT_OOF] = sts_oof & ~csr_oof_q;
  assign csr_event[INT_LOF] = sts_lof & ~csr_lof_q;
  assign csr_event[INT_OOM] = sts_oom & ~csr_oom_q;
  assign csr_event[INT_UNCORR] = buf_pm_done & buf_pm_done_decoded & buf_pm_done_uncorr;
  assign csr_event[INT_SD] = sts_sd & ~csr_sd_q;
  assign csr_event[INT_SF] = sts_sf & ~csr_sf_q;
  assign csr_event[INT_TX_UNDERRUN] = txf_info_valid & ~csr_tx_xfer_q;
  assign csr_event[INT_TX_DISCARD] = sts_tx_discard != csr_discard_q;
  assign csr_event[INT_FLIP_OOB] = sts_flip_oob & ~csr_flip_oob_q;
  assign csr_event[INT_MODE_TX] = sts_fec_mode_tx ^ csr_mode_tx_q;
  assign csr_event[INT_MODE_RX] = sts_fec_mode_rx ^ csr_mode_rx_q;
  assign csr_event[INT_RS_UNCORR] = sts_rs_uncorrectable != csr_rs_uncorr_q;
  assign csr_event[INT_PM_TICK] = pm_lat_valid;

  assign csr_event_on = csr_event & {INTS{csr_sample & ~csr_reg_hold}};
  assign csr_clear = (csr_write_ok && csr_index == REG_INT_STATUS) ? csr_wdata_on[INTS-1:0] : {INTS{1'b0}};

  // Sticky status, an event wins over a clear in the same cycle
  always @(posedge clk or negedge csr_reg_rst_n) begin
    if (!csr_reg_rst_n) begin
      csr_int_status_q <= {INTS{1'b0}};
      irq              <= 1'b0;
    end else begin
      csr_int_status_q <= (csr_int_status_q & ~csr_clear) | csr_event_on;
      irq              <= |(csr_int_status_q & csr_int_enable_q);
    end
  end

  // Read data
  always @(*) begin
    if (csr_access && pready && !pwrite && csr_mapped) prdata = csr_current;
    else prdata = {DW{1'b0}};
  end

  // Controls to the datapath, frozen while the register reset is requested or held. Mode and
  // lead travel with the commit pulse, so a commit never meets a stale request.
  wire csr_commit;

  assign csr_commit = csr_write_ok && csr_index == REG_FEC_CMD && csr_commit_bit;

  always @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) begin
      csr_inj_rand_en   <= 1'b0;
      csr_inj_rand_thr  <= {THR_W{1'b0}};
      csr_inj_mask_en   <= 1'b0;
      csr_inj_mask_mfas <= {FWW{1'b0}};
      csr_inj_mask_word <= {FWW{1'b0}};
      csr_inj_mask      <= {MASK_W{1'b0}};
      csr_loop_line     <= 1'b0;
      csr_loop_client   <= 1'b0;
      csr_sd_thr        <= SD_THR_RESET;
      csr_sf_thr        <= SF_THR_RESET;
    end else if (!csr_reg_hold) begin
      csr_inj_rand_en   <= csr_inj_rand_en_q;
      csr_inj_rand_thr  <= csr_inj_thr_q;
      csr_inj_mask_en   <= csr_inj_mask_en_q;
      csr_inj_mask_mfas <= csr_inj_mfas_q;
      csr_inj_mask_word <= csr_inj_word_q;
      csr_inj_mask      <= csr_inj_mask_q;
      csr_loop_line     <= csr_loop_line_q;
      csr_loop_client   <= csr_loop_client_q;
      csr_sd_thr        <= csr_sd_thr_q;
      csr_sf_thr        <= csr_sf_thr_q;
    end
  end

  always @(posedge clk or negedge csr_both_rst_n) begin
    if (!csr_both_rst_n) begin
      csr_fec_mode   <= 1'b0;
      csr_fec_lead   <= LEAD_RESET;
      csr_fec_commit <= 1'b0;
    end else begin
      csr_fec_commit <= csr_commit;
      if (csr_commit) begin
        csr_fec_mode <= csr_fec_mode_q;
        csr_fec_lead <= csr_fec_lead_q;
      end
    end
  end

  assign csr_fec_bypass = csr_fec_bypass_q;

endmodule
