// Black box of a report queue's pins for the mutant proofs
module report_pins (
  clk,
  rst_n,
  push,
  push_data,
  scrub_push,
  scrub_data,
  scrub_hold,
  out_valid,
  out_data,
  stall,
  lost
);

  parameter SOURCES = 4;
  parameter SCRUBS = 1;
  parameter ENTRY_W = 21;

  input clk;
  input rst_n;
  input [SOURCES-1:0] push;
  input [SOURCES*ENTRY_W-1:0] push_data;
  input [SCRUBS-1:0] scrub_push;
  input [SCRUBS*ENTRY_W-1:0] scrub_data;
  output scrub_hold;
  output out_valid;
  output [ENTRY_W-1:0] out_data;
  output stall;
  output lost;

endmodule
