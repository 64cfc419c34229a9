// One four-lane step of all 16 ways, syndrome Horner step or encoder remainder step
module cgf_rs_step (
    rs_step_state,
    rs_step_word,
    rs_step_keep,
    rs_step_load,
    rs_step_next
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"
  `include "cgf_rs_func.vh"

  parameter integer ENCODE = 0;

  // Syndromes: S_j <- S_j alpha^(4j) + sum over k of s_k alpha^(j(3-k))
  localparam [RS_TABLE_MAX*RS_MAT-1:0] STEP_ADV = rs_cmat_table(CGF_WLANES, CGF_RS_NSYM);
  localparam [RS_TABLE_MAX*RS_MAT-1:0] STEP_LANE1 = rs_cmat_table(1, CGF_RS_NSYM);
  localparam [RS_TABLE_MAX*RS_MAT-1:0] STEP_LANE2 = rs_cmat_table(2, CGF_RS_NSYM);
  localparam [RS_TABLE_MAX*RS_MAT-1:0] STEP_LANE3 = rs_cmat_table(3, CGF_RS_NSYM);
  // Encoder: per symbol fb = s ^ R_15, R <- R x + fb g, with generator coefficient g_j
  localparam [CGF_RS_M*(CGF_RS_NSYM+1)-1:0] STEP_GEN = rs_gen_poly(CGF_RS_NSYM);

  function automatic [RS_TABLE_MAX*RS_MAT-1:0] step_gen_table;
    input integer count;
    integer j;
    begin
      step_gen_table = {RS_TABLE_MAX{{RS_MAT{1'b0}}}};
      for (j = 0; j < count; j = j + 1)
      step_gen_table[RS_MAT*j+:RS_MAT] = rs_vmat(STEP_GEN[CGF_RS_M*j+:CGF_RS_M]);
    end
  endfunction

  localparam [RS_TABLE_MAX*RS_MAT-1:0] STEP_GEN_MAT = step_gen_table(CGF_RS_NSYM);

  input wire [CGF_RS_STATE-1:0] rs_step_state;
  input wire [CGF_WORD-1:0] rs_step_word;
  input wire [CGF_WLANES-1:0] rs_step_keep;
  input wire rs_step_load;
  output wire [CGF_RS_STATE-1:0] rs_step_next;

  // Lanes outside the frame row enter as zeros
  wire [CGF_WORD-1:0] step_lane_mask;
  wire [CGF_WORD-1:0] step_word;

  genvar k;
  generate
    for (k = 0; k < CGF_WLANES; k = k + 1) begin : g_mask
      assign step_lane_mask[CGF_WORD-CGF_LANE*(k+1)+:CGF_LANE] = {CGF_LANE{rs_step_keep[k]}};
    end
  endgenerate

  assign step_word = rs_step_word & step_lane_mask;

  genvar b;
  generate
    for (b = 0; b < CGF_RS_WAYS; b = b + 1) begin : g_way
      wire [CGF_WLANES*CGF_RS_M-1:0] syms = rs_way_syms(step_word, b);
      reg [CGF_RS_CW-1:0] cw;
      reg [CGF_RS_M-1:0] fb;
      integer j;
      integer s;

      always @* begin
        cw = rs_step_load ? {CGF_RS_CW{1'b0}} : rs_step_state[CGF_RS_CW*b+:CGF_RS_CW];
        if (ENCODE != 0) begin
          for (s = 0; s < CGF_WLANES; s = s + 1) begin
            fb = syms[CGF_RS_M*(CGF_WLANES-1-s)+:CGF_RS_M] ^ cw[CGF_RS_CW-CGF_RS_M+:CGF_RS_M];
            cw = {cw[CGF_RS_CW-CGF_RS_M-1:0], {CGF_RS_M{1'b0}}};
            for (j = 0; j < CGF_RS_NSYM; j = j + 1)
            cw[CGF_RS_M*j+:CGF_RS_M] = cw[CGF_RS_M*j+:CGF_RS_M] ^
                rs_cmul(fb, STEP_GEN_MAT[RS_MAT*j+:RS_MAT]);
          end
        end else begin
          for (j = 0; j < CGF_RS_NSYM; j = j + 1) begin
            cw[CGF_RS_M*j+:CGF_RS_M] = rs_cmul(cw[CGF_RS_M*j+:CGF_RS_M], STEP_ADV[RS_MAT*j+:RS_MAT])
                ^ rs_cmul(syms[3*CGF_RS_M+:CGF_RS_M], STEP_LANE3[RS_MAT*j+:RS_MAT]) ^
                rs_cmul(syms[2*CGF_RS_M+:CGF_RS_M], STEP_LANE2[RS_MAT*j+:RS_MAT]) ^
                rs_cmul(syms[CGF_RS_M+:CGF_RS_M], STEP_LANE1[RS_MAT*j+:RS_MAT]) ^ syms[0+:CGF_RS_M];
          end
        end
      end

      assign rs_step_next[CGF_RS_CW*b+:CGF_RS_CW] = cw;
    end
  endgenerate

endmodule
