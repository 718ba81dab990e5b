// Wash store tags: two sub-tables of eight ways, each way a table of its own
//
// A write goes to the ways that wr_ways selects, one for a create or removal and
// every way of the set for a WASH clear of a set with a double-bit error. The
// eight ways of a sub-table make one tag word, so their scrub walks join: a way
// takes the next set only when every way of its sub-table can, and the walk
// gives one finding per set.
module sur_wsh_tags (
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
  scrub_err_valid,
  scrub_err_double,
  scrub_err_set,
  stall_req,
  init_done
);

  `include "sur_defs.vh"

  parameter WASH_SETS = 4096;
  parameter WORD_W = 27;

  localparam SET_W = $clog2(WASH_SETS);
  localparam WAYS = SUR_WASH_WAYS;
  localparam TABLES = 2 * WAYS;

  input clk;
  input rst_n;
  input rd_en;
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
  output [1:0] scrub_err_valid;
  output [1:0] scrub_err_double;
  output [2*SET_W-1:0] scrub_err_set;
  output stall_req;
  output init_done;

  wire [TABLES-1:0] table_stall;
  wire [TABLES-1:0] table_init_done;

  // scrub walk and result of each way
  wire [TABLES-1:0] scrub_ready;
  wire [TABLES-1:0] part_single;
  wire [TABLES-1:0] part_double;
  wire [TABLES-1:0] result_valid;
  wire [TABLES-1:0] result_single;
  wire [TABLES-1:0] result_double;
  wire [TABLES*SET_W-1:0] result_set;

  // the same per sub-table
  wire [1:0] join_walk;
  wire [1:0] word_single;
  wire [1:0] word_double;

  genvar g;
  generate
    for (g = 0; g < TABLES; g = g + 1) begin : gen_way
      localparam SUB = g / WAYS;
      localparam WAY = g % WAYS;
      localparam [0:0] SUB_CODE = SUB[0];

      wire [             SET_W-1:0] read_set;
      wire                          write_here;

      // The unit reports operation findings from the read flags, only for
      // the words an operation uses, and scrub findings from the results.
      /* verilator lint_off UNUSEDSIGNAL */
      wire                          unused_rd_valid;
      wire [8*((WORD_W+63)/64)-1:0] unused_scrub_syndrome;
      wire                          unused_err_valid;
      wire [             SET_W-1:0] unused_err_addr;
      wire                          unused_err_double;
      wire [            WORD_W-1:0] unused_walk_data;
      wire [8*((WORD_W+63)/64)-1:0] unused_err_syndrome;
      wire                          unused_err_scrub;
      /* verilator lint_on UNUSEDSIGNAL */

      assign read_set   = (SUB == 0) ? rd_set0 : rd_set1;
      assign write_here = wr_en & (wr_sub == SUB_CODE) & wr_ways[WAY];

      sur_tbl #(
          .DEPTH        (WASH_SETS),
          .DATA_W       (WORD_W),
          .BUF_DEPTH    (SUR_TBL_BUF),
          .LATE_WRITES  (SUR_TBL_LATE),
          .SCRUB_REPORTS(0)
      ) u_tbl (
          .clk              (clk),
          .rst_n            (rst_n),
          .rd_en            (rd_en),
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
          .scrub_ready      (scrub_ready[g]),
          .scrub_join       (join_walk[SUB]),
          .scrub_part_single(part_single[g]),
          .scrub_part_double(part_double[g]),
          .scrub_word_single(word_single[SUB]),
          .scrub_word_double(word_double[SUB]),
          .scrub_valid      (result_valid[g]),
          .scrub_result_addr(result_set[g*SET_W+:SET_W]),
          .scrub_single     (result_single[g]),
          .scrub_double     (result_double[g]),
          .scrub_syndrome   (unused_scrub_syndrome),
          .walk_en          (1'b0),
          .walk_data        (unused_walk_data),
          .rewrite          (1'b0),
          .rewrite_data     ({WORD_W{1'b0}}),
          .err_valid        (unused_err_valid),
          .err_addr         (unused_err_addr),
          .err_double       (unused_err_double),
          .err_syndrome     (unused_err_syndrome),
          .err_scrub        (unused_err_scrub),
          .stall_req        (table_stall[g]),
          .init_done        (table_init_done[g])
      );
    end

    // one walk and one finding per sub-table
    for (g = 0; g < 2; g = g + 1) begin : gen_word
      wire [WAYS-1:0] ways_double = part_double[g*WAYS+:WAYS];
      wire [WAYS-1:0] ways_single = part_single[g*WAYS+:WAYS];

      // The ways walk in step, so every result of a sub-table names the same
      // set in the same cycle.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WAYS-1:0] unused_result_valid = result_valid[g*WAYS+:WAYS];
      wire [(WAYS-1)*SET_W-1:0] unused_result_set = result_set[g*WAYS*SET_W+SET_W+:(WAYS-1)*SET_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign join_walk[g]                  = &scrub_ready[g*WAYS+:WAYS];
      assign word_double[g]                = |ways_double;
      assign word_single[g]                = (|ways_single) & ~(|ways_double);

      assign scrub_err_valid[g]            = |(result_single[g*WAYS+:WAYS] | result_double[g*WAYS+:WAYS]);
      assign scrub_err_double[g]           = |result_double[g*WAYS+:WAYS];
      assign scrub_err_set[g*SET_W+:SET_W] = result_set[g*WAYS*SET_W+:SET_W];
    end
  endgenerate

  assign stall_req = |table_stall;
  assign init_done = &table_init_done;

endmodule
