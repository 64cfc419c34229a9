// RS(255,239) encoder and decoder side by side, the unit as the top instantiates it
module cgf_rs (
    clk,
    rst_n,
    txf_info_valid,
    txf_info_data,
    txf_info_index,
    txf_par_rd,
    txf_par_fec,
    rs_enc_data,
    rxa_info_valid,
    rxa_info_data,
    rxa_info_index,
    rxa_info_slot,
    rxa_info_sync,
    rxa_par_valid,
    rxa_par_data,
    rxa_par_index,
    rxa_par_slot,
    rxa_par_sync,
    rs_rec_valid,
    rs_rec_slot,
    rs_rec_frow,
    rs_rec_dec,
    rs_rec_uncorr,
    rs_rec_ent_valid,
    rs_rec_ent_lane,
    rs_rec_ent_value,
    rs_rec_symbols,
    rs_rec_corr_cws,
    rs_rec_uncorr_cws,
    rs_rec_fec_ones,
    rs_rec_fec_zeros
);

  `include "cgf_frame.vh"
  `include "cgf_rs.vh"

  localparam integer RS_RW = 5;
  localparam integer RS_ENT = CGF_RS_WAYS * CGF_RS_T;
  localparam integer RS_SW = 8;

  input wire clk;
  input wire rst_n;
  input wire txf_info_valid;
  input wire [CGF_WORD-1:0] txf_info_data;
  input wire [CGF_IWW-1:0] txf_info_index;
  input wire txf_par_rd;
  input wire [2:0] txf_par_fec;
  output wire [CGF_WORD-1:0] rs_enc_data;
  input wire rxa_info_valid;
  input wire [CGF_WORD-1:0] rxa_info_data;
  input wire [CGF_IWW-1:0] rxa_info_index;
  input wire [1:0] rxa_info_slot;
  input wire rxa_info_sync;
  input wire rxa_par_valid;
  input wire [CGF_WORD-1:0] rxa_par_data;
  input wire [CGF_PWW-1:0] rxa_par_index;
  input wire [1:0] rxa_par_slot;
  input wire rxa_par_sync;
  output wire rs_rec_valid;
  output wire [1:0] rs_rec_slot;
  output wire [RS_RW-1:0] rs_rec_frow;
  output wire rs_rec_dec;
  output wire [CGF_RS_WAYS-1:0] rs_rec_uncorr;
  output wire [RS_ENT-1:0] rs_rec_ent_valid;
  output wire [RS_ENT*CGF_RS_LW-1:0] rs_rec_ent_lane;
  output wire [RS_ENT*CGF_RS_M-1:0] rs_rec_ent_value;
  output wire [RS_SW-1:0] rs_rec_symbols;
  output wire [CGF_RS_RCW-1:0] rs_rec_corr_cws;
  output wire [CGF_RS_RCW-1:0] rs_rec_uncorr_cws;
  output wire [CGF_RS_FBW-1:0] rs_rec_fec_ones;
  output wire [CGF_RS_FBW-1:0] rs_rec_fec_zeros;

  cgf_rs_enc u_enc (
      .clk(clk),
      .txf_info_valid(txf_info_valid),
      .txf_info_data(txf_info_data),
      .txf_info_index(txf_info_index),
      .txf_par_rd(txf_par_rd),
      .txf_par_fec(txf_par_fec),
      .rs_enc_data(rs_enc_data)
  );

  cgf_rs_dec u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .rxa_info_valid(rxa_info_valid),
      .rxa_info_data(rxa_info_data),
      .rxa_info_index(rxa_info_index),
      .rxa_info_slot(rxa_info_slot),
      .rxa_info_sync(rxa_info_sync),
      .rxa_par_valid(rxa_par_valid),
      .rxa_par_data(rxa_par_data),
      .rxa_par_index(rxa_par_index),
      .rxa_par_slot(rxa_par_slot),
      .rxa_par_sync(rxa_par_sync),
      .rs_rec_valid(rs_rec_valid),
      .rs_rec_slot(rs_rec_slot),
      .rs_rec_frow(rs_rec_frow),
      .rs_rec_dec(rs_rec_dec),
      .rs_rec_uncorr(rs_rec_uncorr),
      .rs_rec_ent_valid(rs_rec_ent_valid),
      .rs_rec_ent_lane(rs_rec_ent_lane),
      .rs_rec_ent_value(rs_rec_ent_value),
      .rs_rec_symbols(rs_rec_symbols),
      .rs_rec_corr_cws(rs_rec_corr_cws),
      .rs_rec_uncorr_cws(rs_rec_uncorr_cws),
      .rs_rec_fec_ones(rs_rec_fec_ones),
      .rs_rec_fec_zeros(rs_rec_fec_zeros)
  );

endmodule
