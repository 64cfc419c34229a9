// Constant GF(2^m) matrices for the syndrome generator, needs cgf_gf.vh

// a times alpha
function automatic [CGF_M-1:0] syn_xtime;
  input [CGF_M-1:0] a;
  begin
    syn_xtime = {a[CGF_M-2:0], 1'b0} ^ (a[CGF_M-1] ? CGF_POLY : {CGF_M{1'b0}});
  end
endfunction

// One Horner step of a syndrome word, {S5, S3, S1} times {alpha^5, alpha^3, alpha}
function automatic [CGF_SW-1:0] syn_horner;
  input [CGF_SW-1:0] s;
  begin
    syn_horner = {
      syn_xtime(syn_xtime(syn_xtime(syn_xtime(syn_xtime(s[CGF_S5_LSB+:CGF_M]))))),
      syn_xtime(syn_xtime(syn_xtime(s[CGF_S3_LSB+:CGF_M]))),
      syn_xtime(s[CGF_S1_LSB+:CGF_M])
    };
  end
endfunction

// Multiplier by alpha^e as an XOR matrix, bits CGF_M*j +: CGF_M select the inputs of output bit j
function automatic [CGF_M*CGF_M-1:0] syn_cmat;
  input integer e;
  integer i;
  integer j;
  reg [CGF_M-1:0] p;
  begin
    syn_cmat = {(CGF_M * CGF_M) {1'b0}};
    p = cgf_gf_alpha(e);
    for (i = 0; i < CGF_M; i = i + 1) begin
      for (j = 0; j < CGF_M; j = j + 1) syn_cmat[CGF_M*j+i] = p[j];
      p = syn_xtime(p);
    end
  end
endfunction

// Syndrome word {S5, S3, S1} times {alpha^5e, alpha^3e, alpha^e}
function automatic [3*CGF_M*CGF_M-1:0] syn_wmat;
  input integer e;
  begin
    syn_wmat = {syn_cmat(5 * e), syn_cmat(3 * e), syn_cmat(e)};
  end
endfunction

// Syndrome word times a syndrome word, one general product per component
function automatic [CGF_SW-1:0] syn_wgmul;
  input [CGF_SW-1:0] a;
  input [CGF_SW-1:0] b;
  integer i;
  begin
    for (i = 0; i < 3; i = i + 1)
    syn_wgmul[CGF_M*i+:CGF_M] = cgf_gf_mul(a[CGF_M*i+:CGF_M], b[CGF_M*i+:CGF_M]);
  end
endfunction

// Which of n input bits feed bit b of a syndrome word when input i has weight alpha^(s*(base+step*i)).
// Bit b belongs to S1, S3 or S5 by b / CGF_M.
localparam integer SYN_MASK_MAX = 512;

function automatic [SYN_MASK_MAX-1:0] syn_mask;
  input integer b;
  input integer base;
  input integer step;
  input integer n;
  integer s;
  integer i;
  reg [CGF_M-1:0] p;
  reg [CGF_M-1:0] q;
  begin
    s = 2 * (b / CGF_M) + 1;
    p = cgf_gf_alpha(s * base);
    q = cgf_gf_alpha(s * step);
    syn_mask = {SYN_MASK_MAX{1'b0}};
    for (i = 0; i < n; i = i + 1) begin
      syn_mask[i] = p[b%CGF_M];
      p = cgf_gf_mul(p, q);
    end
  end
endfunction

// syn_mask of every syndrome bit for at most 32 inputs, bit b's mask at 32*b
function automatic [CGF_SW*32-1:0] syn_mask_all;
  input integer base;
  input integer step;
  input integer n;
  integer b;
  integer i;
  reg [SYN_MASK_MAX-1:0] m;
  begin
    for (b = 0; b < CGF_SW; b = b + 1) begin
      m = syn_mask(b, base, step, n);
      for (i = 0; i < 32; i = i + 1) syn_mask_all[32*b+i] = m[i];
    end
  end
endfunction

// x times a constant matrix in the layout of syn_cmat
function automatic [CGF_M-1:0] syn_lin;
  input [CGF_M-1:0] x;
  input [CGF_M*CGF_M-1:0] mat;
  integer j;
  begin
    for (j = 0; j < CGF_M; j = j + 1) syn_lin[j] = ^(x & mat[CGF_M*j+:CGF_M]);
  end
endfunction

// x^(2^k) as an XOR matrix in the layout of syn_cmat
function automatic [CGF_M*CGF_M-1:0] syn_frob_mat;
  input integer k;
  integer i;
  integer j;
  reg [CGF_M-1:0] p;
  begin
    for (i = 0; i < CGF_M; i = i + 1) begin
      p = cgf_gf_alpha(i * (1 << k));
      for (j = 0; j < CGF_M; j = j + 1) syn_frob_mat[CGF_M*j+i] = p[j];
    end
  end
endfunction
