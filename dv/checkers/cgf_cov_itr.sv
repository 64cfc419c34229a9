// Scheduler cover points: block outcomes, cuts, full column pass groups and flips at the array edges
module cgf_cov_itr (
    input logic clk,
    input logic rst_n,
    input logic finish,
    input logic nonzero,
    input logic cut,
    input logic busy,
    input logic [3:0] hp,
    input logic flip_valid,
    input logic flip_col,
    input logic [5:0] flip_group,
    input logic [16*1024-1:0] flip_map
);

  // Flip map layout of the full build as the interface page gives it. Bit 1024k+x of group g is
  // row 16g+k, column x in a row pass, and column 16g+k, row x in a column pass.
  function automatic logic flip_at(input int row, input int column);
    int component;
    int position;
    component = flip_col ? column : row;
    position = flip_col ? row : column;
    return flip_group == 6'(component / 16) && flip_map[(component%16)*1024+position];
  endfunction

  function automatic logic flip_in_row(input int row);
    logic any;
    any = 1'b0;
    if (flip_col) for (int k = 0; k < 16; k++) any |= flip_map[k*1024+row];
    else any = flip_group == 6'(row / 16) && |flip_map[(row%16)*1024+:1024];
    return any;
  endfunction

  function automatic logic flip_in_column(input int column);
    logic any;
    any = 1'b0;
    if (flip_col) any = flip_group == 6'(column / 16) && |flip_map[(column%16)*1024+:1024];
    else for (int k = 0; k < 16; k++) any |= flip_map[k*1024+column];
    return any;
  endfunction

  // The wide reductions run only in cycles with a flip matrix, which keeps the run time down
  logic full_group_q;
  logic row0_col154_q;
  logic row1_col153_q;
  logic row1015_q;
  logic col1022_q;

  always_ff @(posedge clk) begin
    full_group_q <= 1'b0;
    row0_col154_q <= 1'b0;
    row1_col153_q <= 1'b0;
    row1015_q <= 1'b0;
    col1022_q <= 1'b0;
    if (flip_valid) begin
      full_group_q <= flip_col && $countones(flip_map) == 96;
      row0_col154_q <= flip_at(0, 154);
      row1_col153_q <= flip_at(1, 153);
      row1015_q <= flip_in_row(1015);
      col1022_q <= flip_in_column(1022);
    end
  end

  C4_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n) finish && nonzero);
  C4_cut : cover property (@(posedge clk) disable iff (!rst_n) cut && busy);
  C5_abandon_row_pass_1 : cover property (@(posedge clk) disable iff (!rst_n) cut && busy && hp == 4'd0);
  C5_abandon_later : cover property (@(posedge clk) disable iff (!rst_n) cut && busy && hp != 4'd0);

  // Flips next to the virtual zeros (row 0 at column 154, column 153 at row 1, the first position
  // under its virtual zero) and in the last row and column before the padding
  C11_row0_col154 : cover property (@(posedge clk) disable iff (!rst_n) row0_col154_q);
  C11_col153_row1 : cover property (@(posedge clk) disable iff (!rst_n) row1_col153_q);
  C11_row1015 : cover property (@(posedge clk) disable iff (!rst_n) row1015_q);
  C11_col1022 : cover property (@(posedge clk) disable iff (!rst_n) col1022_q);

  // Three undos and three new flips on six distinct rows in each of the 16 lanes. A lane that flips
  // a row it has just undone shows neither in the matrix, so 96 events alone do not hit this.
  C12_full_group : cover property (@(posedge clk) disable iff (!rst_n) full_group_q);

endmodule

bind cgf_itr cgf_cov_itr u_cov_itr (
    .clk       (clk),
    .rst_n     (rst_n),
    .finish    (itr_finish),
    .nonzero   (itr_nonzero_q),
    .cut       (itr_cut),
    .busy      (itr_busy),
    .hp        (4'(itr_hp_q)),
    .flip_valid(itr_flip_valid),
    .flip_col  (itr_flip_col),
    .flip_group(6'(itr_flip_group)),
    .flip_map  ((16 * 1024)'(itr_flip_map))
);
