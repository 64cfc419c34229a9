// One fakeregfile macro picked by shape, write mask tied to all ones
module cgf_asap7_rf #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer AW = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             re,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata,
    input  wire             we,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata
);

  generate
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_ram (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_ram (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_ram (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}})
      );
    end
  endgenerate

endmodule
