// Working-order index: two sub-tables of four ways, each way a table of its own.
// A write names its ways by a mask, so a clear can rewrite several ways at once.
module sur_wot_index (
  clk,
  rst_n,
  rd_en,
  rd_set0,
  rd_set1,
  rd_word,
  rd_single,
  rd_double,
  wr_en,
  wr_sub,
  wr_ways,
  wr_set,
  wr_word,
  scrub_en,
  scrub_hold,
  scrub_lap,
  err_valid,
  err_double,
  err_addr,
  err_scrub,
  stall_req,
  init_done
);

  `include "sur_defs.vh"

  parameter INDEX_SETS = 8192;
  parameter WORD_W = 84;

  localparam SET_W = $clog2(INDEX_SETS);
  localparam WAYS = SUR_INDEX_WAYS;
  localparam TABLES = 2 * WAYS;
  localparam ADDR_SET_W = 13;

  input clk;
  input rst_n;
  input [1:0] rd_en;
  input [SET_W-1:0] rd_set0;
  input [SET_W-1:0] rd_set1;
  output [TABLES*WORD_W-1:0] rd_word;
  output [TABLES-1:0] rd_single;
  output [TABLES-1:0] rd_double;
  input wr_en;
  input wr_sub;
  input [WAYS-1:0] wr_ways;
  input [SET_W-1:0] wr_set;
  input [WORD_W-1:0] wr_word;
  input scrub_en;
  input scrub_hold;
  output [TABLES-1:0] scrub_lap;
  output [TABLES-1:0] err_valid;
  output [TABLES-1:0] err_double;
  output [TABLES*16-1:0] err_addr;
  output [TABLES-1:0] err_scrub;
  output stall_req;
  output init_done;

  wire [TABLES-1:0] table_stall;
  wire [TABLES-1:0] table_init_done;

  genvar g;
  generate
    for (g = 0; g < TABLES; g = g + 1) begin : gen_way
      localparam SUB = g / WAYS;
      localparam WAY = g % WAYS;
      localparam [0:0] SUB_CODE = SUB[0];

      wire [             SET_W-1:0] read_set;
      wire                          write_here;
      wire [             SET_W-1:0] error_set;

      // read status, scrub results and syndromes are not used by the index
      /* verilator lint_off UNUSEDSIGNAL */
      wire                          unused_rd_valid;
      wire                          unused_scrub_valid;
      wire                          unused_scrub_ready;
      wire [             SET_W-1:0] unused_scrub_addr;
      wire                          unused_scrub_single;
      wire                          unused_scrub_double;
      wire [8*((WORD_W+63)/64)-1:0] unused_scrub_syndrome;
      wire [8*((WORD_W+63)/64)-1:0] unused_err_syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      assign read_set   = (SUB == 0) ? rd_set0 : rd_set1;
      assign write_here = wr_en & (wr_sub == SUB_CODE) & wr_ways[WAY];

      sur_tbl #(
          .DEPTH      (INDEX_SETS),
          .DATA_W     (WORD_W),
          .BUF_DEPTH  (SUR_TBL_BUF),
          .LATE_WRITES(SUR_TBL_LATE),
          .SCRUB_ALONE(1)
      ) u_tbl (
          .clk              (clk),
          .rst_n            (rst_n),
          .rd_en            (rd_en[SUB]),
          .rd_addr          (read_set),
          .rd_valid         (unused_rd_valid),
          .rd_data          (rd_word[g*WORD_W+:WORD_W]),
          .rd_single        (rd_single[g]),
          .rd_double        (rd_double[g]),
          .wr_en            (write_here),
          .wr_addr          (wr_set),
          .wr_data          (wr_word),
          .scrub_en         (scrub_en),
          .scrub_hold       (scrub_hold),
          .scrub_lap        (scrub_lap[g]),
          .scrub_ready      (unused_scrub_ready),
          .scrub_valid      (unused_scrub_valid),
          .scrub_result_addr(unused_scrub_addr),
          .scrub_single     (unused_scrub_single),
          .scrub_double     (unused_scrub_double),
          .scrub_syndrome   (unused_scrub_syndrome),
          .err_valid        (err_valid[g]),
          .err_addr         (error_set),
          .err_double       (err_double[g]),
          .err_syndrome     (unused_err_syndrome),
          .err_scrub        (err_scrub[g]),
          .stall_req        (table_stall[g]),
          .init_done        (table_init_done[g])
      );

      // reported address: sub-table in bit 15, set from bit 0
      if (SET_W < ADDR_SET_W) begin : gen_pad
        assign err_addr[g*16+:16] = {SUB_CODE, 2'b00, {(ADDR_SET_W - SET_W) {1'b0}}, error_set};
      end else begin : gen_full
        assign err_addr[g*16+:16] = {SUB_CODE, 2'b00, error_set};
      end
    end
  endgenerate

  assign stall_req = |table_stall;
  assign init_done = &table_init_done;

endmodule
