// Gearbox envelope: 255 words every 374 cycles, jitter at most J
localparam integer CGF_GB_PERIOD = 374;
localparam integer CGF_GB_WORDS = 255;
localparam integer CGF_JITTER = 32;

// Receive delay: info word out D_RX cycles after its first lane's line word arrived
localparam integer CGF_D_RX = 5816;
localparam integer CGF_TSW = 13;

// Transmit: line word driven D_TX cycles after tx_line_req
localparam integer CGF_D_TX = 8;

// Decode budget after the last input word
localparam integer CGF_BCH_LAT = 8;
localparam integer CGF_TAIL_CYCLES = 40;
// The reduced build keeps the 24-cycle drain of a half-pass
`ifdef CGF_SMALL
localparam integer CGF_HP_ISSUE = 4;
localparam integer CGF_HP_CYCLES = 28;
`else
localparam integer CGF_HP_ISSUE = 64;
localparam integer CGF_HP_CYCLES = 88;
`endif
localparam integer CGF_HALF_PASSES = 14;
localparam integer CGF_RD_LEAD = 64;
localparam integer CGF_DECODE_CYCLES = CGF_TAIL_CYCLES + (CGF_HALF_PASSES - 1) * CGF_HP_CYCLES;

// Aligner: output events a fixed number of cycles after rx_line_valid
localparam integer CGF_RXA_LAT = 4;
