// C reference model imports
`ifndef CGF_MODEL_DPI_SVH
`define CGF_MODEL_DPI_SVH

// Field and component codec
import "DPI-C" function int cgf_dpi_syn_of_degree(input int degree);
import "DPI-C" function int cgf_dpi_row_len(input int row);
import "DPI-C" function int cgf_dpi_col_len(input int col);
import "DPI-C" function int cgf_dpi_bch_decode(
  input  int syn,
  input  int len,
  output int nerr,
  output int deg0,
  output int deg1,
  output int deg2
);

// Transmit side
import "DPI-C" function chandle cgf_dpi_tx_new();
import "DPI-C" function void cgf_dpi_tx_free(input chandle tx);
import "DPI-C" function int cgf_dpi_tx_push(
  input chandle tx,
  input bit [511:0] data,
  input bit sof
);
import "DPI-C" function int cgf_dpi_tx_pop(
  input chandle tx,
  output bit [511:0] line
);
import "DPI-C" function int cgf_dpi_tx_slot(input chandle tx);

// Channel
import "DPI-C" function chandle cgf_dpi_chan_new(
  input longint seed,
  input real ber
);
import "DPI-C" function void cgf_dpi_chan_free(input chandle chan);
import "DPI-C" function void cgf_dpi_chan_set_ber(
  input chandle chan,
  input real ber
);
import "DPI-C" function void cgf_dpi_chan_set_pattern(
  input chandle chan,
  input int on,
  input longint seed,
  input real ber
);
import "DPI-C" function void cgf_dpi_chan_burst(
  input chandle chan,
  input longint start_bit,
  input int length,
  input int full
);
import "DPI-C" function void cgf_dpi_chan_offset(
  input chandle chan,
  input int bits
);
import "DPI-C" function int cgf_dpi_chan_apply(
  input chandle chan,
  input bit [511:0] din,
  output bit [511:0] dout
);
import "DPI-C" function longint cgf_dpi_chan_flips(input chandle chan);

// Error pattern of one block
import "DPI-C" function int cgf_dpi_pattern(
  input longint seed,
  input int block,
  input real ber
);
import "DPI-C" function void cgf_dpi_pattern_get(
  input  int index,
  output int row,
  output int col
);

// Receive expectation
import "DPI-C" function chandle cgf_dpi_rx_new(
  input int reverting,
  input int iterations
);
import "DPI-C" function void cgf_dpi_rx_free(input chandle rx);
import "DPI-C" function void cgf_dpi_rx_push(
  input chandle rx,
  input bit [511:0] line
);
import "DPI-C" function int cgf_dpi_rx_pop(
  input chandle rx,
  output bit [511:0] data,
  output bit sof,
  output bit uncorr
);
import "DPI-C" function int cgf_dpi_rx_blocks(input chandle rx);
import "DPI-C" function int cgf_dpi_rx_result(
  input chandle rx,
  input int block,
  output int uncorr,
  output int ones,
  output int zeros
);
import "DPI-C" function int cgf_dpi_rx_flip(
  input chandle rx,
  input int block,
  input int row,
  input int col
);
import "DPI-C" function int cgf_dpi_rx_snap_row(
  input chandle rx,
  input int block,
  input int boundary,
  input int row
);
import "DPI-C" function int cgf_dpi_rx_snap_col(
  input chandle rx,
  input int block,
  input int boundary,
  input int col
);

// Stand-alone block decoder
import "DPI-C" function chandle cgf_dpi_dec_new();
import "DPI-C" function void cgf_dpi_dec_free(input chandle dec);
import "DPI-C" function void cgf_dpi_dec_clear(input chandle dec);
import "DPI-C" function void cgf_dpi_dec_add_error(
  input chandle dec,
  input int row,
  input int col
);
import "DPI-C" function int cgf_dpi_dec_load_pattern(
  input chandle dec,
  input longint seed,
  input int block,
  input real ber
);
import "DPI-C" function void cgf_dpi_dec_run(
  input chandle dec,
  input int reverting,
  input int iterations,
  output int uncorr,
  output int ones,
  output int zeros
);
import "DPI-C" function int cgf_dpi_dec_flip(
  input chandle dec,
  input int row,
  input int col
);
import "DPI-C" function int cgf_dpi_dec_snap_row(
  input chandle dec,
  input int boundary,
  input int row
);
import "DPI-C" function int cgf_dpi_dec_snap_col(
  input chandle dec,
  input int boundary,
  input int col
);

// RS(255,239) on one frame row, byte 0 in bits 32639:32632
import "DPI-C" function void cgf_dpi_rs_encode_frow(
  input  bit [32639:0] din,
  output bit [32639:0] dout
);
import "DPI-C" function int cgf_dpi_rs_decode_frow(
  input bit [32639:0] din,
  output bit [32639:0] dout,
  output bit [15:0] uncorr,
  output bit [63:0] corrected
);

`endif
