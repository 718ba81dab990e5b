// Pins of sur_tbl, read as a black box so both sides of the miter share its outputs
module table_pins (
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

endmodule
