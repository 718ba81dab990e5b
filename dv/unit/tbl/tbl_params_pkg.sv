// Sizes of the sur_tbl under test
`ifndef TBL_DEPTH
`define TBL_DEPTH 256
`endif
`ifndef TBL_DATA_W
`define TBL_DATA_W 128
`endif
`ifndef TBL_SCRUB_ALONE
`define TBL_SCRUB_ALONE 0
`endif

package tbl_params_pkg;
`include "sur_defs.vh"

  localparam int DEPTH       = `TBL_DEPTH;
  localparam int DATA_W      = `TBL_DATA_W;
  localparam int BUF_DEPTH   = 32;
  localparam int LATE_WRITES = 14;
  localparam bit SCRUB_ALONE = `TBL_SCRUB_ALONE;
  localparam int AW          = $clog2(DEPTH);
  localparam int LANES       = (DATA_W + 63) / 64;
  localparam int CHECK_W     = 8 * LANES;
  localparam int WORD_W      = DATA_W + CHECK_W;
  localparam int BANK_DEPTH  = (DEPTH + 3) / 4;
  localparam int PERIOD      = 10;

  // cycles from request to result
  localparam int READ_LATENCY  = SUR_TBL_RD_LAT;
  localparam int SCRUB_LATENCY = SUR_TBL_RD_LAT + 1;
endpackage
