// Flip merger for the bitmaps. Groups 2P and 2P+1 of a half-pass cover tile row P (row
// pass) or tile column P (column pass). Each group is rotated on arrival so that tile n lands
// in bank (n + P) mod 32, the even group is held until its partner arrives, and the pair
// becomes 32 tile masks, transposed for a column pass. The update request leaves in the
// cycle the odd group arrives, one cycle ahead of its registered masks, so that the bitmap
// can register its bank controls in between.
module cgf_buf_flips (
    clk,
    rst_n,
    itr_flip_valid,
    itr_flip_col,
    itr_flip_first,
    itr_flip_group,
    itr_flip_slot,
    itr_flip_map,
    buf_flp_upd,
    buf_flp_upd_slot,
    buf_flp_upd_first,
    buf_flp_upd_col,
    buf_flp_upd_pair,
    buf_flp_mask_q,
    buf_flp_lonely
);

  /* verilator lint_off UNUSEDPARAM */
  `include "cgf_frame.vh"
  `include "cgf_code.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOT_W = 2;
  localparam [SLOT_W-1:0] NO_SLOT = 2'd3;
  localparam integer PAIR_W = CGF_GW - 1;
  localparam integer TILE_BITS = CGF_TILE * CGF_TILE;
  localparam integer MAP_W = CGF_NSOLV * CGF_GRID;
  localparam integer MASK_W = CGF_NTILE * TILE_BITS;

  input wire clk;
  input wire rst_n;
  input wire itr_flip_valid;
  input wire itr_flip_col;
  input wire itr_flip_first;
  input wire [CGF_GW-1:0] itr_flip_group;
  input wire [SLOT_W-1:0] itr_flip_slot;
  input wire [MAP_W-1:0] itr_flip_map;
  output wire buf_flp_upd;
  output wire [SLOT_W-1:0] buf_flp_upd_slot;
  output wire buf_flp_upd_first;
  output wire buf_flp_upd_col;
  output wire [PAIR_W-1:0] buf_flp_upd_pair;
  output reg [MASK_W-1:0] buf_flp_mask_q;
  output wire buf_flp_lonely;

  wire [PAIR_W-1:0] buf_flp_pair = itr_flip_group[CGF_GW-1:1];
  wire buf_flp_odd = itr_flip_group[0];
  wire [PAIR_W+SLOT_W+1:0] buf_flp_tag = {
    itr_flip_slot, itr_flip_first, itr_flip_col, buf_flp_pair
  };

  reg buf_flp_pend_q;
  reg [PAIR_W+SLOT_W+1:0] buf_flp_pend_tag_q;
  reg [MAP_W-1:0] buf_flp_pend_map_q;

  // Rotate each component into bank order, up by P tiles, one stage per bit of P
  function automatic [CGF_GRID-1:0] cgf_buf_rotate;
    input [CGF_GRID-1:0] line;
    input [PAIR_W-1:0] pair;
    integer t;
    begin
      cgf_buf_rotate = line;
      for (t = 0; t < PAIR_W; t = t + 1) begin
        if (pair[t])
          cgf_buf_rotate = (cgf_buf_rotate << (CGF_TILE << t)) |
              (cgf_buf_rotate >> (CGF_GRID - (CGF_TILE << t)));
      end
    end
  endfunction

  wire [MAP_W-1:0] buf_flp_rot;
  wire [MAP_W-1:0] buf_flp_held;
  wire buf_flp_partner;

  genvar k;
  generate
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin : g_rot
      assign buf_flp_rot[k*CGF_GRID+:CGF_GRID] = cgf_buf_rotate(
          itr_flip_map[k*CGF_GRID+:CGF_GRID], buf_flp_pair
      );
      assign buf_flp_held[k*CGF_GRID+:CGF_GRID] = buf_flp_partner ?
          buf_flp_pend_map_q[k*CGF_GRID+:CGF_GRID] : {CGF_GRID{1'b0}};
    end
  endgenerate

  // Even group waits for its partner
  assign buf_flp_partner = buf_flp_pend_q && (buf_flp_pend_tag_q == buf_flp_tag);
  assign buf_flp_lonely  = itr_flip_valid && buf_flp_odd && !buf_flp_partner;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_flp_pend_q <= 1'b0;
      buf_flp_pend_tag_q <= {(PAIR_W + SLOT_W + 2) {1'b0}};
    end else if (itr_flip_valid) begin
      buf_flp_pend_q <= !buf_flp_odd;
      buf_flp_pend_tag_q <= buf_flp_tag;
    end
  end

  always @(posedge clk) begin
    if (itr_flip_valid && !buf_flp_odd) buf_flp_pend_map_q <= buf_flp_rot;
  end

  // Tile masks for the pair: component y of the pair is line y of every tile in a row
  // pass and column y in a column pass
  // Kept as one function in Verilator, which would otherwise inline 32 bit-level copies
  function automatic [TILE_BITS-1:0] cgf_buf_transpose;
    /* verilator no_inline_task */
    input [TILE_BITS-1:0] tile;
    integer i;
    integer j;
    begin
      for (i = 0; i < CGF_TILE; i = i + 1) begin
        for (j = 0; j < CGF_TILE; j = j + 1) cgf_buf_transpose[i*CGF_TILE+j] = tile[j*CGF_TILE+i];
      end
    end
  endfunction

  wire [2*MAP_W-1:0] buf_flp_comp = {buf_flp_rot, buf_flp_held};
  wire [ MASK_W-1:0] buf_flp_mask;

  genvar b;
  genvar y;
  generate
    for (b = 0; b < CGF_NTILE; b = b + 1) begin : g_tile
      wire [TILE_BITS-1:0] buf_flp_lines;

      for (y = 0; y < CGF_TILE; y = y + 1) begin : g_line
        assign buf_flp_lines[y*CGF_TILE+:CGF_TILE] = buf_flp_comp[y*CGF_GRID+b*CGF_TILE+:CGF_TILE];
      end

      assign buf_flp_mask[b*TILE_BITS+:TILE_BITS] = itr_flip_col ? cgf_buf_transpose(
          buf_flp_lines
      ) : buf_flp_lines;
    end
  endgenerate

  // Update request
  wire buf_flp_done = itr_flip_valid && buf_flp_odd && (itr_flip_slot != NO_SLOT);

  assign buf_flp_upd = buf_flp_done;
  assign buf_flp_upd_slot = itr_flip_slot;
  assign buf_flp_upd_first = itr_flip_first;
  assign buf_flp_upd_col = itr_flip_col;
  assign buf_flp_upd_pair = buf_flp_pair;

  always @(posedge clk) begin
    if (buf_flp_done) buf_flp_mask_q <= buf_flp_mask;
  end

endmodule
