// Decoder syndrome flops of cgf_itr: SR and SC with their loads, write-backs, folds and read muxes.
// Every entry has its own fixed load lane, group decode and fold term, so no wide write mux is built,
// and the column parity step is computed once for the addressed group of 17 columns.
// The 64:1 group read is split into two registered 8:1 stages. The per-entry logic is one loop per
// group with unrolling disabled in Verilator, which keeps its model small.
module cgf_itr_state (
    clk,
    syn_hand_a,
    syn_hand_b,
    syn_hand_c,
    syn_col,
    syn_row,
    syn_prow,
    syn_cpar_valid,
    syn_cpar_group,
    syn_cpar_upd,
    itr_rd_col_s0,
    itr_rd_grp_s0,
    itr_rd_syn_s2,
    itr_upd_valid_s2,
    itr_upd_grp_s2,
    itr_upd_syn_s2,
    itr_clr_valid_s14,
    itr_clr_col_s14,
    itr_clr_grp_s14,
    itr_clr_lane_s14,
    itr_fold_row_s16,
    itr_fold_col_s16,
    itr_acc_q,
    itr_nonzero_q
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_frame.vh"
  `include "cgf_itr_lin.vh"

  localparam integer LoW = CGF_GW / 2;
  localparam integer HiW = CGF_GW - LoW;
  localparam integer NumLo = 1 << LoW;
  localparam integer NumHi = 1 << HiW;
  localparam integer GroupBits = CGF_NSOLV * CGF_SW;
  localparam integer CparBits = CGF_CPAR_COLS * CGF_SW;
  localparam integer CparPadCols = (1 << CGF_GW) * CGF_CPAR_COLS;

  // Column parity step and the row fold offset between column and row degrees
  localparam [CGF_SW*CGF_SW-1:0] CparMat = itr_shift_mat(CGF_PAR);
  localparam [CGF_SW*CGF_SW-1:0] FoldColMat = itr_shift_mat(CGF_COLS - CGF_ROWS);

  input wire clk;

  input wire syn_hand_a;
  input wire syn_hand_b;
  input wire syn_hand_c;
  input wire [CGF_COLS*CGF_SW-1:0] syn_col;
  input wire [CGF_INFO_ROWS*CGF_SW-1:0] syn_row;
  input wire [CGF_PAR*CGF_SW-1:0] syn_prow;
  input wire syn_cpar_valid;
  input wire [CGF_GW-1:0] syn_cpar_group;
  input wire [CGF_CPAR_COLS*CGF_SW-1:0] syn_cpar_upd;

  input wire itr_rd_col_s0;
  input wire [CGF_GW-1:0] itr_rd_grp_s0;
  output reg [GroupBits-1:0] itr_rd_syn_s2;

  input wire itr_upd_valid_s2;
  input wire [CGF_GW-1:0] itr_upd_grp_s2;
  input wire [GroupBits-1:0] itr_upd_syn_s2;

  input wire itr_clr_valid_s14;
  input wire itr_clr_col_s14;
  input wire [CGF_GW-1:0] itr_clr_grp_s14;
  input wire [CGF_NSOLV-1:0] itr_clr_lane_s14;

  input wire itr_fold_row_s16;
  input wire itr_fold_col_s16;
  input wire [CGF_GRID*CGF_SW-1:0] itr_acc_q;

  output reg itr_nonzero_q;

  // Testbenches compare these two by hierarchical name
  reg [CGF_ROWS*CGF_SW-1:0] itr_sr_q;
  reg [CGF_COLS*CGF_SW-1:0] itr_sc_q;

  function automatic [CGF_SW-1:0] itr_apply;
    input [CGF_SW-1:0] value;
    input [CGF_SW*CGF_SW-1:0] mat;
    integer i;
    begin
      for (i = 0; i < CGF_SW; i = i + 1) itr_apply[i] = ^(value & mat[i*CGF_SW+:CGF_SW]);
    end
  endfunction

  // Group decodes shared by all entries
  reg [CGF_GROUPS-1:0] itr_upd_hit_s2;
  reg [CGF_GROUPS-1:0] itr_clr_row_hit_s14;
  reg [CGF_GROUPS-1:0] itr_clr_col_hit_s14;
  reg [CGF_CPAR_GROUPS-1:0] itr_cpar_hit;

  always @* begin : group_decode
    integer g;
    for (g = 0; g < CGF_GROUPS; g = g + 1) begin
      itr_upd_hit_s2[g] = itr_upd_valid_s2 && (itr_upd_grp_s2 == g[CGF_GW-1:0]);
      itr_clr_row_hit_s14[g] = itr_clr_valid_s14 && !itr_clr_col_s14 &&
          (itr_clr_grp_s14 == g[CGF_GW-1:0]);
      itr_clr_col_hit_s14[g] = itr_clr_valid_s14 && itr_clr_col_s14 &&
          (itr_clr_grp_s14 == g[CGF_GW-1:0]);
    end
    for (g = 0; g < CGF_CPAR_GROUPS; g = g + 1)
    itr_cpar_hit[g] = syn_cpar_valid && (syn_cpar_group == g[CGF_GW-1:0]);
  end

  // Padded views for the group reads and the parity step
  wire [CGF_GRID*CGF_SW-1:0] itr_sr_pad;
  wire [CGF_GRID*CGF_SW-1:0] itr_sc_pad;
  wire [CparPadCols*CGF_SW-1:0] itr_sc_cpar_pad;

  assign itr_sr_pad[CGF_ROWS*CGF_SW-1:0] = itr_sr_q;
  assign itr_sc_pad[CGF_COLS*CGF_SW-1:0] = itr_sc_q;
  assign itr_sc_cpar_pad[CGF_COLS*CGF_SW-1:0] = itr_sc_q;

  // The reduced build fills the grid and has no padding
  generate
    if (CGF_GRID > CGF_ROWS) begin : gen_sr_pad
      assign itr_sr_pad[CGF_GRID*CGF_SW-1:CGF_ROWS*CGF_SW] = {(CGF_GRID - CGF_ROWS) * CGF_SW{1'b0}};
    end
    if (CGF_GRID > CGF_COLS) begin : gen_sc_pad
      assign itr_sc_pad[CGF_GRID*CGF_SW-1:CGF_COLS*CGF_SW] = {(CGF_GRID - CGF_COLS) * CGF_SW{1'b0}};
    end
    if (CparPadCols > CGF_COLS) begin : gen_cpar_pad
      assign itr_sc_cpar_pad[CparPadCols*CGF_SW-1:CGF_COLS*CGF_SW] =
          {(CparPadCols - CGF_COLS) * CGF_SW{1'b0}};
    end
  endgenerate

  // Column parity step, done once for the addressed group rather than in every column
  wire [CparBits-1:0] itr_cpar_cur = itr_sc_cpar_pad[syn_cpar_group*CparBits+:CparBits];
  reg  [CparBits-1:0] itr_cpar_next;

  always @* begin : cpar_step
    integer k;
    for (k = 0; k < CGF_CPAR_COLS; k = k + 1) begin
      itr_cpar_next[k*CGF_SW+:CGF_SW] = itr_apply(itr_cpar_cur[k*CGF_SW+:CGF_SW], CparMat) ^
          syn_cpar_upd[k*CGF_SW+:CGF_SW];
    end
  end

  // Next values, one block of code per group of NSOLV entries
  wire [CGF_ROWS*CGF_SW-1:0] itr_sr_next;
  wire [CGF_COLS*CGF_SW-1:0] itr_sc_next;

  genvar grp;
  generate
    for (grp = 0; grp < CGF_GROUPS; grp = grp + 1) begin : gen_group
      localparam integer First = grp * CGF_NSOLV;
      localparam integer Rows = (CGF_ROWS - First < CGF_NSOLV) ? CGF_ROWS - First : CGF_NSOLV;
      localparam integer Cols = (CGF_COLS - First < CGF_NSOLV) ? CGF_COLS - First : CGF_NSOLV;
      reg [Rows*CGF_SW-1:0] row_next;
      reg [Cols*CGF_SW-1:0] col_next;

      // Row syndromes
      always @* begin : row_step
        integer k;
        integer r;
        reg [CGF_SW-1:0] value;
        /* verilator unroll_disable */
        for (k = 0; k < Rows; k = k + 1) begin
          r = First + k;
          value = itr_sr_q[r*CGF_SW+:CGF_SW];
          if (r < CGF_HAND_A_ROWS ? syn_hand_a : r < CGF_INFO_ROWS ? syn_hand_b : syn_hand_c)
            row_next[k*CGF_SW+:CGF_SW] = (r < CGF_INFO_ROWS) ?
                syn_row[r*CGF_SW+:CGF_SW] : syn_prow[(r-CGF_INFO_ROWS)*CGF_SW+:CGF_SW];
          else if (itr_clr_row_hit_s14[grp] && itr_clr_lane_s14[k])
            row_next[k*CGF_SW+:CGF_SW] = {CGF_SW{1'b0}};
          else if (itr_fold_col_s16)
            row_next[k*CGF_SW+:CGF_SW] = value ^ itr_apply(itr_acc_q[r*CGF_SW+:CGF_SW], FoldColMat);
          else row_next[k*CGF_SW+:CGF_SW] = value;
        end
      end

      // Column syndromes, each with a fixed parity update lane
      always @* begin : col_step
        integer k;
        integer c;
        reg [CGF_SW-1:0] value;
        /* verilator unroll_disable */
        for (k = 0; k < Cols; k = k + 1) begin
          c = First + k;
          value = itr_sc_q[c*CGF_SW+:CGF_SW];
          if (c < CGF_INFO_COLS ? syn_hand_a : syn_hand_b)
            col_next[k*CGF_SW+:CGF_SW] = syn_col[c*CGF_SW+:CGF_SW];
          else if (itr_cpar_hit[c/CGF_CPAR_COLS])
            col_next[k*CGF_SW+:CGF_SW] = itr_cpar_next[(c%CGF_CPAR_COLS)*CGF_SW+:CGF_SW];
          else if (itr_upd_hit_s2[grp])
            col_next[k*CGF_SW+:CGF_SW] = itr_upd_syn_s2[k*CGF_SW+:CGF_SW];
          else if (itr_clr_col_hit_s14[grp] && itr_clr_lane_s14[k])
            col_next[k*CGF_SW+:CGF_SW] = {CGF_SW{1'b0}};
          else if (itr_fold_row_s16)
            col_next[k*CGF_SW+:CGF_SW] = value ^ itr_acc_q[c*CGF_SW+:CGF_SW];
          else col_next[k*CGF_SW+:CGF_SW] = value;
        end
      end

      assign itr_sr_next[First*CGF_SW+:Rows*CGF_SW] = row_next;
      assign itr_sc_next[First*CGF_SW+:Cols*CGF_SW] = col_next;
    end
  endgenerate

  always @(posedge clk) begin
    itr_sr_q <= itr_sr_next;
    itr_sc_q <= itr_sc_next;
  end

  // Group read, stage 1 picks the low group bits in each of NumHi blocks
  reg [NumHi*GroupBits-1:0] itr_rd_pick_s0;
  reg [NumHi*GroupBits-1:0] itr_rd_pick_s1;
  reg [HiW-1:0] itr_rd_hi_s1;

  always @* begin : read_pick
    integer h;
    integer j;
    itr_rd_pick_s0 = {(NumHi * GroupBits) {1'b0}};
    for (h = 0; h < NumHi; h = h + 1) begin
      for (j = 0; j < NumLo; j = j + 1) begin
        if (itr_rd_grp_s0[LoW-1:0] == j[LoW-1:0])
          itr_rd_pick_s0[h*GroupBits+:GroupBits] = itr_rd_col_s0 ?
              itr_sc_pad[(h*NumLo+j)*GroupBits+:GroupBits] :
              itr_sr_pad[(h*NumLo+j)*GroupBits+:GroupBits];
      end
    end
  end

  always @(posedge clk) begin
    itr_rd_pick_s1 <= itr_rd_pick_s0;
    itr_rd_hi_s1   <= itr_rd_grp_s0[CGF_GW-1:LoW];
  end

  // Group read, stage 2
  always @(posedge clk) begin : read_group
    integer h;
    for (h = 0; h < NumHi; h = h + 1) begin
      if (itr_rd_hi_s1 == h[HiW-1:0]) itr_rd_syn_s2 <= itr_rd_pick_s1[h*GroupBits+:GroupBits];
    end
  end

  // Nonzero tree, one group per first-level term
  reg [2*CGF_GROUPS-1:0] itr_nonzero_grp_q;

  always @(posedge clk) begin : nonzero_tree
    integer g;
    for (g = 0; g < CGF_GROUPS; g = g + 1) begin
      itr_nonzero_grp_q[g] <= |itr_sr_pad[g*GroupBits+:GroupBits];
      itr_nonzero_grp_q[CGF_GROUPS+g] <= |itr_sc_pad[g*GroupBits+:GroupBits];
    end
    itr_nonzero_q <= |itr_nonzero_grp_q;
  end

endmodule
