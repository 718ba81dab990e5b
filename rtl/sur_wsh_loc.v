// WASH_LOC words: place of the wash slot of every live order, by handle
module sur_wsh_loc (
  clk,
  rst_n,
  rd_en,
  rd_addr,
  rd_data,
  rd_single,
  rd_double,
  wr_en,
  wr_addr,
  wr_data,
  scrub_en,
  scrub_hold,
  scrub_lap,
  scrub_err_valid,
  scrub_err_double,
  scrub_err_addr,
  stall_req,
  init_done
);

  `include "sur_defs.vh"

  parameter ORDERS = 32768;

  localparam AW = $clog2(ORDERS);
  localparam CHECK_W = 8 * ((SUR_WASH_LOC_W + 63) / 64);

  input clk;
  input rst_n;
  input rd_en;
  input [AW-1:0] rd_addr;
  output [SUR_WASH_LOC_W-1:0] rd_data;
  output rd_single;
  output rd_double;
  input wr_en;
  input [AW-1:0] wr_addr;
  input [SUR_WASH_LOC_W-1:0] wr_data;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output scrub_err_valid;
  output scrub_err_double;
  output [AW-1:0] scrub_err_addr;
  output stall_req;
  output init_done;

  wire               err_valid;
  wire               err_scrub;

  // operation findings are reported by the unit for the events that use the
  // word, so the report port serves the scrub
  /* verilator lint_off UNUSEDSIGNAL */
  wire               unused_rd_valid;
  wire               unused_scrub_valid;
  wire               unused_scrub_ready;
  wire [     AW-1:0] unused_scrub_addr;
  wire               unused_scrub_single;
  wire               unused_scrub_double;
  wire [CHECK_W-1:0] unused_scrub_syndrome;
  wire [CHECK_W-1:0] unused_err_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  sur_tbl #(
      .DEPTH      (ORDERS),
      .DATA_W     (SUR_WASH_LOC_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_tbl (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .rd_valid         (unused_rd_valid),
      .rd_data          (rd_data),
      .rd_single        (rd_single),
      .rd_double        (rd_double),
      .wr_en            (wr_en),
      .wr_addr          (wr_addr),
      .wr_data          (wr_data),
      .scrub_en         (scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (scrub_lap),
      .scrub_ready      (unused_scrub_ready),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .err_valid        (err_valid),
      .err_addr         (scrub_err_addr),
      .err_double       (scrub_err_double),
      .err_syndrome     (unused_err_syndrome),
      .err_scrub        (err_scrub),
      .stall_req        (stall_req),
      .init_done        (init_done)
  );

  assign scrub_err_valid = err_valid & err_scrub;

endmodule
