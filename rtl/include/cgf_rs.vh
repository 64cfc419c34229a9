// RS(255,239) mode, 16-way byte interleave of a frame row
localparam integer CGF_RS_M = 8;
localparam [CGF_RS_M-1:0] CGF_RS_POLY = 8'h1d;  // x^8+x^4+x^3+x^2+1 without x^8
localparam integer CGF_RS_N = 255;
localparam integer CGF_RS_K = 239;
localparam integer CGF_RS_T = 8;
localparam integer CGF_RS_NSYM = CGF_RS_N - CGF_RS_K;
localparam integer CGF_RS_WAYS = 16;
localparam integer CGF_RS_LW = 8;

// Codeword state of all 16 ways, 16 symbols each
localparam integer CGF_RS_CW = CGF_RS_NSYM * CGF_RS_M;
localparam integer CGF_RS_STATE = CGF_RS_WAYS * CGF_RS_CW;

// Frame row windows of four lanes, the last one ending on lane 238
localparam integer CGF_RS_WINDOWS = 60;
localparam integer CGF_RS_FWW = 8;

// Decoder schedule per frame row, in cycles
localparam integer CGF_RS_KES_CYCLES = 2 * CGF_RS_NSYM + CGF_RS_T;
localparam integer CGF_RS_CHIEN_LANES = 8;
localparam integer CGF_RS_CHIEN_CYCLES = (CGF_RS_N + CGF_RS_CHIEN_LANES - 1) / CGF_RS_CHIEN_LANES;
localparam integer CGF_RS_FORNEY_CYCLES = CGF_RS_T;
localparam integer CGF_RS_CW_CYCLES = CGF_RS_CHIEN_CYCLES + CGF_RS_FORNEY_CYCLES;

// Correction record
localparam integer CGF_RS_NW = 4;
localparam integer CGF_RS_BW = 7;
localparam integer CGF_RS_RCW = 5;
localparam integer CGF_RS_FBW = 11;
