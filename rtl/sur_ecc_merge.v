// ECC reports of a unit: one FIFO per source, one report out per cycle
//
// Every source (a table's error port) pushes into a FIFO of its own, so no
// queue has more than one write port. One report leaves per cycle, taken
// round robin from the FIFOs that hold one, except that the source named by
// FIRST is always taken first when it holds one. A source asks for the stall
// once its FIFO holds STALL_LEVEL operation findings and raises scrub_hold
// once it holds SCRUB_LEVEL scrub findings, and its depth covers both marks
// plus everything that can still arrive after them (see REACH).
module sur_ecc_merge (
  clk,
  rst_n,
  err_valid,
  err_scrub,
  err_double,
  err_addr,
  scrub_hold,
  out_valid,
  out_double,
  out_table,
  out_addr,
  stall,
  lost
);

  `include "sur_defs.vh"

  parameter SOURCES = 4;
  // table id of each source, source 0 in the low bits
  parameter [SOURCES*SUR_TID_W-1:0] TABLES = {SOURCES{SUR_TID_INDEX}};
  // cycles from the launch of an operation to its last finding on each source
  parameter [SOURCES*8-1:0] REACH = {SOURCES{8'd3}};
  // source served ahead of the round robin, none when SOURCES
  parameter FIRST = SOURCES;
  parameter STALL_LEVEL = 1;
  parameter SCRUB_LEVEL = 1;
  // cycles from the stall register to the last launch it cannot stop
  parameter LAUNCH_LAG = 2;

  // A table shows a scrub finding in the cycle after one with scrub_hold low,
  // so one more can arrive in the cycle in which the hold first shows.
  localparam SCRUB_LATE = 1;
  localparam ENTRY_W = 2 + 16;
  localparam E_ADDR = 0;
  localparam E_DOUBLE = 16;
  localparam E_SCRUB = 17;
  localparam [SOURCES-1:0] SOURCE_ONE = 1;
  localparam [SOURCES-1:0] FIRST_MASK = SOURCE_ONE << FIRST;

  input clk;
  input rst_n;
  input [SOURCES-1:0] err_valid;
  input [SOURCES-1:0] err_scrub;
  input [SOURCES-1:0] err_double;
  input [SOURCES*16-1:0] err_addr;
  output scrub_hold;
  output out_valid;
  output out_double;
  output [SUR_TID_W-1:0] out_table;
  output [15:0] out_addr;
  output stall;
  output lost;

  wire [        SOURCES-1:0] ready;
  wire [        SOURCES-1:0] full;
  wire [        SOURCES-1:0] grant;
  wire [        SOURCES-1:0] source_stall;
  wire [        SOURCES-1:0] source_hold;
  wire [SOURCES*ENTRY_W-1:0] heads;
  wire [        SOURCES-1:0] masked;
  wire [        SOURCES-1:0] pool;
  wire [        SOURCES-1:0] rotated;

  reg  [        SOURCES-1:0] after_q;
  reg                        out_valid_q;
  reg                        out_double_q;
  reg  [      SUR_TID_W-1:0] out_table_q;
  reg  [               15:0] out_addr_q;
  reg                        stall_q;
  reg                        hold_q;
  reg                        lost_q;

  genvar g;

  // one FIFO per source
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : gen_source
      localparam DEPTH = STALL_LEVEL + LAUNCH_LAG + 1 + REACH[g*8+:8] + SCRUB_LEVEL + SCRUB_LATE;
      localparam CW = $clog2(DEPTH + 1);
      localparam [31:0] STALL_WORD = STALL_LEVEL;
      localparam [31:0] SCRUB_WORD = SCRUB_LEVEL;
      localparam [CW-1:0] STALL_COUNT = STALL_WORD[CW-1:0];
      localparam [CW-1:0] SCRUB_COUNT = SCRUB_WORD[CW-1:0];

      wire               push;
      wire [ENTRY_W-1:0] entry;
      wire               empty;
      wire [     CW-1:0] count;
      wire [     CW-1:0] op_count;
      wire               push_op;
      wire               push_scrub;
      wire               pop_scrub;
      reg  [     CW-1:0] scrub_count;

      assign push              = err_valid[g] & ~full[g];
      assign entry[E_ADDR+:16] = err_addr[g*16+:16];
      assign entry[E_DOUBLE]   = err_double[g];
      assign entry[E_SCRUB]    = err_scrub[g];

      sur_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (push),
          .push_data(entry),
          .pop      (grant[g]),
          .pop_data (heads[g*ENTRY_W+:ENTRY_W]),
          .empty    (empty),
          .full     (full[g]),
          .count    (count)
      );

      assign ready[g]   = ~empty;
      assign push_op    = push & ~err_scrub[g];
      assign push_scrub = push & err_scrub[g];
      assign pop_scrub  = grant[g] & heads[g*ENTRY_W+E_SCRUB];
      assign op_count   = count - scrub_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) scrub_count <= {CW{1'b0}};
        else if (push_scrub != pop_scrub) scrub_count <= push_scrub ? scrub_count + 1'b1 : scrub_count - 1'b1;
      end

      // The marks leave the pop of this cycle out, which keeps the arbiter
      // off the stall path and can only hold a cycle longer.
      assign source_stall[g] = ((op_count + {{(CW - 1) {1'b0}}, push_op}) >= STALL_COUNT);
      assign source_hold[g]  = ((scrub_count + {{(CW - 1) {1'b0}}, push_scrub}) >= SCRUB_COUNT);
    end
  endgenerate

  // round robin from the source after the last one served
  assign masked  = ready & after_q;
  assign pool    = (|masked) ? masked : ready;
  assign rotated = pool & (~pool + SOURCE_ONE);
  assign grant   = (|(ready & FIRST_MASK)) ? FIRST_MASK : rotated;

  // output mux
  reg                     pick_double;
  reg     [SUR_TID_W-1:0] pick_table;
  reg     [         15:0] pick_addr;
  integer                 source;

  always @* begin
    pick_double = 1'b0;
    pick_table  = {SUR_TID_W{1'b0}};
    pick_addr   = 16'd0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      pick_double = pick_double | (grant[source] & heads[source*ENTRY_W+E_DOUBLE]);
      pick_table  = pick_table | ({SUR_TID_W{grant[source]}} & TABLES[source*SUR_TID_W+:SUR_TID_W]);
      pick_addr   = pick_addr | ({16{grant[source]}} & heads[source*ENTRY_W+E_ADDR+:16]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_q     <= {SOURCES{1'b1}};
      out_valid_q <= 1'b0;
      stall_q     <= 1'b0;
      hold_q      <= 1'b0;
      lost_q      <= 1'b0;
    end else begin
      if (|rotated & ~(|(ready & FIRST_MASK))) after_q <= ~(rotated | (rotated - SOURCE_ONE));
      out_valid_q <= |ready;
      stall_q     <= |source_stall;
      hold_q      <= |source_hold;
      lost_q      <= |(err_valid & full);
    end
  end

  always @(posedge clk) begin
    out_double_q <= pick_double;
    out_table_q  <= pick_table;
    out_addr_q   <= pick_addr;
  end

  assign scrub_hold = hold_q;
  assign out_valid  = out_valid_q;
  assign out_double = out_double_q;
  assign out_table  = out_table_q;
  assign out_addr   = out_addr_q;
  assign stall      = stall_q;
  assign lost       = lost_q;

endmodule
