// Record and schedule assertions for the RS decoder, attached with bind
module cgf_rs_chk (
    clk,
    rst_n,
    syn_valid,
    syn_data,
    dec_kes_busy,
    dec_chien_load,
    dec_chien_busy,
    rs_rec_valid,
    rs_rec_dec,
    rs_rec_uncorr,
    rs_rec_ent_valid,
    rs_rec_ent_lane,
    rs_rec_ent_value,
    rs_rec_symbols,
    rs_rec_corr_cws,
    rs_rec_uncorr_cws
);

  localparam int Ways = 16;
  localparam int Entries = 8;
  localparam int Nsym = 16;
  localparam int LastLane = 254;
  localparam int InFlight = 2;

  input logic clk;
  input logic rst_n;
  input logic syn_valid;
  input logic [Ways*Nsym*8-1:0] syn_data;
  input logic dec_kes_busy;
  input logic dec_chien_load;
  input logic dec_chien_busy;
  input logic rs_rec_valid;
  input logic rs_rec_dec;
  input logic [Ways-1:0] rs_rec_uncorr;
  input logic [Ways*Entries-1:0] rs_rec_ent_valid;
  input logic [Ways*Entries*8-1:0] rs_rec_ent_lane;
  input logic [Ways*Entries*8-1:0] rs_rec_ent_value;
  input logic [7:0] rs_rec_symbols;
  input logic [4:0] rs_rec_corr_cws;
  input logic [4:0] rs_rec_uncorr_cws;

  // GF(256) of x^8+x^4+x^3+x^2+1, built here
  logic [7:0] gf_exp[255];
  int gf_log[256];

  initial begin
    logic [8:0] x = 9'h1;
    for (int i = 0; i < 255; i++) begin
      gf_exp[i] = x[7:0];
      gf_log[x[7:0]] = i;
      x = x << 1;
      if (x[8]) x = x ^ 9'h11d;
    end
  end

  function automatic logic [7:0] gf_scale(logic [7:0] value, int power);
    if (value == 0) return 8'h0;
    return gf_exp[(gf_log[value]+power)%255];
  endfunction

  // Syndromes of each frame row in flight, to check that the corrections explain them
  // A record's syndromes are dropped in the cycle after it, so the checks below read them first
  logic [Ways*Nsym*8-1:0] held[$];
  logic rec_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
      rec_done <= 1'b0;
    end else begin
      rec_done <= rs_rec_valid;
      if (rec_done && held.size() != 0) void'(held.pop_front());
      if (syn_valid) held.push_back(syn_data);
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(syn_valid && dec_kes_busy) && !(dec_chien_load && dec_chien_busy))
  else $error("cgf_rs_dec: a frame row arrived while the previous one was still in its stage");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) held.size() <= InFlight)
  else $error("cgf_rs_dec: more than %0d frame rows in flight", InFlight);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rs_rec_valid))
  else $error("cgf_rs_dec: unknown record valid");

  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rec_valid |-> !$isunknown(
      {rs_rec_dec, rs_rec_uncorr, rs_rec_ent_valid, rs_rec_symbols}
  ))
  else $error("cgf_rs_dec: unknown record fields");

  a_not_decoded_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_rec_valid && !rs_rec_dec |-> rs_rec_uncorr == '0 && rs_rec_ent_valid == '0 && rs_rec_symbols == '0 &&
          rs_rec_corr_cws == '0 && rs_rec_uncorr_cws == '0)
  else $error("cgf_rs_dec: a frame row that was not decoded reports results");

  a_symbol_count :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rec_valid |-> rs_rec_symbols == $countones(
      rs_rec_ent_valid
  ))
  else $error("cgf_rs_dec: symbol count differs from the valid entries");

  a_codeword_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_rec_valid |-> rs_rec_uncorr_cws == $countones(
      rs_rec_uncorr
  ) && rs_rec_corr_cws + rs_rec_uncorr_cws <= Ways)
  else $error("cgf_rs_dec: codeword counts do not match the record");

  for (genvar b = 0; b < Ways; b++) begin : g_way
    wire [Entries-1:0] valid = rs_rec_ent_valid[Entries*b+:Entries];

    a_uncorr_empty :
    assert property (@(posedge clk) disable iff (!rst_n) rs_rec_valid && rs_rec_uncorr[b] |-> valid == '0)
    else $error("cgf_rs_dec way %0d: uncorrectable codeword with corrections", b);

    for (genvar e = 0; e < Entries; e++) begin : g_entry
      wire [7:0] lane = rs_rec_ent_lane[8*(Entries*b+e)+:8];
      wire [7:0] value = rs_rec_ent_value[8*(Entries*b+e)+:8];

      a_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          rs_rec_valid && valid[e] |-> lane <= LastLane && value != 8'h0)
      else $error("cgf_rs_dec way %0d entry %0d: lane %0d value %h", b, e, lane, value);

      if (e > 0) begin : g_order
        wire [7:0] lower = rs_rec_ent_lane[8*(Entries*b+e-1)+:8];
        a_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            rs_rec_valid && valid[e] |-> valid[e-1] && lower < lane)
        else
          $error("cgf_rs_dec way %0d entry %0d: entries not packed in increasing lane order", b, e);
      end
    end

    // A corrected codeword's values at degrees 254 - lane give exactly its syndromes
    logic [7:0] sum;

    always_ff @(posedge clk) begin
      if (rst_n && rs_rec_valid && rs_rec_dec && !rs_rec_uncorr[b] && held.size() != 0) begin
        for (int j = 0; j < Nsym; j++) begin
          sum = 8'h0;
          for (int e = 0; e < Entries; e++) begin
            if (valid[e])
              sum ^= gf_scale(
                  rs_rec_ent_value[8*(Entries*b+e)+:8],
                  j * (LastLane - int'(rs_rec_ent_lane[8*(Entries*b+e)+:8]))
              );
          end
          a_explains :
          assert (sum == held[0][8*(Nsym*b+j)+:8])
          else $error("cgf_rs_dec way %0d: corrections do not give syndrome %0d", b, j);
        end
      end
    end
  end

endmodule

bind cgf_rs_dec cgf_rs_chk u_rs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .syn_valid(syn_valid),
    .syn_data(syn_data),
    .dec_kes_busy(dec_kes_busy),
    .dec_chien_load(dec_chien_load),
    .dec_chien_busy(dec_chien_busy),
    .rs_rec_valid(rs_rec_valid),
    .rs_rec_dec(rs_rec_dec),
    .rs_rec_uncorr(rs_rec_uncorr),
    .rs_rec_ent_valid(rs_rec_ent_valid),
    .rs_rec_ent_lane(rs_rec_ent_lane),
    .rs_rec_ent_value(rs_rec_ent_value),
    .rs_rec_symbols(rs_rec_symbols),
    .rs_rec_corr_cws(rs_rec_corr_cws),
    .rs_rec_uncorr_cws(rs_rec_uncorr_cws)
);
