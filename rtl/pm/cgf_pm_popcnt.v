// Pipelined population count, three register stages from input to count
module cgf_pm_popcnt #(
    parameter integer WIDTH = 512,
    parameter integer CW = $clog2(WIDTH + 1)
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] pm_pc_in,
    output reg  [   CW-1:0] pm_pc_count_s3
);

  localparam integer BYTES = (WIDTH + 7) / 8;
  localparam integer GROUPS = (BYTES + 7) / 8;
  localparam integer PAD_W = GROUPS * 64;

  wire [PAD_W-1:0] pm_pc_pad = {{(PAD_W - WIDTH) {1'b0}}, pm_pc_in};

  // Bytes
  reg [GROUPS*32-1:0] pm_pc_bytes;
  reg [GROUPS*32-1:0] pm_pc_bytes_s1;
  integer i;
  integer k;

  always @* begin
    pm_pc_bytes = {(GROUPS * 32) {1'b0}};
    for (i = 0; i < GROUPS * 8; i = i + 1) begin
      for (k = 0; k < 8; k = k + 1)
      pm_pc_bytes[4*i+:4] = pm_pc_bytes[4*i+:4] + {3'd0, pm_pc_pad[8*i+k]};
    end
  end

  always @(posedge clk) begin
    pm_pc_bytes_s1 <= pm_pc_bytes;
  end

  // Groups of eight bytes
  reg [GROUPS*7-1:0] pm_pc_groups;
  reg [GROUPS*7-1:0] pm_pc_groups_s2;
  integer g;
  integer b;

  always @* begin
    pm_pc_groups = {(GROUPS * 7) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < 8; b = b + 1)
      pm_pc_groups[7*g+:7] = pm_pc_groups[7*g+:7] + {3'd0, pm_pc_bytes_s1[32*g+4*b+:4]};
    end
  end

  always @(posedge clk) begin
    pm_pc_groups_s2 <= pm_pc_groups;
  end

  // Total
  reg [CW-1:0] pm_pc_total;
  integer t;

  always @* begin
    pm_pc_total = {CW{1'b0}};
    for (t = 0; t < GROUPS; t = t + 1)
    pm_pc_total = pm_pc_total + {{(CW - 7) {1'b0}}, pm_pc_groups_s2[7*t+:7]};
  end

  always @(posedge clk) begin
    pm_pc_count_s3 <= pm_pc_total;
  end

endmodule
