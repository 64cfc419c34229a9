// Assertions for cgf_pm, bound to every instance
module cgf_pm_chk (
    clk,
    rst_n,
    pm_tick,
    buf_pm_start,
    buf_pm_start_slot,
    buf_pm_info_valid,
    buf_pm_info_slot,
    buf_pm_rs_split,
    buf_pm_rs_end,
    buf_pm_rs_row,
    buf_pm_done,
    buf_pm_done_slot,
    pm_blk_valid,
    pm_row_valid,
    pm_lat_valid,
    pm_lat_ones,
    pm_lat_zeros,
    pm_lat_blocks,
    pm_lat_uncorr,
    pm_lat_rs_symbols,
    pm_lat_rs_corr,
    pm_lat_rs_uncorr,
    pm_lat_rs_rows,
    pm_sd,
    pm_sf
);

  localparam int Slots = 3;
  localparam int ResultLatency = 4;
  localparam int RowLatency = 5;

  input logic clk;
  input logic rst_n;
  input logic pm_tick;
  input logic buf_pm_start;
  input logic [1:0] buf_pm_start_slot;
  input logic buf_pm_info_valid;
  input logic [1:0] buf_pm_info_slot;
  input logic [2:0] buf_pm_rs_split;
  input logic buf_pm_rs_end;
  input logic buf_pm_rs_row;
  input logic buf_pm_done;
  input logic [1:0] buf_pm_done_slot;
  input logic pm_blk_valid;
  input logic pm_row_valid;
  input logic pm_lat_valid;
  input logic [31:0] pm_lat_ones;
  input logic [31:0] pm_lat_zeros;
  input logic [31:0] pm_lat_blocks;
  input logic [31:0] pm_lat_uncorr;
  input logic [31:0] pm_lat_rs_symbols;
  input logic [31:0] pm_lat_rs_corr;
  input logic [31:0] pm_lat_rs_uncorr;
  input logic [31:0] pm_lat_rs_rows;
  input logic pm_sd;
  input logic pm_sf;

  // Ticks at least 4 cycles apart
  assert property (@(posedge clk) disable iff (!rst_n) pm_tick |=> !pm_tick [* 3])
  else $error("cgf_pm_chk: pm_tick pulses closer than 4 cycles");

  // Latched values two cycles after each tick, never otherwise
  assert property (@(posedge clk) disable iff (!rst_n) pm_tick |-> ##2 pm_lat_valid)
  else $error("cgf_pm_chk: no pm_lat_valid two cycles after pm_tick");
  assert property (@(posedge clk) disable iff (!rst_n) pm_lat_valid |-> $past(pm_tick, 2))
  else $error("cgf_pm_chk: pm_lat_valid without a tick");

  // One block result a fixed time after each done
  assert property (@(posedge clk) disable iff (!rst_n) buf_pm_done |-> ##ResultLatency pm_blk_valid)
  else $error("cgf_pm_chk: no block result after buf_pm_done");
  assert property (@(posedge clk) disable iff (!rst_n) pm_blk_valid |-> $past(
      buf_pm_done, ResultLatency
  ))
  else $error("cgf_pm_chk: block result without buf_pm_done");
  assert property (@(posedge clk) disable iff (!rst_n) buf_pm_done |-> buf_pm_done_slot < Slots)
  else $error("cgf_pm_chk: buf_pm_done for no slot");

  // RS words hold one to four lanes of their first frame row, and all four unless that row ends
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_pm_info_valid |-> buf_pm_rs_split >= 3'd1 && buf_pm_rs_split <= 3'd4)
  else $error("cgf_pm_chk: RS split %0d out of range", buf_pm_rs_split);
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_pm_info_valid && !buf_pm_rs_end |-> buf_pm_rs_split == 3'd4)
  else $error("cgf_pm_chk: RS word split without a row end");

  // One RS row event a fixed time after each counted row end
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_pm_info_valid && buf_pm_rs_end && buf_pm_rs_row |-> ##RowLatency pm_row_valid)
  else $error("cgf_pm_chk: no row event after an RS row end");
  assert property (@(posedge clk) disable iff (!rst_n) pm_row_valid |-> $past(
      buf_pm_info_valid && buf_pm_rs_end && buf_pm_rs_row, RowLatency
  ))
  else $error("cgf_pm_chk: RS row event without a row end");

  // A slot's sums are read out before a new block of that slot clears them
  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_pm_done && buf_pm_done_slot == s |=>
            !(buf_pm_start && buf_pm_start_slot == s) [* ResultLatency - 2])
    else $error("cgf_pm_chk: slot %0d cleared before its result was taken", s);

    // The block's last info word at least two cycles before its done
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_pm_info_valid && buf_pm_info_slot == s |=> !(buf_pm_done && buf_pm_done_slot == s))
    else $error("cgf_pm_chk: slot %0d done right after one of its info words", s);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pm_lat_valid,
        pm_lat_ones,
        pm_lat_zeros,
        pm_lat_blocks,
        pm_lat_uncorr,
        pm_sd,
        pm_sf,
        pm_lat_rs_symbols,
        pm_lat_rs_corr,
        pm_lat_rs_uncorr,
        pm_lat_rs_rows
      }
  ))
  else $error("cgf_pm_chk: unknown output");

  cover property (@(posedge clk) disable iff (!rst_n) pm_tick && pm_blk_valid);
  cover property (@(posedge clk) disable iff (!rst_n) pm_tick && pm_row_valid);
  cover property (@(posedge clk) disable iff (!rst_n) $rose(pm_sd));
  cover property (@(posedge clk) disable iff (!rst_n) $fell(pm_sf));

endmodule

bind cgf_pm cgf_pm_chk u_cgf_pm_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pm_tick          (pm_tick),
    .buf_pm_start     (buf_pm_start),
    .buf_pm_start_slot(buf_pm_start_slot),
    .buf_pm_info_valid(buf_pm_info_valid),
    .buf_pm_info_slot (buf_pm_info_slot),
    .buf_pm_rs_split  (buf_pm_rs_split),
    .buf_pm_rs_end    (buf_pm_rs_end),
    .buf_pm_rs_row    (buf_pm_rs_row),
    .buf_pm_done      (buf_pm_done),
    .buf_pm_done_slot (buf_pm_done_slot),
    .pm_blk_valid     (pm_blk_valid_q),
    .pm_row_valid     (rs_pm_valid),
    .pm_lat_valid     (pm_lat_valid),
    .pm_lat_ones      (pm_lat_ones),
    .pm_lat_zeros     (pm_lat_zeros),
    .pm_lat_blocks    (pm_lat_blocks),
    .pm_lat_uncorr    (pm_lat_uncorr),
    .pm_lat_rs_symbols(pm_lat_rs_symbols),
    .pm_lat_rs_corr   (pm_lat_rs_corr),
    .pm_lat_rs_uncorr (pm_lat_rs_uncorr),
    .pm_lat_rs_rows   (pm_lat_rs_rows),
    .pm_sd            (pm_sd),
    .pm_sf            (pm_sf)
);
