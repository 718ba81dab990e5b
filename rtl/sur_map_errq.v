// ECC report queue of sur_map: several pushes per cycle, one report out per cycle
//
// The account, limit, group and lock reads can all find an error in the same
// cycle, and the report port takes one per cycle. Reports wait here in arrival
// order (lower source index first within a cycle) and none is ever dropped:
// stall asks the arbiter to stop launching while the queue is filling up.
module sur_map_errq (
  clk,
  rst_n,
  push,
  push_data,
  out_valid,
  out_data,
  stall
);

  parameter SOURCES = 4;
  parameter ENTRY_W = 21;
  parameter DEPTH = 32;
  parameter STALL_LEVEL = 4;

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam SOURCE_COUNT_W = $clog2(SOURCES + 1);
  localparam [COUNT_W-1:0] STALL_COUNT = STALL_LEVEL[COUNT_W-1:0];

  input clk;
  input rst_n;
  input [SOURCES-1:0] push;
  input [SOURCES*ENTRY_W-1:0] push_data;
  output out_valid;
  output [ENTRY_W-1:0] out_data;
  output stall;

  reg [ENTRY_W-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [COUNT_W-1:0] count;
  reg out_valid_q;
  reg [ENTRY_W-1:0] out_data_q;
  reg stall_q;

  wire pop;
  wire [SOURCE_COUNT_W-1:0] pushes;
  wire [COUNT_W-1:0] count_next;

  function [SOURCE_COUNT_W-1:0] ones_below;
    input [SOURCES-1:0] flags;
    input integer limit;
    integer index;
    begin
      ones_below = {SOURCE_COUNT_W{1'b0}};
      for (index = 0; index < limit; index = index + 1)
      ones_below = ones_below + {{(SOURCE_COUNT_W - 1) {1'b0}}, flags[index]};
    end
  endfunction

  assign pop        = (count != {COUNT_W{1'b0}});
  assign pushes     = ones_below(push, SOURCES);
  assign count_next = count + {{(COUNT_W - SOURCE_COUNT_W) {1'b0}}, pushes} - {{(COUNT_W - 1) {1'b0}}, pop};

  // storage
  integer source;

  always @(posedge clk) begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (push[source])
        entries[write_ptr+{{(PTR_W-SOURCE_COUNT_W) {1'b0}}, ones_below(
            push, source
        )}] <= push_data[source*ENTRY_W+:ENTRY_W];
    end
  end

  // pointers and output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= {PTR_W{1'b0}};
      read_ptr    <= {PTR_W{1'b0}};
      count       <= {COUNT_W{1'b0}};
      out_valid_q <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      write_ptr   <= write_ptr + {{(PTR_W - SOURCE_COUNT_W) {1'b0}}, pushes};
      read_ptr    <= read_ptr + {{(PTR_W - 1) {1'b0}}, pop};
      count       <= count_next;
      out_valid_q <= pop;
      stall_q     <= (count_next >= STALL_COUNT);
    end
  end

  always @(posedge clk) begin
    out_data_q <= entries[read_ptr];
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign stall     = stall_q;

endmodule
