// GF(256) arithmetic and constant matrices of the RS units, needs cgf_frame.vh and cgf_rs.vh

function automatic [CGF_RS_M-1:0] rs_xtime;
  input [CGF_RS_M-1:0] a;
  begin
    rs_xtime = {a[CGF_RS_M-2:0], 1'b0} ^ (a[CGF_RS_M-1] ? CGF_RS_POLY : {CGF_RS_M{1'b0}});
  end
endfunction

// General product, shift and add
function automatic [CGF_RS_M-1:0] rs_mul;
  input [CGF_RS_M-1:0] a;
  input [CGF_RS_M-1:0] b;
  integer i;
  reg [CGF_RS_M-1:0] acc;
  reg [CGF_RS_M-1:0] sh;
  begin
    acc = {CGF_RS_M{1'b0}};
    sh  = a;
    for (i = 0; i < CGF_RS_M; i = i + 1) begin
      if (b[i]) acc = acc ^ sh;
      sh = rs_xtime(sh);
    end
    rs_mul = acc;
  end
endfunction

// alpha^e for any integer e, in constant contexts only
function automatic [CGF_RS_M-1:0] rs_alpha;
  input integer e;
  integer i;
  integer k;
  reg [CGF_RS_M-1:0] v;
  begin
    k = e % CGF_RS_N;
    if (k < 0) k = k + CGF_RS_N;
    v = {{(CGF_RS_M - 1) {1'b0}}, 1'b1};
    for (i = 0; i < k; i = i + 1) v = rs_xtime(v);
    rs_alpha = v;
  end
endfunction

// Multiplier by the constant v as an XOR matrix, bits 8j +: 8 select the inputs of output bit j
function automatic [CGF_RS_M*CGF_RS_M-1:0] rs_vmat;
  input [CGF_RS_M-1:0] v;
  integer i;
  integer j;
  reg [CGF_RS_M-1:0] p;
  begin
    rs_vmat = {(CGF_RS_M * CGF_RS_M) {1'b0}};
    p = v;
    for (i = 0; i < CGF_RS_M; i = i + 1) begin
      for (j = 0; j < CGF_RS_M; j = j + 1) rs_vmat[CGF_RS_M*j+i] = p[j];
      p = rs_xtime(p);
    end
  end
endfunction

function automatic [CGF_RS_M*CGF_RS_M-1:0] rs_cmat;
  input integer e;
  begin
    rs_cmat = rs_vmat(rs_alpha(e));
  end
endfunction

// Matrices of alpha^(scale*i) for i = 0 to count-1, matrix i at bits 64i
localparam integer RS_MAT = CGF_RS_M * CGF_RS_M;
localparam integer RS_TABLE_MAX = 72;

function automatic [RS_TABLE_MAX*RS_MAT-1:0] rs_cmat_table;
  input integer scale;
  input integer count;
  integer i;
  begin
    rs_cmat_table = {RS_TABLE_MAX{{RS_MAT{1'b0}}}};
    for (i = 0; i < count; i = i + 1) rs_cmat_table[RS_MAT*i+:RS_MAT] = rs_cmat(scale * i);
  end
endfunction

function automatic [CGF_RS_M-1:0] rs_cmul;
  input [CGF_RS_M-1:0] x;
  input [CGF_RS_M*CGF_RS_M-1:0] mat;
  integer j;
  begin
    for (j = 0; j < CGF_RS_M; j = j + 1) rs_cmul[j] = ^(x & mat[CGF_RS_M*j+:CGF_RS_M]);
  end
endfunction

// Generator prod (x - alpha^i), i = 0 to nsym-1, coefficient g_j in bits 8j +: 8
function automatic [CGF_RS_M*(CGF_RS_NSYM+1)-1:0] rs_gen_poly;
  input integer nsym;
  integer i;
  integer j;
  reg [CGF_RS_M*(CGF_RS_NSYM+1)-1:0] g;
  begin
    g = {{(CGF_RS_M * CGF_RS_NSYM) {1'b0}}, 8'h01};
    for (i = 0; i < nsym; i = i + 1) begin
      for (j = i + 1; j > 0; j = j - 1)
      g[CGF_RS_M*j+:CGF_RS_M] = g[CGF_RS_M*(j-1)+:CGF_RS_M] ^
          rs_mul(g[CGF_RS_M*j+:CGF_RS_M], rs_alpha(i));
      g[0+:CGF_RS_M] = rs_mul(g[0+:CGF_RS_M], rs_alpha(i));
    end
    rs_gen_poly = g;
  end
endfunction

// Symbols of way b in the four lanes of a word, lane 0 in the top byte
function automatic [CGF_WLANES*CGF_RS_M-1:0] rs_way_syms;
  input [CGF_WORD-1:0] word;
  input integer b;
  integer k;
  begin
    for (k = 0; k < CGF_WLANES; k = k + 1)
    rs_way_syms[CGF_RS_M*(CGF_WLANES-1-k)+:CGF_RS_M] = word[CGF_WORD-CGF_RS_M-CGF_LANE*k-CGF_RS_M*b+:CGF_RS_M];
  end
endfunction
