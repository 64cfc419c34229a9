// Column parity updates in groups of 17 columns. The column records of each parity word (17 or 18,
// fewer in the first and last word) are appended to the group being filled, so a word finishes at
// most one group. The block's last word also flushes the short group 60, and since we issue at
// most one group per cycle, finished groups wait in a two-entry queue.
module cgf_syn_cpar (
    clk,
    rst_n,
    syn_pcol_v_s3,
    syn_pcol_first_s3,
    syn_pcol_last_s3,
    syn_pcol_count_s3,
    syn_pcol_rec_s3,
    syn_cpar_push_en,
    syn_cpar_pop_en,
    syn_cpar_restart,
    syn_cpar_issued,
    syn_cpar_valid,
    syn_cpar_group,
    syn_cpar_upd
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"

  localparam integer SYN_RECS = (CGF_WORD + CGF_PAR - 2) / CGF_PAR;
  localparam integer SYN_NW = $clog2(SYN_RECS + 1);
  localparam integer SYN_GRP = CGF_CPAR_COLS;
  localparam integer SYN_GW = SYN_GRP * CGF_SW;
  localparam integer SYN_FW = $clog2(SYN_GRP);
  localparam integer SYN_TW = $clog2(2 * SYN_GRP + 1);
  localparam integer SYN_CPW = $clog2(CGF_CPAR_GROUPS);
  localparam integer SYN_QDEPTH = 2;
  localparam integer SYN_QW = $clog2(SYN_QDEPTH);
  localparam [SYN_TW-1:0] SYN_GRP_T = SYN_GRP[SYN_TW-1:0];
  localparam [SYN_QW-1:0] SYN_ONE_Q = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire syn_pcol_v_s3;
  input wire syn_pcol_first_s3;
  input wire syn_pcol_last_s3;
  input wire [SYN_NW-1:0] syn_pcol_count_s3;
  input wire [SYN_RECS*CGF_SW-1:0] syn_pcol_rec_s3;
  input wire syn_cpar_push_en;
  input wire syn_cpar_pop_en;
  input wire syn_cpar_restart;
  output reg [SYN_CPW-1:0] syn_cpar_issued;
  output reg syn_cpar_valid;
  output reg [SYN_CPW-1:0] syn_cpar_group;
  output reg [SYN_GW-1:0] syn_cpar_upd;

  // Append to the partial group
  reg [SYN_FW-1:0] syn_fill_q;
  reg [SYN_GW-1:0] syn_part_q;

  wire [SYN_FW-1:0] syn_fill = syn_pcol_first_s3 ? {SYN_FW{1'b0}} : syn_fill_q;
  wire [SYN_GW-1:0] syn_part = syn_pcol_first_s3 ? {SYN_GW{1'b0}} : syn_part_q;
  reg [2*SYN_GW-1:0] syn_placed;
  integer t;

  always @(*) begin
    syn_placed = {{(2 * SYN_GW - SYN_RECS * CGF_SW) {1'b0}}, syn_pcol_rec_s3};
    for (t = 0; t < SYN_FW; t = t + 1) begin
      if (syn_fill[t]) syn_placed = syn_placed << (CGF_SW << t);
    end
  end

  wire [SYN_GW-1:0] syn_grp0 = syn_part | syn_placed[SYN_GW-1:0];
  wire [SYN_GW-1:0] syn_grp1 = syn_placed[2*SYN_GW-1:SYN_GW];
  wire [SYN_TW-1:0] syn_total = {{(SYN_TW - SYN_FW) {1'b0}}, syn_fill} + {{(SYN_TW - SYN_NW) {1'b0}}, syn_pcol_count_s3};
  wire syn_full = syn_total >= SYN_GRP_T;
  wire [SYN_TW-1:0] syn_rest = syn_full ? syn_total - SYN_GRP_T : syn_total;
  wire syn_push0 = syn_full || (syn_pcol_last_s3 && syn_total != 0);
  wire syn_push1 = syn_pcol_last_s3 && syn_full && syn_rest != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) syn_fill_q <= {SYN_FW{1'b0}};
    else if (syn_pcol_v_s3) syn_fill_q <= syn_pcol_last_s3 ? {SYN_FW{1'b0}} : syn_rest[SYN_FW-1:0];
  end

  always @(posedge clk) begin
    if (syn_pcol_v_s3) syn_part_q <= syn_full ? syn_grp1 : syn_grp0;
  end

  // Queue of finished groups
  reg [SYN_GW-1:0] syn_queue_q[0:SYN_QDEPTH-1];
  reg [SYN_QW-1:0] syn_wr_q;
  reg [SYN_QW-1:0] syn_rd_q;
  reg [SYN_QW:0] syn_level_q;

  wire syn_restart = syn_pcol_v_s3 && syn_pcol_first_s3;
  wire syn_put0 = syn_pcol_v_s3 && syn_cpar_push_en && syn_push0;
  wire syn_put1 = syn_pcol_v_s3 && syn_cpar_push_en && syn_push1;
  wire syn_take = syn_cpar_pop_en && syn_level_q != 0 && !syn_restart;
  wire [SYN_QW-1:0] syn_wr = syn_restart ? {SYN_QW{1'b0}} : syn_wr_q;
  wire [SYN_QW-1:0] syn_wr_next = syn_wr + SYN_ONE_Q;
  wire [SYN_QW-1:0] syn_wr_step = (syn_put0 ? SYN_ONE_Q : {SYN_QW{1'b0}}) + (syn_put1 ? SYN_ONE_Q : {SYN_QW{1'b0}});
  wire [SYN_QW:0] syn_level = syn_restart ? {(SYN_QW + 1) {1'b0}} : syn_level_q - {{SYN_QW{1'b0}}, syn_take};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_wr_q <= {SYN_QW{1'b0}};
      syn_rd_q <= {SYN_QW{1'b0}};
      syn_level_q <= {(SYN_QW + 1) {1'b0}};
    end else begin
      syn_wr_q <= syn_wr + syn_wr_step;
      syn_rd_q <= syn_restart ? {SYN_QW{1'b0}} : syn_rd_q + (syn_take ? SYN_ONE_Q : {SYN_QW{1'b0}});
      syn_level_q <= syn_level + {{SYN_QW{1'b0}}, syn_put0} + {{SYN_QW{1'b0}}, syn_put1};
    end
  end

  always @(posedge clk) begin
    if (syn_put0) syn_queue_q[syn_wr] <= syn_grp0;
    if (syn_put1) syn_queue_q[syn_wr_next] <= syn_grp1;
  end

  // Issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_cpar_valid  <= 1'b0;
      syn_cpar_issued <= {SYN_CPW{1'b0}};
    end else begin
      syn_cpar_valid <= syn_take;
      if (syn_cpar_restart) syn_cpar_issued <= {SYN_CPW{1'b0}};
      else if (syn_take) syn_cpar_issued <= syn_cpar_issued + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (syn_take) begin
      syn_cpar_group <= syn_cpar_issued;
      syn_cpar_upd   <= syn_queue_q[syn_rd_q];
    end
  end

endmodule
