// ECC report queue of sur_exp
//
// Every table of the unit can report an error in the same cycle, and the unit
// has one report port. Each table gets a queue of its own and the queues are
// drained round robin, one report a cycle. While any queue holds MARK or more
// reports we ask the arbiter to stop launching, which leaves room for the reads
// still in flight, so no report is ever dropped.
module sur_exp_ecc (
  clk,
  rst_n,
  source_valid,
  source_double,
  source_table,
  source_addr,
  report_valid,
  report_double,
  report_table,
  report_addr,
  stall_req
);

  parameter SOURCES = 3;
  parameter DEPTH = 16;
  parameter LATE = 11;

  `include "sur_defs.vh"

  localparam ADDR_W = 16;
  localparam ENTRY_W = 1 + SUR_TID_W + ADDR_W;
  localparam CW = $clog2(DEPTH + 1);
  localparam MARK = DEPTH - LATE - 1;
  localparam [CW-1:0] MARK_COUNT = MARK;

  input clk;
  input rst_n;
  input [SOURCES-1:0] source_valid;
  input [SOURCES-1:0] source_double;
  input [SOURCES*SUR_TID_W-1:0] source_table;
  input [SOURCES*ADDR_W-1:0] source_addr;
  output report_valid;
  output report_double;
  output [SUR_TID_W-1:0] report_table;
  output [ADDR_W-1:0] report_addr;
  output stall_req;

  integer k;
  genvar g;

  wire [        SOURCES-1:0] empty;
  wire [        SOURCES-1:0] high;
  wire [SOURCES*ENTRY_W-1:0] head;
  wire [        SOURCES-1:0] after_last;
  reg  [        SOURCES-1:0] grant;
  reg  [        ENTRY_W-1:0] granted;
  reg  [        SOURCES-1:0] last_q;
  reg                        report_valid_q;
  reg  [        ENTRY_W-1:0] report_q;

  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : gen_queue
      wire [CW-1:0] count;
      wire          full;

      sur_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (source_valid[g]),
          .push_data({source_double[g], source_table[g*SUR_TID_W+:SUR_TID_W], source_addr[g*ADDR_W+:ADDR_W]}),
          .pop      (grant[g]),
          .pop_data (head[g*ENTRY_W+:ENTRY_W]),
          .empty    (empty[g]),
          .full     (full),
          .count    (count)
      );

      assign high[g] = (count >= MARK_COUNT) | full;
    end
  endgenerate

  // round robin: the queues after the last one served, then from the first
  assign after_last = ~(last_q | (last_q - 1'b1));

  always @* begin
    grant = {SOURCES{1'b0}};
    for (k = 0; k < SOURCES; k = k + 1) begin
      if (grant == {SOURCES{1'b0}} && after_last[k] && !empty[k]) grant[k] = 1'b1;
    end
    for (k = 0; k < SOURCES; k = k + 1) begin
      if (grant == {SOURCES{1'b0}} && !empty[k]) grant[k] = 1'b1;
    end
    granted = {ENTRY_W{1'b0}};
    for (k = 0; k < SOURCES; k = k + 1) begin
      if (grant[k]) granted = granted | head[k*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q         <= {1'b1, {(SOURCES - 1) {1'b0}}};
      report_valid_q <= 1'b0;
      report_q       <= {ENTRY_W{1'b0}};
    end else begin
      if (grant != {SOURCES{1'b0}}) last_q <= grant;
      report_valid_q <= |grant;
      report_q       <= granted;
    end
  end

  assign report_valid  = report_valid_q;
  assign report_double = report_q[ENTRY_W-1];
  assign report_table  = report_q[ADDR_W+:SUR_TID_W];
  assign report_addr   = report_q[ADDR_W-1:0];
  assign stall_req     = |high;

endmodule
