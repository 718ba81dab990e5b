// Stand-in for sur_tbl in the mutant proofs that shows write data only with its enable
module sur_tbl (
  clk,
  rst_n,
  rd_en,
  rd_addr,
  rd_valid,
  rd_data,
  rd_single,
  rd_double,
  wr_en,
  wr_addr,
  wr_data,
  scrub_en,
  scrub_hold,
  scrub_lap,
  scrub_ready,
  scrub_join,
  scrub_part_single,
  scrub_part_double,
  scrub_word_single,
  scrub_word_double,
  scrub_valid,
  scrub_result_addr,
  scrub_single,
  scrub_double,
  scrub_syndrome,
  walk_en,
  walk_data,
  rewrite,
  rewrite_data,
  err_valid,
  err_addr,
  err_double,
  err_syndrome,
  err_scrub,
  stall_req,
  init_done
);

  parameter DEPTH = 16384;
  parameter DATA_W = 128;
  parameter BUF_DEPTH = 32;
  parameter LATE_WRITES = 14;
  parameter SCRUB_REPORTS = 1;
  parameter SCRUB_ALONE = 0;

  localparam AW = $clog2(DEPTH);
  localparam LANES = (DATA_W + 63) / 64;

  input clk;
  input rst_n;
  input rd_en;
  input [AW-1:0] rd_addr;
  output rd_valid;
  output [DATA_W-1:0] rd_data;
  output rd_single;
  output rd_double;
  input wr_en;
  input [AW-1:0] wr_addr;
  input [DATA_W-1:0] wr_data;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output scrub_ready;
  input scrub_join;
  output scrub_part_single;
  output scrub_part_double;
  input scrub_word_single;
  input scrub_word_double;
  output scrub_valid;
  output [AW-1:0] scrub_result_addr;
  output scrub_single;
  output scrub_double;
  output [8*LANES-1:0] scrub_syndrome;
  input walk_en;
  output [DATA_W-1:0] walk_data;
  input rewrite;
  input [DATA_W-1:0] rewrite_data;
  output err_valid;
  output [AW-1:0] err_addr;
  output err_double;
  output [8*LANES-1:0] err_syndrome;
  output err_scrub;
  output stall_req;
  output init_done;

  // A table alone takes its own part flags and leaves the other walk ports
  // open, so both sides of the miter must see the same constants there.
  wire join_seen = SCRUB_ALONE ? 1'b1 : scrub_join;
  wire word_single_seen = SCRUB_ALONE ? scrub_part_single : scrub_word_single;
  wire word_double_seen = SCRUB_ALONE ? scrub_part_double : scrub_word_double;
  wire walk_seen = SCRUB_ALONE ? 1'b0 : walk_en;
  wire rewrite_go = SCRUB_ALONE ? 1'b0 : rewrite;

  // The table drops its write data when no write is made, so we pass it on
  // as zero then and a stale data register does not show as a difference.
  wire [DATA_W-1:0] write_seen = wr_en ? wr_data : {DATA_W{1'b0}};
  wire [DATA_W-1:0] rewrite_seen = rewrite_go ? rewrite_data : {DATA_W{1'b0}};

  table_pins #(
    .DEPTH(DEPTH),
    .DATA_W(DATA_W)
  ) u_pins (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .rd_valid(rd_valid),
    .rd_data(rd_data),
    .rd_single(rd_single),
    .rd_double(rd_double),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_data(write_seen),
    .scrub_en(scrub_en),
    .scrub_hold(scrub_hold),
    .scrub_lap(scrub_lap),
    .scrub_ready(scrub_ready),
    .scrub_join(join_seen),
    .scrub_part_single(scrub_part_single),
    .scrub_part_double(scrub_part_double),
    .scrub_word_single(word_single_seen),
    .scrub_word_double(word_double_seen),
    .scrub_valid(scrub_valid),
    .scrub_result_addr(scrub_result_addr),
    .scrub_single(scrub_single),
    .scrub_double(scrub_double),
    .scrub_syndrome(scrub_syndrome),
    .walk_en(walk_seen),
    .walk_data(walk_data),
    .rewrite(rewrite_go),
    .rewrite_data(rewrite_seen),
    .err_valid(err_valid),
    .err_addr(err_addr),
    .err_double(err_double),
    .err_syndrome(err_syndrome),
    .err_scrub(err_scrub),
    .stall_req(stall_req),
    .init_done(init_done)
  );

endmodule
