// Constant linear maps of the scheduler, as one XOR mask per output bit
// Include after cgf_gf.vh and cgf_code.vh.

// Multiply a syndrome word by {alpha^(5e), alpha^(3e), alpha^e}
function automatic [CGF_SW*CGF_SW-1:0] itr_shift_mat;
  input integer e;
  integer f;
  integer i;
  integer j;
  reg [CGF_M-1:0] beta;
  reg [CGF_M-1:0] prod;
  reg [CGF_SW*CGF_SW-1:0] mat;
  begin
    mat = {CGF_SW * CGF_SW{1'b0}};
    for (f = 0; f < 3; f = f + 1) begin
      beta = cgf_gf_alpha((2 * f + 1) * e);
      for (j = 0; j < CGF_M; j = j + 1) begin
        prod = cgf_gf_mul(cgf_gf_alpha(j), beta);
        for (i = 0; i < CGF_M; i = i + 1) mat[(f*CGF_M+i)*CGF_SW+f*CGF_M+j] = prod[i];
      end
    end
    itr_shift_mat = mat;
  end
endfunction

// Lane k of a group contributes the syndrome of degree base-k
function automatic [CGF_SW*CGF_NSOLV-1:0] itr_lane_mat;
  input integer base;
  integer i;
  integer k;
  reg [CGF_SW-1:0] syn;
  reg [CGF_SW*CGF_NSOLV-1:0] mat;
  begin
    mat = {CGF_SW * CGF_NSOLV{1'b0}};
    for (k = 0; k < CGF_NSOLV; k = k + 1) begin
      syn = cgf_syn_of_degree(base - k);
      for (i = 0; i < CGF_SW; i = i + 1) mat[i*CGF_NSOLV+k] = syn[i];
    end
    itr_lane_mat = mat;
  end
endfunction

// Raise a field element to a power of two, which is linear. Column j holds alpha^(power * j).
function automatic [CGF_M*CGF_M-1:0] itr_pow_mat;
  input integer power;
  integer i;
  integer j;
  reg [CGF_M-1:0] col;
  reg [CGF_M*CGF_M-1:0] mat;
  begin
    for (j = 0; j < CGF_M; j = j + 1) begin
      col = cgf_gf_alpha(power * j);
      for (i = 0; i < CGF_M; i = i + 1) mat[i*CGF_M+j] = col[i];
    end
    itr_pow_mat = mat;
  end
endfunction

function automatic [CGF_M-1:0] itr_apply_m;
  input [CGF_M-1:0] value;
  input [CGF_M*CGF_M-1:0] mat;
  integer i;
  begin
    for (i = 0; i < CGF_M; i = i + 1) itr_apply_m[i] = ^(value & mat[i*CGF_M+:CGF_M]);
  end
endfunction
