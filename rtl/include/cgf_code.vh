// Product code array
`ifdef CGF_SMALL
localparam integer CGF_ROWS = 16;
localparam integer CGF_COLS = 16;
localparam integer CGF_PAR = 15;
localparam integer CGF_VZ = 0;
localparam integer CGF_NSOLV = 4;
localparam integer CGF_TILE = 8;
`else
localparam integer CGF_ROWS = 1016;
localparam integer CGF_COLS = 1023;
localparam integer CGF_PAR = 30;
localparam integer CGF_VZ = 154;
localparam integer CGF_NSOLV = 16;
localparam integer CGF_TILE = 32;
`endif
localparam integer CGF_INFO_ROWS = CGF_ROWS - CGF_PAR;
localparam integer CGF_INFO_COLS = CGF_COLS - CGF_PAR;
localparam integer CGF_INFO_BITS = CGF_INFO_ROWS * CGF_INFO_COLS - CGF_VZ;

// Row r has column degree ROWS-1-r, column c has row degree COLS-1-c
localparam integer CGF_ROW_DEG_MAX = CGF_COLS - 1;
localparam integer CGF_COL_DEG_MAX = CGF_ROWS - 1;

// Tile grid and half-pass groups. The buffer merges two solver groups into one tile row, so
// CGF_TILE must be 2 * CGF_NSOLV in every build.
localparam integer CGF_GRID = 1 << $clog2(CGF_COLS);
localparam integer CGF_NTILE = CGF_GRID / CGF_TILE;
localparam integer CGF_GROUPS = CGF_GRID / CGF_NSOLV;
localparam integer CGF_RW = $clog2(CGF_GRID);
localparam integer CGF_GW = $clog2(CGF_GROUPS);

// Row pass 1 split: hidden groups end before the first column parity row
localparam integer CGF_RP1_HIDDEN = CGF_INFO_ROWS / CGF_NSOLV;

// Syndrome handoff A takes rows below this, handoff B the rest of the info rows
`ifdef CGF_SMALL
localparam integer CGF_HAND_A_ROWS = 1;
`else
localparam integer CGF_HAND_A_ROWS = 887;
`endif
