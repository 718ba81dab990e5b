// Wash store payload: each sub-table keeps its buy and sell halves in two tables
//
// The two halves of a word are read and written together, which keeps the write
// buffer's word within what the lint and the RAM tiling expect. A word is single
// when a half was corrected and neither failed. The place of a read travels
// with it, so the word leaves with the place it was read from.
//
// The scrub also treats the halves as one word, with one finding per word and
// a write-back of both halves or neither. The halves see the same reads, writes
// and write-backs, so their walks stay in step without a join, which keeps the
// join off the payload read address.
module sur_wsh_pay (
  clk,
  rst_n,
  rd_en,
  rd_addr,
  rd_valid,
  rd_place,
  rd_data,
  rd_single,
  rd_double,
  wr_en,
  wr_sub,
  wr_addr,
  wr_word,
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

  parameter WASH_SETS = 4096;

  localparam SET_W = $clog2(WASH_SETS);
  localparam WAYS = SUR_WASH_WAYS;
  localparam WORD_W = 2 * SUR_WASH_SLOTS * SUR_WS_W;
  localparam HALF_W = WORD_W / 2;
  localparam AW = SET_W + SUR_WASH_WAY_W;
  localparam TABLES = 4;

  input clk;
  input rst_n;
  input [1:0] rd_en;
  input [AW-1:0] rd_addr;
  output rd_valid;
  output [AW:0] rd_place;
  output [WORD_W-1:0] rd_data;
  output rd_single;
  output rd_double;
  input wr_en;
  input wr_sub;
  input [AW-1:0] wr_addr;
  input [WORD_W-1:0] wr_word;
  input scrub_en;
  input scrub_hold;
  output [TABLES-1:0] scrub_lap;
  output [1:0] scrub_err_valid;
  output [1:0] scrub_err_double;
  output [2*AW-1:0] scrub_err_addr;
  output stall_req;
  output init_done;

  wire [2*WORD_W-1:0] sub_data;
  wire [1:0] sub_single;
  wire [1:0] sub_double;
  reg [SUR_TBL_RD_LAT-1:0] place_valid;
  reg [SUR_TBL_RD_LAT*(AW+1)-1:0] place;
  wire [AW:0] last_place;
  wire [TABLES-1:0] half_single;
  wire [TABLES-1:0] half_double;
  wire [TABLES-1:0] table_stall;
  wire [TABLES-1:0] table_init_done;

  // scrub of each half, then of each word
  wire [TABLES-1:0] scrub_ready;
  wire [TABLES-1:0] part_single;
  wire [TABLES-1:0] part_double;
  wire [TABLES-1:0] result_single;
  wire [TABLES-1:0] result_double;
  wire [TABLES*AW-1:0] result_addr;
  wire [1:0] word_single;
  wire [1:0] word_double;

  genvar g;

  generate
    for (g = 0; g < TABLES; g = g + 1) begin : gen_pay
      localparam SUB = g / 2;
      localparam HALF = g % 2;
      localparam [0:0] SUB_CODE = SUB[0];

      /* verilator lint_off UNUSEDSIGNAL */
      wire                          unused_rd_valid;
      wire                          unused_scrub_valid;
      wire [8*((HALF_W+63)/64)-1:0] unused_scrub_syndrome;
      wire                          unused_err_valid;
      wire [                AW-1:0] unused_err_addr;
      wire                          unused_err_double;
      wire [            HALF_W-1:0] unused_walk_data;
      wire [8*((HALF_W+63)/64)-1:0] unused_err_syndrome;
      wire                          unused_err_scrub;
      /* verilator lint_on UNUSEDSIGNAL */

      sur_tbl #(
          .DEPTH        (WASH_SETS * WAYS),
          .DATA_W       (HALF_W),
          .BUF_DEPTH    (SUR_TBL_BUF),
          .LATE_WRITES  (SUR_TBL_LATE),
          .SCRUB_REPORTS(0)
      ) u_tbl (
          .clk              (clk),
          .rst_n            (rst_n),
          .rd_en            (rd_en[SUB]),
          .rd_addr          (rd_addr),
          .rd_valid         (unused_rd_valid),
          .rd_data          (sub_data[SUB*WORD_W+HALF*HALF_W+:HALF_W]),
          .rd_single        (half_single[g]),
          .rd_double        (half_double[g]),
          .wr_en            (wr_en & (wr_sub == SUB_CODE)),
          .wr_addr          (wr_addr),
          .wr_data          (wr_word[HALF*HALF_W+:HALF_W]),
          .scrub_en         (scrub_en),
          .scrub_hold       (scrub_hold),
          .scrub_lap        (scrub_lap[g]),
          .scrub_ready      (scrub_ready[g]),
          .scrub_join       (1'b1),
          .scrub_part_single(part_single[g]),
          .scrub_part_double(part_double[g]),
          .scrub_word_single(word_single[SUB]),
          .scrub_word_double(word_double[SUB]),
          .scrub_valid      (unused_scrub_valid),
          .scrub_result_addr(result_addr[g*AW+:AW]),
          .scrub_single     (result_single[g]),
          .scrub_double     (result_double[g]),
          .scrub_syndrome   (unused_scrub_syndrome),
          .walk_en          (1'b0),
          .walk_data        (unused_walk_data),
          .rewrite          (1'b0),
          .rewrite_data     ({HALF_W{1'b0}}),
          .err_valid        (unused_err_valid),
          .err_addr         (unused_err_addr),
          .err_double       (unused_err_double),
          .err_syndrome     (unused_err_syndrome),
          .err_scrub        (unused_err_scrub),
          .stall_req        (table_stall[g]),
          .init_done        (table_init_done[g])
      );
    end

    for (g = 0; g < 2; g = g + 1) begin : gen_word
      // scrub_ready is for the checker, which holds the halves to one walk
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] unused_ready = scrub_ready[2*g+:2];
      wire [AW-1:0] unused_result_addr = result_addr[(2*g+1)*AW+:AW];
      /* verilator lint_on UNUSEDSIGNAL */

      assign word_double[g]           = |part_double[2*g+:2];
      assign word_single[g]           = (|part_single[2*g+:2]) & ~word_double[g];

      assign scrub_err_valid[g]       = |(result_single[2*g+:2] | result_double[2*g+:2]);
      assign scrub_err_double[g]      = |result_double[2*g+:2];
      assign scrub_err_addr[g*AW+:AW] = result_addr[2*g*AW+:AW];
    end
  endgenerate

  assign sub_double = {half_double[3] | half_double[2], half_double[1] | half_double[0]};
  assign sub_single = {half_single[3] | half_single[2], half_single[1] | half_single[0]} & ~sub_double;

  // place of each read in flight
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid <= {SUR_TBL_RD_LAT{1'b0}};
      place       <= {SUR_TBL_RD_LAT * (AW + 1) {1'b0}};
    end else begin
      place_valid <= {place_valid[SUR_TBL_RD_LAT-2:0], |rd_en};
      place       <= {place[(SUR_TBL_RD_LAT-1)*(AW+1)-1:0], rd_en[1], rd_addr};
    end
  end

  assign last_place = place[(SUR_TBL_RD_LAT-1)*(AW+1)+:AW+1];
  assign rd_valid   = place_valid[SUR_TBL_RD_LAT-1];
  assign rd_place   = last_place;
  assign rd_data    = last_place[AW] ? sub_data[WORD_W+:WORD_W] : sub_data[0+:WORD_W];
  assign rd_single  = last_place[AW] ? sub_single[1] : sub_single[0];
  assign rd_double  = last_place[AW] ? sub_double[1] : sub_double[0];
  assign stall_req  = |table_stall;
  assign init_done  = &table_init_done;

endmodule
