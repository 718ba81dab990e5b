// ECC reports of the working-order table
//
// Twelve sources report here: the eight index ways, the record and pending
// tables, the EXECID table and the free list. Each keeps its own FIFO in
// sur_ecc_merge, sized by the stage at which the operations read it. The free
// list reads ahead of allocation rather than for an operation, so a run of
// bad entries can report in every cycle whatever the stall. It is therefore
// drained first, and its FIFO never holds more than what arrived last cycle.
module sur_wot_ecc #(
    parameter ORDERS = 32768
) (
  clk,
  rst_n,
  idx_err_valid,
  idx_err_double,
  idx_err_addr,
  idx_err_scrub,
  rec_err_valid,
  rec_err_double,
  rec_err_addr,
  rec_err_scrub,
  pend_err_valid,
  pend_err_double,
  pend_err_addr,
  pend_err_scrub,
  xid_err_valid,
  xid_err_double,
  xid_err_addr,
  xid_err_scrub,
  alloc_err_valid,
  alloc_err_double,
  alloc_err_addr,
  alloc_err_scrub,
  scrub_hold,
  wot_ecc_valid,
  wot_ecc_double,
  wot_ecc_table,
  wot_ecc_addr,
  stall,
  lost
);

  `include "sur_defs.vh"

  localparam WAYS = SUR_INDEX_WAYS;
  localparam HANDLE_AW = $clog2(ORDERS);
  localparam SOURCES = 2 * WAYS + 4;
  localparam SOURCE_FREE = SOURCES - 1;

  // Cycles from launch to the last finding: an index read at P1 for the
  // second key of a replace, a record read at P4, the EXECID read at P0.
  localparam [7:0] REACH_INDEX = SUR_P_RD_INDEX_B + SUR_TBL_RD_LAT;
  localparam [7:0] REACH_RECORD = SUR_P_RD_RECORD + SUR_TBL_RD_LAT;
  localparam [7:0] REACH_EXECID = SUR_P_RD_EXECID + SUR_TBL_RD_LAT;
  localparam [7:0] REACH_FREE = 8'd0;

  input clk;
  input rst_n;
  input [2*WAYS-1:0] idx_err_valid;
  input [2*WAYS-1:0] idx_err_double;
  input [2*WAYS*16-1:0] idx_err_addr;
  input [2*WAYS-1:0] idx_err_scrub;
  input rec_err_valid;
  input rec_err_double;
  input [HANDLE_AW-1:0] rec_err_addr;
  input rec_err_scrub;
  input pend_err_valid;
  input pend_err_double;
  input [HANDLE_AW-1:0] pend_err_addr;
  input pend_err_scrub;
  input xid_err_valid;
  input xid_err_double;
  input [15:0] xid_err_addr;
  input xid_err_scrub;
  input alloc_err_valid;
  input alloc_err_double;
  input [15:0] alloc_err_addr;
  input alloc_err_scrub;
  output scrub_hold;
  output wot_ecc_valid;
  output wot_ecc_double;
  output [SUR_TID_W-1:0] wot_ecc_table;
  output [15:0] wot_ecc_addr;
  output stall;
  output lost;

  wire [   SOURCES-1:0] err_valid;
  wire [   SOURCES-1:0] err_double;
  wire [SOURCES*16-1:0] err_addr;
  wire [   SOURCES-1:0] err_scrub;
  wire [          15:0] rec_addr;
  wire [          15:0] pend_addr;

  // a pending word is part of its order record and reports as one
  assign rec_addr   = {{(16 - HANDLE_AW) {1'b0}}, rec_err_addr};
  assign pend_addr  = {{(16 - HANDLE_AW) {1'b0}}, pend_err_addr};

  assign err_valid  = {alloc_err_valid, xid_err_valid, pend_err_valid, rec_err_valid, idx_err_valid};
  assign err_double = {alloc_err_double, xid_err_double, pend_err_double, rec_err_double, idx_err_double};
  assign err_addr   = {alloc_err_addr, xid_err_addr, pend_addr, rec_addr, idx_err_addr};
  assign err_scrub  = {alloc_err_scrub, xid_err_scrub, pend_err_scrub, rec_err_scrub, idx_err_scrub};

  sur_ecc_merge #(
      .SOURCES(SOURCES),
      .TABLES ({SUR_TID_FREE, SUR_TID_EXECID, SUR_TID_ORDER, SUR_TID_ORDER, {2 * WAYS{SUR_TID_INDEX}}}),
      .REACH  ({REACH_FREE, REACH_EXECID, REACH_RECORD, REACH_RECORD, {2 * WAYS{REACH_INDEX}}}),
      .FIRST  (SOURCE_FREE)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .err_valid (err_valid),
      .err_scrub (err_scrub),
      .err_double(err_double),
      .err_addr  (err_addr),
      .scrub_hold(scrub_hold),
      .out_valid (wot_ecc_valid),
      .out_double(wot_ecc_double),
      .out_table (wot_ecc_table),
      .out_addr  (wot_ecc_addr),
      .stall     (stall),
      .lost      (lost)
  );

endmodule
