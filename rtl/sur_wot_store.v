// Order records and pending words, both addressed by handle
module sur_wot_store (
  clk,
  rst_n,
  rd_en,
  rd_addr,
  rec_rd_data,
  rec_rd_single,
  rec_rd_double,
  pend_rd_data,
  pend_rd_single,
  pend_rd_double,
  rec_wr_en,
  rec_wr_addr,
  rec_wr_data,
  pend_wr_en,
  pend_wr_addr,
  pend_wr_data,
  scrub_en,
  scrub_hold,
  rec_scrub_lap,
  pend_scrub_lap,
  rec_err_valid,
  rec_err_addr,
  rec_err_double,
  rec_err_scrub,
  pend_err_valid,
  pend_err_addr,
  pend_err_double,
  pend_err_scrub,
  rec_stall,
  rec_init_done,
  pend_stall,
  pend_init_done
);

  `include "sur_defs.vh"

  parameter ORDERS = 32768;
  parameter PEND_W = 17;

  localparam AW = $clog2(ORDERS);
  localparam REC_CHECK_W = 8 * ((SUR_ORD_W + 63) / 64);
  localparam PEND_CHECK_W = 8 * ((PEND_W + 63) / 64);

  input clk;
  input rst_n;
  input rd_en;
  input [AW-1:0] rd_addr;
  output [SUR_ORD_W-1:0] rec_rd_data;
  output rec_rd_single;
  output rec_rd_double;
  output [PEND_W-1:0] pend_rd_data;
  output pend_rd_single;
  output pend_rd_double;
  input rec_wr_en;
  input [AW-1:0] rec_wr_addr;
  input [SUR_ORD_W-1:0] rec_wr_data;
  input pend_wr_en;
  input [AW-1:0] pend_wr_addr;
  input [PEND_W-1:0] pend_wr_data;
  input scrub_en;
  input scrub_hold;
  output rec_scrub_lap;
  output pend_scrub_lap;
  output rec_err_valid;
  output [AW-1:0] rec_err_addr;
  output rec_err_double;
  output rec_err_scrub;
  output pend_err_valid;
  output [AW-1:0] pend_err_addr;
  output pend_err_double;
  output pend_err_scrub;
  output rec_stall;
  output rec_init_done;
  output pend_stall;
  output pend_init_done;

  // read status, scrub results and syndromes are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    rec_rd_valid;
  wire                    rec_scrub_valid;
  wire                    rec_scrub_ready;
  wire [          AW-1:0] rec_scrub_addr;
  wire                    rec_scrub_single;
  wire                    rec_scrub_double;
  wire [ REC_CHECK_W-1:0] rec_scrub_syndrome;
  wire [ REC_CHECK_W-1:0] rec_err_syndrome;
  wire                    pend_rd_valid;
  wire                    pend_scrub_valid;
  wire                    pend_scrub_ready;
  wire [          AW-1:0] pend_scrub_addr;
  wire                    pend_scrub_single;
  wire                    pend_scrub_double;
  wire [PEND_CHECK_W-1:0] pend_scrub_syndrome;
  wire [PEND_CHECK_W-1:0] pend_err_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  sur_tbl #(
      .DEPTH      (ORDERS),
      .DATA_W     (SUR_ORD_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_rec (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .rd_valid         (rec_rd_valid),
      .rd_data          (rec_rd_data),
      .rd_single        (rec_rd_single),
      .rd_double        (rec_rd_double),
      .wr_en            (rec_wr_en),
      .wr_addr          (rec_wr_addr),
      .wr_data          (rec_wr_data),
      .scrub_en         (scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (rec_scrub_lap),
      .scrub_ready      (rec_scrub_ready),
      .scrub_valid      (rec_scrub_valid),
      .scrub_result_addr(rec_scrub_addr),
      .scrub_single     (rec_scrub_single),
      .scrub_double     (rec_scrub_double),
      .scrub_syndrome   (rec_scrub_syndrome),
      .err_valid        (rec_err_valid),
      .err_addr         (rec_err_addr),
      .err_double       (rec_err_double),
      .err_syndrome     (rec_err_syndrome),
      .err_scrub        (rec_err_scrub),
      .stall_req        (rec_stall),
      .init_done        (rec_init_done)
  );

  sur_tbl #(
      .DEPTH      (ORDERS),
      .DATA_W     (PEND_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_pend (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .rd_valid         (pend_rd_valid),
      .rd_data          (pend_rd_data),
      .rd_single        (pend_rd_single),
      .rd_double        (pend_rd_double),
      .wr_en            (pend_wr_en),
      .wr_addr          (pend_wr_addr),
      .wr_data          (pend_wr_data),
      .scrub_en         (scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (pend_scrub_lap),
      .scrub_ready      (pend_scrub_ready),
      .scrub_valid      (pend_scrub_valid),
      .scrub_result_addr(pend_scrub_addr),
      .scrub_single     (pend_scrub_single),
      .scrub_double     (pend_scrub_double),
      .scrub_syndrome   (pend_scrub_syndrome),
      .err_valid        (pend_err_valid),
      .err_addr         (pend_err_addr),
      .err_double       (pend_err_double),
      .err_syndrome     (pend_err_syndrome),
      .err_scrub        (pend_err_scrub),
      .stall_req        (pend_stall),
      .init_done        (pend_init_done)
  );

endmodule
