// ECC report queue of the wash matcher: up to four findings in, one report out a cycle
//
// One operation can find errors in both tag sets, its payload word and its
// WASH_LOC word in the same cycle. The findings are packed into a flop queue in
// source order and leave one a cycle. The stall request rises well before the
// queue can fill, which stops new operations while those in flight drain, so no
// report is ever dropped in practice. A push that finds the queue full is lost.
module sur_wsh_errq (
  clk,
  rst_n,
  src_valid,
  src_double,
  src_table,
  src_addr,
  stall_req,
  ecc_valid,
  ecc_double,
  ecc_table,
  ecc_addr
);

  `include "sur_defs.vh"

  parameter SOURCES = 4;
  parameter DEPTH = 32;
  parameter STALL_LEVEL = 4;

  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam ENTRY_W = 1 + SUR_TID_W + 16;

  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] STALL_WORD = STALL_LEVEL;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];
  localparam [COUNT_W-1:0] STALL_COUNT = STALL_WORD[COUNT_W-1:0];

  input clk;
  input rst_n;
  input [SOURCES-1:0] src_valid;
  input [SOURCES-1:0] src_double;
  input [SOURCES*SUR_TID_W-1:0] src_table;
  input [SOURCES*16-1:0] src_addr;
  output stall_req;
  output ecc_valid;
  output ecc_double;
  output [SUR_TID_W-1:0] ecc_table;
  output [15:0] ecc_addr;

  reg     [        ENTRY_W-1:0] entry           [0:DEPTH-1];
  reg     [          PTR_W-1:0] head;
  reg     [          PTR_W-1:0] tail;
  reg     [        COUNT_W-1:0] count;
  reg     [        COUNT_W-1:0] pushed;
  reg     [SOURCES*COUNT_W-1:0] offset;
  reg     [        SOURCES-1:0] accept;
  reg                           stall_q;
  reg                           ecc_valid_q;
  reg     [        ENTRY_W-1:0] ecc_entry_q;
  wire                          pop;
  wire    [        COUNT_W-1:0] count_after_pop;

  integer                       s;

  assign pop             = (count != {COUNT_W{1'b0}});
  assign count_after_pop = count - {{(COUNT_W - 1) {1'b0}}, pop};

  // place of each finding behind the ones of lower source number
  always @* begin
    pushed = {COUNT_W{1'b0}};
    accept = {SOURCES{1'b0}};
    offset = {SOURCES * COUNT_W{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      offset[s*COUNT_W+:COUNT_W] = pushed;
      if (src_valid[s] && (count_after_pop + pushed < FULL_COUNT)) begin
        accept[s] = 1'b1;
        pushed    = pushed + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head    <= {PTR_W{1'b0}};
      tail    <= {PTR_W{1'b0}};
      count   <= {COUNT_W{1'b0}};
      stall_q <= 1'b0;
    end else begin
      head    <= head + {{(PTR_W - 1) {1'b0}}, pop};
      tail    <= tail + pushed[PTR_W-1:0];
      count   <= count_after_pop + pushed;
      stall_q <= (count_after_pop + pushed) >= STALL_COUNT;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SOURCES; s = s + 1) begin
      if (accept[s]) begin
        entry[tail+offset[s*COUNT_W+:PTR_W]] <= {src_double[s], src_table[s*SUR_TID_W+:SUR_TID_W], src_addr[s*16+:16]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q <= 1'b0;
      ecc_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      ecc_valid_q <= pop;
      ecc_entry_q <= pop ? entry[head] : {ENTRY_W{1'b0}};
    end
  end

  assign stall_req  = stall_q;
  assign ecc_valid  = ecc_valid_q;
  assign ecc_double = ecc_entry_q[ENTRY_W-1];
  assign ecc_table  = ecc_entry_q[16+:SUR_TID_W];
  assign ecc_addr   = ecc_entry_q[15:0];

endmodule
