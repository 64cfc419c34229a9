// Dynamic reverting for cgf_itr. We keep the rows that were zero at load, the clean-row snapshot,
// the revert marks and, per column, the tentative flips of the last two column passes. A row that
// was clean in column pass k and fails in row pass k+1 is marked, and each column of pass k+1 gets
// its tentative flips on marked rows undone as it is issued. A column correction that touches a row
// zero at load is vetoed. A quiet component that takes flips only from three-flip decodes onto
// quiet crossings and reads zero again flags the block as a dead pattern. Stage suffixes count
// cycles after the announcement (_u), the result (_r) or the flip matrix (_f).
module cgf_rvt (
    clk,
    rst_n,
    itr_pre_valid,
    itr_pre_pass,
    itr_pre_group,
    itr_res_valid,
    itr_res_col,
    itr_res_pass,
    itr_res_group,
    itr_res_fail,
    itr_res_nerr,
    itr_res_pos,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_group,
    itr_flip_map,
    itr_blk_done,
    rvt_undo_valid,
    rvt_undo_row,
    rvt_veto,
    rvt_flip_map,
    rvt_blk_dead,
    sts_flip_oob
);

  `include "cgf_code.vh"
  `include "cgf_sched.vh"

  localparam integer ErrW = 2;
  localparam integer Undos = 3;
  localparam integer Entries = CGF_NSOLV * Undos;
  localparam integer EntryW = CGF_RW + 1;
  localparam integer RecW = Entries * EntryW;
  localparam integer RecDepth = 2 * CGF_GROUPS;
  localparam integer RecAw = CGF_GW + 1;
  localparam integer LastPassInt = CGF_HALF_PASSES / 2;
  localparam [2:0] FirstPass = 3'd1;
  localparam [2:0] LastPass = LastPassInt[2:0];

  input wire clk;
  input wire rst_n;

  input wire itr_pre_valid;
  input wire [2:0] itr_pre_pass;
  input wire [CGF_GW-1:0] itr_pre_group;

  input wire itr_res_valid;
  input wire itr_res_col;
  input wire [2:0] itr_res_pass;
  input wire [CGF_GW-1:0] itr_res_group;
  input wire [CGF_NSOLV-1:0] itr_res_fail;
  input wire [CGF_NSOLV*ErrW-1:0] itr_res_nerr;
  input wire [Entries*CGF_RW-1:0] itr_res_pos;

  input wire itr_flip_valid;
  input wire itr_flip_col;
  input wire [CGF_GW-1:0] itr_flip_group;
  input wire [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  input wire itr_blk_done;

  output reg [Entries-1:0] rvt_undo_valid;
  output reg [Entries*CGF_RW-1:0] rvt_undo_row;
  output reg [CGF_NSOLV-1:0] rvt_veto;
  output wire [CGF_NSOLV*CGF_GRID-1:0] rvt_flip_map;
  output wire rvt_blk_dead;
  output wire sts_flip_oob;

  // Row state: zero at load, marks of this row pass, clean snapshot of the running column pass, and
  // the snapshot that the running row pass builds for the next column pass
  reg [CGF_GRID-1:0] rvt_zero_q;
  reg [CGF_GRID-1:0] rvt_mark_q;
  reg [CGF_GRID-1:0] rvt_clean_q;
  reg [CGF_GRID-1:0] rvt_clean_next_q;

  // Dead-pattern state: components quiet after their last pass, lanes of the running half-pass
  // whose three flips all land on quiet crossings, and the crossings those flips hit
  reg [CGF_GRID-1:0] rvt_row_quiet_q;
  reg [CGF_GRID-1:0] rvt_col_quiet_q;
  reg [CGF_GRID-1:0] rvt_triple_q;
  reg [CGF_GRID-1:0] rvt_row_hit_q;
  reg [CGF_GRID-1:0] rvt_row_mixed_q;
  reg [CGF_GRID-1:0] rvt_col_hit_q;
  reg [CGF_GRID-1:0] rvt_col_mixed_q;
  reg rvt_dead_q;

  wire rvt_row_res = itr_res_valid && !itr_res_col;
  wire rvt_col_res = itr_res_valid && itr_res_col;
  wire [CGF_NSOLV-1:0] rvt_clean_slice = rvt_clean_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV];

  // Mark rule: a row that was clean in the last column pass and fails now
  wire [CGF_NSOLV-1:0] rvt_mark_new = (itr_res_pass == FirstPass) ? {CGF_NSOLV{1'b0}} :
      itr_res_fail & rvt_clean_slice;

  wire rvt_snapshot = itr_pre_valid && (itr_pre_group == {CGF_GW{1'b0}});

  // Row pass 1 reads the syndromes as loaded, and only a zero syndrome succeeds with no error
  reg [CGF_NSOLV-1:0] rvt_zero_new;

  always @* begin : zero_rows
    integer k;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_zero_new[k] = !itr_res_fail[k] && (itr_res_nerr[k*ErrW+:ErrW] == {ErrW{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvt_zero_q <= {CGF_GRID{1'b0}};
      rvt_mark_q <= {CGF_GRID{1'b0}};
      rvt_clean_q <= {CGF_GRID{1'b0}};
      rvt_clean_next_q <= {CGF_GRID{1'b0}};
    end else begin
      if (rvt_row_res && itr_res_pass == FirstPass) begin
        rvt_zero_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= rvt_zero_new;
      end

      if (itr_blk_done || (rvt_row_res && itr_res_group == {CGF_GW{1'b0}})) begin
        rvt_mark_q <= {CGF_GRID{1'b0}};
      end
      if (rvt_row_res) begin
        rvt_mark_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= rvt_mark_new;
        rvt_clean_next_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= ~itr_res_fail | rvt_mark_new;
      end

      if (rvt_snapshot) rvt_clean_q <= rvt_clean_next_q;
      if (itr_blk_done || (rvt_row_res && itr_res_pass == FirstPass)) begin
        rvt_clean_q <= {CGF_GRID{1'b0}};
      end
    end
  end

  // Tentative flip records, one word per pass parity and group
  wire rvt_rec_re_u0 = itr_pre_valid && (itr_pre_pass != FirstPass);
  wire [RecAw-1:0] rvt_rec_raddr_u0 = {~itr_pre_pass[0], itr_pre_group};
  wire [RecW-1:0] rvt_rec_u1;
  reg rvt_rec_we_r1;
  reg [RecAw-1:0] rvt_rec_waddr_r1;
  reg [RecW-1:0] rvt_rec_wdata_r1;

  cgf_ram_1r1w #(
      .DEPTH(RecDepth),
      .WIDTH(RecW)
  ) u_records (
      .clk      (clk),
      .ram_re   (rvt_rec_re_u0),
      .ram_raddr(rvt_rec_raddr_u0),
      .ram_rdata(rvt_rec_u1),
      .ram_we   (rvt_rec_we_r1),
      .ram_waddr(rvt_rec_waddr_r1),
      .ram_wdata(rvt_rec_wdata_r1)
  );

  // Undo path: record read, mark lookup, then the undo list in the issue cycle
  reg rvt_und_v_u1;
  reg rvt_und_v_u2;
  reg [Entries-1:0] rvt_rec_vld_u2;
  reg [Entries*CGF_RW-1:0] rvt_rec_row_u1;
  reg [Entries*CGF_RW-1:0] rvt_rec_row_u2;
  wire [Entries-1:0] rvt_rec_marked_u2;

  always @* begin : record_fields
    integer n;
    for (n = 0; n < Entries; n = n + 1) begin
      rvt_rec_row_u1[n*CGF_RW+:CGF_RW] = rvt_rec_u1[n*EntryW+:CGF_RW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvt_und_v_u1 <= 1'b0;
      rvt_und_v_u2 <= 1'b0;
    end else begin
      rvt_und_v_u1 <= rvt_rec_re_u0;
      rvt_und_v_u2 <= rvt_und_v_u1;
    end
  end

  always @(posedge clk) begin : record_hold
    integer n;
    for (n = 0; n < Entries; n = n + 1) begin
      rvt_rec_vld_u2[n] <= rvt_rec_u1[n*EntryW+CGF_RW];
    end
    rvt_rec_row_u2 <= rvt_rec_row_u1;
  end

  cgf_rvt_lookup #(
      .COUNT(Entries)
  ) u_mark_lookup (
      .clk           (clk),
      .rvt_lut_table (rvt_mark_q),
      .rvt_lut_index (rvt_rec_row_u1),
      .rvt_lut_bit_l1(rvt_rec_marked_u2)
  );

  // Undo selection: a recorded flip is undone when its own row is marked
  wire [Entries-1:0] rvt_undo_sel_u2 = rvt_rec_vld_u2 & rvt_rec_marked_u2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvt_undo_valid <= {Entries{1'b0}};
      rvt_undo_row   <= {(Entries * CGF_RW) {1'b0}};
    end else begin
      rvt_undo_valid <= rvt_und_v_u2 ? rvt_undo_sel_u2 : {Entries{1'b0}};
      rvt_undo_row   <= rvt_rec_row_u2;
    end
  end

  // Result path: clean and zero lookups of every new column flip, then records and vetoes
  reg rvt_col_v_r1;
  reg rvt_row_v_r1;
  reg [CGF_NSOLV-1:0] rvt_three_r1;
  reg [CGF_NSOLV-1:0] rvt_fail_r1;
  reg [2:0] rvt_pass_r1;
  reg [CGF_GW-1:0] rvt_grp_r1;
  reg [Entries-1:0] rvt_ent_vld_r1;
  reg [Entries*CGF_RW-1:0] rvt_ent_row_r1;
  wire [Entries-1:0] rvt_ent_clean_r1;
  wire [Entries-1:0] rvt_ent_zero_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvt_col_v_r1 <= 1'b0;
      rvt_row_v_r1 <= 1'b0;
    end else begin
      rvt_col_v_r1 <= rvt_col_res;
      rvt_row_v_r1 <= rvt_row_res;
    end
  end

  always @(posedge clk) begin : result_hold
    integer k;
    integer e;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      for (e = 0; e < Undos; e = e + 1) begin
        rvt_ent_vld_r1[k*Undos+e] <= (e < itr_res_nerr[k*ErrW+:ErrW]);
      end
    end
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_three_r1[k] <= !itr_res_fail[k] && (itr_res_nerr[k*ErrW+:ErrW] == {ErrW{1'b1}});
    end
    rvt_fail_r1 <= itr_res_fail;
    rvt_ent_row_r1 <= itr_res_pos;
    rvt_pass_r1 <= itr_res_pass;
    rvt_grp_r1 <= itr_res_group;
  end

  // A row pass looks up its columns in the quiet columns instead, for the dead-pattern flag
  wire [CGF_GRID-1:0] rvt_quiet_or_clean = itr_res_col ? rvt_clean_q : rvt_col_quiet_q;

  cgf_rvt_lookup #(
      .COUNT(Entries)
  ) u_clean_lookup (
      .clk           (clk),
      .rvt_lut_table (rvt_quiet_or_clean),
      .rvt_lut_index (itr_res_pos),
      .rvt_lut_bit_l1(rvt_ent_clean_r1)
  );

  cgf_rvt_lookup #(
      .COUNT(Entries)
  ) u_zero_lookup (
      .clk           (clk),
      .rvt_lut_table (rvt_zero_q),
      .rvt_lut_index (itr_res_pos),
      .rvt_lut_bit_l1(rvt_ent_zero_r1)
  );

  // Veto rule: a lane with a flip on a row that was zero at load keeps none of its flips
  reg [CGF_NSOLV-1:0] rvt_veto_r1;
  reg [  Entries-1:0] rvt_tent_r1;

  always @* begin : veto_rule
    integer k;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_veto_r1[k] = |(rvt_ent_vld_r1[k*Undos+:Undos] & rvt_ent_zero_r1[k*Undos+:Undos]);
      rvt_tent_r1[k*Undos+:Undos] = rvt_veto_r1[k] ? {Undos{1'b0}} :
          rvt_ent_vld_r1[k*Undos+:Undos] & rvt_ent_clean_r1[k*Undos+:Undos];
    end
  end

  // Column pass 7 has no reader, so it writes no records
  always @* begin : record_write
    integer n;
    rvt_rec_we_r1 = rvt_col_v_r1 && (rvt_pass_r1 != LastPass);
    rvt_rec_waddr_r1 = {rvt_pass_r1[0], rvt_grp_r1};
    for (n = 0; n < Entries; n = n + 1) begin
      rvt_rec_wdata_r1[n*EntryW+:EntryW] = {rvt_tent_r1[n], rvt_ent_row_r1[n*CGF_RW+:CGF_RW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rvt_veto <= {CGF_NSOLV{1'b0}};
    else rvt_veto <= rvt_col_v_r1 ? rvt_veto_r1 : {CGF_NSOLV{1'b0}};
  end

  // Dead-pattern flag. A component that was quiet after its last pass, took flips in the
  // crossing half-pass only from three-flip decodes onto quiet crossings, and reads zero again
  // holds a codeword of flips that nothing asked for, which is how a dead pattern closes.
  wire [CGF_NSOLV-1:0] rvt_zero_in = ~itr_res_fail & rvt_zero_new;
  wire rvt_dead_pass = itr_res_pass != FirstPass;
  wire [CGF_NSOLV-1:0] rvt_row_dead = (rvt_row_res && rvt_dead_pass) ?
      rvt_row_quiet_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] &
      rvt_row_hit_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] &
      ~rvt_row_mixed_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] & rvt_zero_in : {CGF_NSOLV{1'b0}};
  wire [CGF_NSOLV-1:0] rvt_col_dead = (rvt_col_res && rvt_dead_pass) ?
      rvt_col_quiet_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] &
      rvt_col_hit_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] &
      ~rvt_col_mixed_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] & rvt_zero_in : {CGF_NSOLV{1'b0}};

  // Three-flip lanes: a row lane needs quiet columns, a column lane clean rows and no veto
  reg [CGF_NSOLV-1:0] rvt_triple_r1;

  always @* begin : triple_lanes
    integer k;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_triple_r1[k] = rvt_three_r1[k] && (&rvt_ent_clean_r1[k*Undos+:Undos]) &&
          (rvt_col_v_r1 ? !rvt_veto_r1[k] : (rvt_pass_r1 != FirstPass));
    end
  end

  // Flips of a group, split by their lane's triple bit
  wire [CGF_NSOLV-1:0] rvt_fl_triple = rvt_triple_q[itr_flip_group*CGF_NSOLV+:CGF_NSOLV];
  reg [CGF_GRID-1:0] rvt_fl_hit;
  reg [CGF_GRID-1:0] rvt_fl_mixed;
  reg rvt_fl_v_f1;
  reg rvt_fl_col_f1;
  reg [CGF_GRID-1:0] rvt_fl_hit_f1;
  reg [CGF_GRID-1:0] rvt_fl_mixed_f1;

  always @* begin : flip_split
    integer k;
    rvt_fl_hit   = {CGF_GRID{1'b0}};
    rvt_fl_mixed = {CGF_GRID{1'b0}};
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_fl_hit = rvt_fl_hit | itr_flip_map[k*CGF_GRID+:CGF_GRID];
      if (!rvt_fl_triple[k]) rvt_fl_mixed = rvt_fl_mixed | itr_flip_map[k*CGF_GRID+:CGF_GRID];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rvt_fl_v_f1 <= 1'b0;
    else rvt_fl_v_f1 <= itr_flip_valid;
  end

  always @(posedge clk) begin
    rvt_fl_col_f1   <= itr_flip_col;
    rvt_fl_hit_f1   <= rvt_fl_hit;
    rvt_fl_mixed_f1 <= rvt_fl_mixed;
  end

  // Every half-pass reads and clears its own slices. The crossing half-pass has drained by then,
  // so a slice is never cleared and hit in one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvt_row_quiet_q <= {CGF_GRID{1'b0}};
      rvt_col_quiet_q <= {CGF_GRID{1'b0}};
      rvt_triple_q    <= {CGF_GRID{1'b0}};
      rvt_row_hit_q   <= {CGF_GRID{1'b0}};
      rvt_row_mixed_q <= {CGF_GRID{1'b0}};
      rvt_col_hit_q   <= {CGF_GRID{1'b0}};
      rvt_col_mixed_q <= {CGF_GRID{1'b0}};
      rvt_dead_q      <= 1'b0;
    end else begin
      if (rvt_fl_v_f1 && rvt_fl_col_f1) begin
        rvt_row_hit_q   <= rvt_row_hit_q | rvt_fl_hit_f1;
        rvt_row_mixed_q <= rvt_row_mixed_q | rvt_fl_mixed_f1;
      end
      if (rvt_fl_v_f1 && !rvt_fl_col_f1) begin
        rvt_col_hit_q   <= rvt_col_hit_q | rvt_fl_hit_f1;
        rvt_col_mixed_q <= rvt_col_mixed_q | rvt_fl_mixed_f1;
      end

      if (rvt_row_res) begin
        rvt_row_quiet_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= ~itr_res_fail;
        rvt_row_hit_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV]   <= {CGF_NSOLV{1'b0}};
        rvt_row_mixed_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= {CGF_NSOLV{1'b0}};
      end
      if (rvt_col_res) begin
        rvt_col_hit_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV]   <= {CGF_NSOLV{1'b0}};
        rvt_col_mixed_q[itr_res_group*CGF_NSOLV+:CGF_NSOLV] <= {CGF_NSOLV{1'b0}};
      end
      if (rvt_col_v_r1) begin
        rvt_col_quiet_q[rvt_grp_r1*CGF_NSOLV+:CGF_NSOLV] <= ~rvt_fail_r1 & ~rvt_veto_r1;
      end
      if (rvt_col_v_r1 || rvt_row_v_r1) begin
        rvt_triple_q[rvt_grp_r1*CGF_NSOLV+:CGF_NSOLV] <= rvt_triple_r1;
      end

      if (rvt_row_res && !rvt_dead_pass) rvt_dead_q <= 1'b0;
      else if (|rvt_row_dead || |rvt_col_dead) rvt_dead_q <= 1'b1;
    end
  end

  assign rvt_blk_dead = rvt_dead_q;

  cgf_rvt_bounds u_bounds (
      .clk           (clk),
      .rst_n         (rst_n),
      .itr_flip_valid(itr_flip_valid),
      .itr_flip_col  (itr_flip_col),
      .itr_flip_group(itr_flip_group),
      .itr_flip_map  (itr_flip_map),
      .rvt_flip_map  (rvt_flip_map),
      .sts_flip_oob  (sts_flip_oob)
  );

endmodule
