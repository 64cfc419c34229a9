// Bitmap bounds: the flip matrix reaches cgf_buf only inside the array, and a dropped bit is sticky.
module cgf_rvt_bounds (
    clk,
    rst_n,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_group,
    itr_flip_map,
    rvt_flip_map,
    sts_flip_oob
);

  `include "cgf_code.vh"

  localparam integer MapW = CGF_NSOLV * CGF_GRID;

  input wire clk;
  input wire rst_n;
  input wire itr_flip_valid;
  input wire itr_flip_col;
  input wire [CGF_GW-1:0] itr_flip_group;
  input wire [MapW-1:0] itr_flip_map;
  output wire [MapW-1:0] rvt_flip_map;
  output reg sts_flip_oob;

  function automatic [CGF_GRID-1:0] rvt_below;
    input integer limit;
    integer x;
    begin
      for (x = 0; x < CGF_GRID; x = x + 1) rvt_below[x] = (x < limit);
    end
  endfunction

  localparam [CGF_GRID-1:0] InRow = rvt_below(CGF_COLS);
  localparam [CGF_GRID-1:0] InCol = rvt_below(CGF_ROWS);
  localparam [CGF_GRID-1:0] VirtualZeros = rvt_below(CGF_VZ);
  localparam [CGF_GRID-1:0] RowZero = rvt_below(1);

  // Allowed positions of every lane
  reg [MapW-1:0] rvt_bnd_allow;

  always @* begin : allow
    integer k;
    integer lane;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      lane = itr_flip_group * CGF_NSOLV + k;
      if (itr_flip_col)
        rvt_bnd_allow[k*CGF_GRID+:CGF_GRID] = (lane < CGF_COLS) ?
            (InCol & ~((lane < CGF_VZ) ? RowZero : {CGF_GRID{1'b0}})) : {CGF_GRID{1'b0}};
      else
        rvt_bnd_allow[k*CGF_GRID+:CGF_GRID] = (lane < CGF_ROWS) ?
            (InRow & ~((lane == 0) ? VirtualZeros : {CGF_GRID{1'b0}})) : {CGF_GRID{1'b0}};
    end
  end

  assign rvt_flip_map = itr_flip_map & rvt_bnd_allow;

  // Dropped bits per lane, then the sticky status
  wire [MapW-1:0] rvt_bnd_drop = itr_flip_map & ~rvt_bnd_allow;
  reg [CGF_NSOLV-1:0] rvt_bnd_drop_lane;
  reg [CGF_NSOLV-1:0] rvt_bnd_drop_q;

  always @* begin : drop_lanes
    integer k;
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      rvt_bnd_drop_lane[k] = itr_flip_valid && (|rvt_bnd_drop[k*CGF_GRID+:CGF_GRID]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rvt_bnd_drop_q <= {CGF_NSOLV{1'b0}};
    else rvt_bnd_drop_q <= rvt_bnd_drop_lane;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sts_flip_oob <= 1'b0;
    else if (|rvt_bnd_drop_q) sts_flip_oob <= 1'b1;
  end

endmodule
