// ECC report queue of a unit: every finding of a cycle in, one report out per cycle
//
// Each unit collects the findings of its words here, operation findings on
// push and scrub findings on scrub_push, all of one cycle at once, in source
// order (operation sources first, lower index first). One report leaves per
// cycle, in arrival order. Operation findings are never refused: stall asks
// the launch arbiter to stop once the queue holds STALL_LEVEL of them, so that
// the operations already launched still find room. Scrub findings never count
// towards that mark. scrub_hold rises from a register once SCRUB_LEVEL of them
// wait, and the tables then keep their scrub findings back and take no new
// scrub reads, so the scrub never raises the stall. DEPTH is a power of two and
// holds STALL_LEVEL plus every operation finding that can still arrive once the
// stall shows, and SCRUB_LEVEL plus the scrub findings of the two cycles that
// the hold takes to act; lost pulses for findings that found no room, which the
// checkers flag.
module sur_ecc_q (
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

  `include "sur_defs.vh"

  parameter SOURCES = 4;
  parameter SCRUBS = 1;
  parameter DEPTH = 32;
  parameter STALL_LEVEL = 4;
  parameter SCRUB_LEVEL = 2;

  localparam INPUTS = SOURCES + SCRUBS;
  localparam ENTRY_W = SUR_ER_W + 1;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1) + 1;
  localparam PUSH_W = $clog2(INPUTS + 1);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] STALL_WORD = STALL_LEVEL;
  localparam [31:0] SCRUB_WORD = SCRUB_LEVEL;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] STALL_COUNT = STALL_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] SCRUB_COUNT = SCRUB_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;

  input clk;
  input rst_n;
  input [SOURCES-1:0] push;
  input [SOURCES*SUR_ER_W-1:0] push_data;
  input [SCRUBS-1:0] scrub_push;
  input [SCRUBS*SUR_ER_W-1:0] scrub_data;
  output scrub_hold;
  output out_valid;
  output [SUR_ER_W-1:0] out_data;
  output stall;
  output lost;

  // An entry is a report and a flag that says it came from the scrub.
  reg [ENTRY_W-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [COUNT_W-1:0] op_count;
  reg [COUNT_W-1:0] scrub_count;
  reg out_valid_q;
  reg [SUR_ER_W-1:0] out_data_q;
  reg stall_q;
  reg hold_q;
  reg lost_q;

  wire [INPUTS-1:0] all_push;
  wire [INPUTS-1:0] accept;
  wire [COUNT_W-1:0] free;
  wire [INPUTS*ENTRY_W-1:0] all_data;
  wire [ENTRY_W-1:0] head;
  wire pop;
  wire pop_op;
  wire pop_scrub;
  wire [COUNT_W-1:0] op_pushes;
  wire [COUNT_W-1:0] scrub_pushes;
  wire [COUNT_W-1:0] op_next;
  wire [COUNT_W-1:0] scrub_next;

  function [PUSH_W-1:0] ones_below;
    input [INPUTS-1:0] flags;
    input integer limit;
    integer index;
    begin
      ones_below = {PUSH_W{1'b0}};
      for (index = 0; index < limit; index = index + 1) ones_below = ones_below + {{(PUSH_W - 1) {1'b0}}, flags[index]};
    end
  endfunction

  function [PTR_W-1:0] slot_of;
    input [INPUTS-1:0] flags;
    input integer limit;
    begin
      slot_of = {{(PTR_W - PUSH_W) {1'b0}}, ones_below(flags, limit)};
    end
  endfunction

  // the scrub entries of every source with its flag set
  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : gen_op
      assign all_data[g*ENTRY_W+:ENTRY_W] = {1'b0, push_data[g*SUR_ER_W+:SUR_ER_W]};
    end
    for (g = 0; g < SCRUBS; g = g + 1) begin : gen_scrub
      assign all_data[(SOURCES+g)*ENTRY_W+:ENTRY_W] = {1'b1, scrub_data[g*SUR_ER_W+:SUR_ER_W]};
    end
  endgenerate

  assign all_push  = {scrub_push, push};
  assign head      = entries[read_ptr];
  assign pop       = (op_count != {COUNT_W{1'b0}}) || (scrub_count != {COUNT_W{1'b0}});
  assign pop_op    = pop & ~head[SUR_ER_W];
  assign pop_scrub = pop & head[SUR_ER_W];
  assign free      = DEPTH_COUNT - op_count - scrub_count + (pop ? COUNT_ONE : {COUNT_W{1'b0}});

  // The findings of a cycle take the free entries in source order, and only
  // those beyond the last free entry are lost.
  generate
    for (g = 0; g < INPUTS; g = g + 1) begin : gen_accept
      assign accept[g] = all_push[g] & ({{(COUNT_W - PUSH_W) {1'b0}}, ones_below(all_push, g)} < free);
    end
  endgenerate

  assign op_pushes    = {{(COUNT_W - PUSH_W) {1'b0}}, ones_below({{SCRUBS{1'b0}}, accept[SOURCES-1:0]}, INPUTS)};
  assign scrub_pushes = {{(COUNT_W - PUSH_W) {1'b0}}, ones_below({accept[INPUTS-1:SOURCES], {SOURCES{1'b0}}}, INPUTS)};
  assign op_next      = op_count + op_pushes - (pop_op ? COUNT_ONE : {COUNT_W{1'b0}});
  assign scrub_next   = scrub_count + scrub_pushes - (pop_scrub ? COUNT_ONE : {COUNT_W{1'b0}});

  // storage
  integer source;

  always @(posedge clk) begin
    for (source = 0; source < INPUTS; source = source + 1) begin
      if (accept[source]) entries[write_ptr+slot_of(all_push, source)] <= all_data[source*ENTRY_W+:ENTRY_W];
    end
  end

  // pointers, counts and output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr   <= {PTR_W{1'b0}};
      read_ptr    <= {PTR_W{1'b0}};
      op_count    <= {COUNT_W{1'b0}};
      scrub_count <= {COUNT_W{1'b0}};
      out_valid_q <= 1'b0;
      stall_q     <= 1'b0;
      hold_q      <= 1'b0;
      lost_q      <= 1'b0;
    end else begin
      write_ptr   <= write_ptr + slot_of(accept, INPUTS);
      op_count    <= op_next;
      scrub_count <= scrub_next;
      read_ptr    <= read_ptr + {{(PTR_W - 1) {1'b0}}, pop};
      out_valid_q <= pop;
      stall_q     <= (op_next >= STALL_COUNT);
      hold_q      <= (scrub_next >= SCRUB_COUNT);
      lost_q      <= |(all_push & ~accept);
    end
  end

  always @(posedge clk) begin
    out_data_q <= head[SUR_ER_W-1:0];
  end

  assign scrub_hold = hold_q;
  assign out_valid  = out_valid_q;
  assign out_data   = out_data_q;
  assign stall      = stall_q;
  assign lost       = lost_q;

endmodule
