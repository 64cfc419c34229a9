// Field and syndrome word
`ifdef CGF_SMALL
localparam integer CGF_M = 5;
localparam [CGF_M-1:0] CGF_POLY = 5'h05;
`else
localparam integer CGF_M = 10;
localparam [CGF_M-1:0] CGF_POLY = 10'h009;
`endif
localparam integer CGF_Q = (1 << CGF_M) - 1;

// Syndrome word {S5, S3, S1}
localparam integer CGF_SW = 3 * CGF_M;
localparam integer CGF_S1_LSB = 0;
localparam integer CGF_S3_LSB = CGF_M;
localparam integer CGF_S5_LSB = 2 * CGF_M;

`ifdef CGF_SMALL
`include "cgf_gf5_tables.vh"
`else
`include "cgf_gf10_tables.vh"
`endif

// Polynomial-basis product, reduced by CGF_POLY
function automatic [CGF_M-1:0] cgf_gf_mul;
  input [CGF_M-1:0] a;
  input [CGF_M-1:0] b;
  integer i;
  reg [CGF_M-1:0] acc;
  reg [CGF_M-1:0] sh;
  begin
    acc = {CGF_M{1'b0}};
    sh  = a;
    for (i = 0; i < CGF_M; i = i + 1) begin
      if (b[i]) acc = acc ^ sh;
      sh = {sh[CGF_M-2:0], 1'b0} ^ (sh[CGF_M-1] ? CGF_POLY : {CGF_M{1'b0}});
    end
    cgf_gf_mul = acc;
  end
endfunction

// alpha^e for any integer e, negative allowed; constant contexts only
function automatic [CGF_M-1:0] cgf_gf_alpha;
  input integer e;
  integer i;
  integer k;
  reg [CGF_M-1:0] v;
  begin
    k = e % CGF_Q;
    if (k < 0) k = k + CGF_Q;
    v = {{(CGF_M - 1) {1'b0}}, 1'b1};
    for (i = 0; i < k; i = i + 1) begin
      v = {v[CGF_M-2:0], 1'b0} ^ (v[CGF_M-1] ? CGF_POLY : {CGF_M{1'b0}});
    end
    cgf_gf_alpha = v;
  end
endfunction

// {S5, S3, S1} of a single one at degree d
function automatic [CGF_SW-1:0] cgf_syn_of_degree;
  input integer d;
  begin
    cgf_syn_of_degree = {cgf_gf_alpha(5 * d), cgf_gf_alpha(3 * d), cgf_gf_alpha(d)};
  end
endfunction
