// Flip matrix and crossing accumulators of cgf_itr.
// Each lane's flip and undo positions are decoded one-hot into a 1024-bit line and XORed, so a flip
// and its undo in one group cancel. The registered matrix then feeds one Horner step per accumulator
// entry: A <- A * alpha^(16s) + L(h), where h is the accumulator's column of the matrix.
module cgf_itr_flip (
    clk,
    rst_n,
    itr_ev_valid_s14,
    itr_ev_first_s14,
    itr_ev_en_s14,
    itr_ev_pos_s14,
    itr_flip_map,
    itr_acc_q
);

  `include "cgf_gf.vh"
  `include "cgf_code.vh"
  `include "cgf_itr_lin.vh"
  `include "cgf_itr_acc_xor.vh"

  localparam integer Events = 6;
  localparam integer LoW = CGF_RW / 2;
  localparam integer HiW = CGF_RW - LoW;
  localparam integer NumLo = 1 << LoW;
  localparam integer NumHi = 1 << HiW;

  // Lane k of a group sits at degree (base - k) + NSOLV * (groups after it). The column pass
  // uses the row-pass base as well and the row fold multiplies by the difference.
  localparam integer LaneBase = CGF_ROWS - 1 - CGF_NSOLV * (CGF_GROUPS - 1);
  localparam [CGF_SW*CGF_SW-1:0] StepMat = itr_shift_mat(CGF_NSOLV);
  localparam [CGF_SW*CGF_NSOLV-1:0] LaneMat = itr_lane_mat(LaneBase);
  localparam integer XorFirst = CGF_SW + CGF_NSOLV;

  input wire clk;
  input wire rst_n;
  input wire itr_ev_valid_s14;
  input wire itr_ev_first_s14;
  input wire [CGF_NSOLV*Events-1:0] itr_ev_en_s14;
  input wire [CGF_NSOLV*Events*CGF_RW-1:0] itr_ev_pos_s14;

  output reg [CGF_NSOLV*CGF_GRID-1:0] itr_flip_map;
  output reg [CGF_GRID*CGF_SW-1:0] itr_acc_q;

  function automatic [CGF_GRID-1:0] itr_onehot;
    input [CGF_RW-1:0] pos;
    reg [NumLo-1:0] low;
    integer a;
    begin
      low = {{(NumLo - 1) {1'b0}}, 1'b1} << pos[LoW-1:0];
      for (a = 0; a < NumHi; a = a + 1) begin
        itr_onehot[a*NumLo+:NumLo] = (pos[CGF_RW-1:LoW] == a[HiW-1:0]) ? low : {NumLo{1'b0}};
      end
    end
  endfunction

  // The XOR network must compute exactly StepMat and LaneMat, checked on every unit input
  function automatic itr_xor_matches;
    input integer unused;
    integer n;
    integer t;
    integer i;
    reg [ItrXorSigs-1:0] sig;
    reg expected;
    begin
      itr_xor_matches = 1'b1;
      for (n = 0; n < XorFirst; n = n + 1) begin
        sig = {ItrXorSigs{1'b0}};
        sig[n] = 1'b1;
        for (t = 0; t < ItrXorSteps; t = t + 1)
        sig[XorFirst+t] = sig[ItrXorPair[2*t*ItrXorIndexBits+:ItrXorIndexBits]] ^
            sig[ItrXorPair[(2*t+1)*ItrXorIndexBits+:ItrXorIndexBits]];
        for (i = 0; i < CGF_SW; i = i + 1) begin
          expected = (n < CGF_SW) ? StepMat[i*CGF_SW+n] : LaneMat[i*CGF_NSOLV+n-CGF_SW];
          if (sig[ItrXorOut[i*ItrXorIndexBits+:ItrXorIndexBits]] != expected)
            itr_xor_matches = 1'b0;
        end
      end
    end
  endfunction

  // A stale table stops elaboration on a module that does not exist
  generate
    if (!itr_xor_matches(0)) begin : gen_stale_xor
      cgf_itr_acc_xor_is_stale u_stale ();
    end
  endgenerate

  // Matrix decode
  reg [CGF_NSOLV*CGF_GRID-1:0] itr_map_s14;

  always @* begin : map_decode
    integer k;
    integer e;
    itr_map_s14 = {CGF_NSOLV{{CGF_GRID{1'b0}}}};
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      for (e = 0; e < Events; e = e + 1) begin
        if (itr_ev_en_s14[k*Events+e])
          itr_map_s14[k*CGF_GRID+:CGF_GRID] = itr_map_s14[k*CGF_GRID+:CGF_GRID] ^ itr_onehot(
            itr_ev_pos_s14[(k*Events+e)*CGF_RW+:CGF_RW]
          );
      end
    end
  end

  reg itr_map_valid_s15;
  reg itr_map_first_s15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itr_map_valid_s15 <= 1'b0;
      itr_map_first_s15 <= 1'b0;
    end else begin
      itr_map_valid_s15 <= itr_ev_valid_s14;
      itr_map_first_s15 <= itr_ev_first_s14;
    end
  end

  always @(posedge clk) begin
    if (itr_ev_valid_s14) itr_flip_map <= itr_map_s14;
  end

  // Accumulators, one block of code per group of NSOLV entries
  wire [CGF_GRID*CGF_SW-1:0] itr_acc_next;

  genvar g;
  generate
    for (g = 0; g < CGF_GRID / CGF_NSOLV; g = g + 1) begin : gen_group
      reg [CGF_NSOLV*CGF_SW-1:0] next;

      // The step is StepMat on A plus LaneMat on the lanes, built from the shared XOR pairs of
      // cgf_itr_acc_xor.vh, which take about two thirds of the XORs of the two matrices. Each
      // signal holds one bit per entry of the group, so the simulator runs the network on words.
      always @* begin : acc_step
        integer k;
        integer i;
        integer t;
        reg [CGF_NSOLV-1:0] sig[0:ItrXorSigs-1];
        /* verilator unroll_disable */
        for (i = 0; i < CGF_SW; i = i + 1) begin
          for (k = 0; k < CGF_NSOLV; k = k + 1)
          sig[i][k] = !itr_map_first_s15 && itr_acc_q[(g*CGF_NSOLV+k)*CGF_SW+i];
        end
        for (i = 0; i < CGF_NSOLV; i = i + 1)
        sig[CGF_SW+i] = itr_flip_map[i*CGF_GRID+g*CGF_NSOLV+:CGF_NSOLV];
        for (t = 0; t < ItrXorSteps; t = t + 1)
        sig[XorFirst+t] = sig[ItrXorPair[2*t*ItrXorIndexBits+:ItrXorIndexBits]] ^
            sig[ItrXorPair[(2*t+1)*ItrXorIndexBits+:ItrXorIndexBits]];
        /* verilator unroll_disable */
        for (i = 0; i < CGF_SW; i = i + 1) begin
          for (k = 0; k < CGF_NSOLV; k = k + 1)
          next[k*CGF_SW+i] = sig[ItrXorOut[i*ItrXorIndexBits+:ItrXorIndexBits]][k];
        end
      end

      assign itr_acc_next[g*CGF_NSOLV*CGF_SW+:CGF_NSOLV*CGF_SW] = next;
    end
  endgenerate

  always @(posedge clk) begin
    if (itr_map_valid_s15) itr_acc_q <= itr_acc_next;
  end

endmodule
