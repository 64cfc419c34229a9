// One bank of a flip bitmap. The port controls are registered here, next to the bank's own
// macros, one cycle after the bitmap schedule decides them. A write XORs the mask into the
// data read in the cycle before, or writes the mask alone when the clear flag is set.
// Kept as its own level of hierarchy because the controls of the 32 banks are logically
// equal, and synthesis would otherwise merge their flops back into one flop per bitmap.
(* keep_hierarchy *)
module cgf_buf_bank #(
    parameter integer DEPTH = 32,
    parameter integer WIDTH = 1024,
    parameter integer AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             buf_bk_en,
    input  wire             buf_bk_we,
    input  wire             buf_bk_clear,
    input  wire [   AW-1:0] buf_bk_addr,
    input  wire [WIDTH-1:0] buf_bk_mask,
    output wire [WIDTH-1:0] buf_bk_rdata
);

  reg          buf_bk_en_q;
  reg          buf_bk_we_q;
  reg          buf_bk_clear_q;
  reg [AW-1:0] buf_bk_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_bk_en_q <= 1'b0;
      buf_bk_we_q <= 1'b0;
      buf_bk_clear_q <= 1'b0;
      buf_bk_addr_q <= {AW{1'b0}};
    end else begin
      buf_bk_en_q <= buf_bk_en;
      buf_bk_we_q <= buf_bk_we;
      buf_bk_clear_q <= buf_bk_clear;
      buf_bk_addr_q <= buf_bk_addr;
    end
  end

  // Write data
  wire [WIDTH-1:0] buf_bk_old = buf_bk_clear_q ? {WIDTH{1'b0}} : buf_bk_rdata;
  wire [WIDTH-1:0] buf_bk_wdata = buf_bk_mask ^ buf_bk_old;

  cgf_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .ram_en   (buf_bk_en_q),
      .ram_we   (buf_bk_we_q),
      .ram_addr (buf_bk_addr_q),
      .ram_wdata(buf_bk_wdata),
      .ram_rdata(buf_bk_rdata)
  );

endmodule
