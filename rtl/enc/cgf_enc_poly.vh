// Generator polynomial of the component BCH code and x^n mod g(x)

// g(x) = m1 m3 m5, product of (x + alpha^j) over the cyclotomic cosets of 1, 3 and 5. We return
// coefficients 0 to CGF_PAR-1, the leading one being implied.
function automatic [CGF_PAR-1:0] enc_gen_poly;
  input integer unused;
  integer base;
  integer i;
  integer j;
  integer e;
  integer degree;
  reg [CGF_Q-1:0] root;
  reg [CGF_M*(CGF_PAR+1)-1:0] poly;
  reg [CGF_M-1:0] a;
  begin
    root = {CGF_Q{1'b0}};
    for (base = 1; base <= 5; base = base + 2) begin
      e = base;
      for (i = 0; i < CGF_M; i = i + 1) begin
        root[e] = 1'b1;
        e = (2 * e) % CGF_Q;
      end
    end
    poly = {(CGF_M * (CGF_PAR + 1)) {1'b0}};
    poly[0] = 1'b1;
    degree = 0;
    for (j = 1; j < CGF_Q; j = j + 1) begin
      if (root[j]) begin
        a = cgf_gf_alpha(j);
        for (i = degree + 1; i >= 1; i = i - 1)
        poly[i*CGF_M+:CGF_M] = poly[(i-1)*CGF_M+:CGF_M] ^ cgf_gf_mul(poly[i*CGF_M+:CGF_M], a);
        poly[0+:CGF_M] = cgf_gf_mul(poly[0+:CGF_M], a);
        degree = degree + 1;
      end
    end
    for (i = 0; i < CGF_PAR; i = i + 1) enc_gen_poly[i] = poly[i*CGF_M];
  end
endfunction

localparam [CGF_PAR-1:0] ENC_GEN = enc_gen_poly(0);

function automatic [CGF_PAR-1:0] enc_xtimes;
  input [CGF_PAR-1:0] v;
  begin
    enc_xtimes = {v[CGF_PAR-2:0], 1'b0} ^ (v[CGF_PAR-1] ? ENC_GEN : {CGF_PAR{1'b0}});
  end
endfunction

// One serial LFSR step: shift in bit u at x^CGF_PAR
function automatic [CGF_PAR-1:0] enc_lfsr_step;
  input [CGF_PAR-1:0] r;
  input u;
  begin
    enc_lfsr_step = {r[CGF_PAR-2:0], 1'b0} ^ ((r[CGF_PAR-1] ^ u) ? ENC_GEN : {CGF_PAR{1'b0}});
  end
endfunction

// x^(start+i) mod g in bits CGF_PAR*i, for i below count (at most CGF_WORD)
function automatic [CGF_PAR*CGF_WORD-1:0] enc_xpow_run;
  input integer start;
  input integer count;
  integer i;
  reg [CGF_PAR-1:0] v;
  begin
    for (i = 0; i < CGF_WORD; i = i + 1) enc_xpow_run[i*CGF_PAR+:CGF_PAR] = {CGF_PAR{1'b0}};
    v = {{(CGF_PAR - 1) {1'b0}}, 1'b1};
    for (i = 0; i < start + count; i = i + 1) begin
      if (i >= start) enc_xpow_run[(i-start)*CGF_PAR+:CGF_PAR] = v;
      v = enc_xtimes(v);
    end
  end
endfunction

function automatic [CGF_PAR-1:0] enc_mat_mul30;
  input [CGF_PAR*CGF_PAR-1:0] mat;
  input [CGF_PAR-1:0] v;
  integer i;
  begin
    enc_mat_mul30 = {CGF_PAR{1'b0}};
    for (i = 0; i < CGF_PAR; i = i + 1)
    if (v[i]) enc_mat_mul30 = enc_mat_mul30 ^ mat[i*CGF_PAR+:CGF_PAR];
  end
endfunction
