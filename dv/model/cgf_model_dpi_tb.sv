// DPI smoke test: the model's imports seen from Verilator
module cgf_model_dpi_tb;
  `include "cgf_model_dpi.svh"

  localparam int FRAMES = 12;
  localparam int INFO_WORDS = 239;
  localparam longint SEED = 5;
  localparam real BER = 2.0e-3;

  int errors = 0;

  task automatic expect_eq(input string what, input longint seen, input longint want);
    if (seen != want) begin
      errors++;
      $display("  mismatch %s: seen %0d, expected %0d", what, seen, want);
    end
  endtask

  // Component decode of a two-error syndrome
  task automatic check_component();
    int syn;
    int nerr;
    int deg  [3];
    int fail;

    syn  = cgf_dpi_syn_of_degree(17) ^ cgf_dpi_syn_of_degree(900);
    fail = cgf_dpi_bch_decode(syn, 1022, nerr, deg[0], deg[1], deg[2]);
    expect_eq("bch fail", longint'(fail), longint'(0));
    expect_eq("bch nerr", longint'(nerr), longint'(2));
    expect_eq("bch deg0", longint'(deg[0]), longint'(17));
    expect_eq("bch deg1", longint'(deg[1]), longint'(900));
    fail = cgf_dpi_bch_decode(syn, 868, nerr, deg[0], deg[1], deg[2]);
    expect_eq("bch beyond row 0 length", longint'(fail), longint'(1));
  endtask

  // One block through transmit, seeded channel and receive
  task automatic check_stream();
    chandle tx;
    chandle chan;
    chandle rx;
    bit [511:0] sent[$];
    bit [511:0] word;
    bit [511:0] line;
    bit [511:0] hit;
    bit sof;
    bit uncorr;
    int uncorr_blk;
    int ones;
    int zeros;
    int injected;
    int received = 0;

    tx   = cgf_dpi_tx_new();
    chan = cgf_dpi_chan_new(0, 0.0);
    rx   = cgf_dpi_rx_new(1, 7);
    cgf_dpi_chan_set_pattern(chan, 1, SEED, BER);

    for (int f = 0; f < FRAMES; f++) begin
      for (int s = 0; s < INFO_WORDS; s++) begin
        for (int k = 0; k < 16; k++) word[32*k+:32] = $urandom;
        expect_eq("tx frame start", longint'(cgf_dpi_tx_push(tx, word, s == 0)), longint'(0));
        if (s == 0) word[511:400] = {48'hF6F6F6282828, 8'(f), word[455:408], 8'h3F};
        sent.push_back(word);
        while (cgf_dpi_tx_pop(
            tx, line
        ) != 0) begin
          void'(cgf_dpi_chan_apply(chan, line, hit));
          cgf_dpi_rx_push(rx, hit);
        end
      end
    end

    expect_eq("decoded blocks", longint'(cgf_dpi_rx_blocks(rx)), longint'(1));
    injected = cgf_dpi_pattern(SEED, 0, BER);
    expect_eq("block result", longint'(cgf_dpi_rx_result(rx, 0, uncorr_blk, ones, zeros)),
              longint'(0));
    expect_eq("block uncorrectable", longint'(uncorr_blk), longint'(0));
    expect_eq("corrected bits", longint'(ones) + longint'(zeros), longint'(injected));
    while (cgf_dpi_rx_pop(
        rx, word, sof, uncorr
    ) != 0) begin
      if (word != sent[received])
        expect_eq($sformatf("info word %0d", received), longint'(1), longint'(0));
      expect_eq("sof", longint'(sof), longint'((received % INFO_WORDS) == 0));
      expect_eq("uncorrectable word", longint'(uncorr), longint'(0));
      received++;
    end
    expect_eq("received words", longint'(received), longint'(1912));
    $display("  block 0: %0d errors injected, %0d ones and %0d zeros corrected", injected, ones,
             zeros);

    cgf_dpi_tx_free(tx);
    cgf_dpi_chan_free(chan);
    cgf_dpi_rx_free(rx);
  endtask

  // RS on a frame row with three bad bytes in subrow 5
  task automatic check_rs();
    bit [32639:0] frow;
    bit [32639:0] coded;
    bit [32639:0] fixed;
    bit [15:0] bad;
    bit [63:0] count;

    for (int k = 0; k < 1020; k++) frow[32*k+:32] = $urandom;
    cgf_dpi_rs_encode_frow(frow, coded);
    frow = coded;
    for (int i = 0; i < 3; i++) frow[32639-8*(5+16*(10+40*i))-:8] ^= 8'h5A;
    expect_eq("rs uncorrectable codewords", longint'(cgf_dpi_rs_decode_frow(frow, fixed, bad, count
              )), longint'(0));
    expect_eq("rs repaired", longint'(fixed == coded), longint'(1));
    expect_eq("rs count way 5", longint'(count[23:20]), longint'(3));
    expect_eq("rs count other ways", longint'({count[63:24], count[19:0]}), longint'(0));
    expect_eq("rs flags", longint'(bad), longint'(0));
  endtask

  initial begin
    void'($urandom(7));
    check_component();
    check_stream();
    check_rs();
    if (errors == 0) $display("cgf_model_dpi_tb: PASS");
    else $display("cgf_model_dpi_tb: FAIL (%0d mismatches)", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end
endmodule
