// ECC report intake: error counters, first-error capture and notice queue
//
// Six units can each report one corrected or detected error per cycle. The
// reports are registered on entry, then counted, captured if first, and each
// one becomes a notice (single) or an alarm (double) beat towards sur_vdt,
// which takes one beat per cycle. The beats wait in a queue in which singles
// may fill only the lower half, so a burst of singles never costs a double
// its place.
module sur_csr_ecc (
  clk,
  rst_n,
  in_valid,
  in_double,
  in_table,
  in_addr,
  in_drop,
  stamp,
  clear_info,
  clear_singles,
  clear_doubles,
  clear_drops,
  err_valid,
  err_double,
  err_table,
  err_addr,
  singles,
  doubles,
  drops,
  saw_single,
  saw_double,
  saw_drop,
  ntc_valid,
  ntc_data
);

  `include "sur_defs.vh"

  localparam SOURCES = 6;

  input clk;
  input rst_n;
  input [SOURCES-1:0] in_valid;
  input [SOURCES-1:0] in_double;
  input [SOURCES*SUR_TID_W-1:0] in_table;
  input [SOURCES*16-1:0] in_addr;
  input in_drop;
  input [SUR_STAMP_W-1:0] stamp;
  input clear_info;
  input clear_singles;
  input clear_doubles;
  input clear_drops;
  output err_valid;
  output err_double;
  output [SUR_TID_W-1:0] err_table;
  output [15:0] err_addr;
  output [31:0] singles;
  output [31:0] doubles;
  output [31:0] drops;
  output saw_single;
  output saw_double;
  output saw_drop;
  output ntc_valid;
  output [127:0] ntc_data;

  localparam ENTRY_W = 1 + SUR_TID_W + 16;
  // Six sources fill 32 entries in a burst of five cycles, so the queue has
  // 64 to keep such a burst of doubles whole.
  localparam DEPTH = 64;
  localparam PTR_W = 6;
  localparam FILL_W = 7;
  localparam [FILL_W-1:0] DOUBLE_LEVEL = DEPTH - SOURCES;
  localparam [FILL_W-1:0] SINGLE_LEVEL = DEPTH / 2 - SOURCES;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Input registers

  // The reports arrive late in the cycle from six units, so they are
  // registered before they reach the counters.
  reg [SOURCES-1:0] report_valid;
  reg [SOURCES-1:0] report_double;
  reg [SOURCES*SUR_TID_W-1:0] report_table;
  reg [SOURCES*16-1:0] report_addr;
  reg notice_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid  <= {SOURCES{1'b0}};
      report_double <= {SOURCES{1'b0}};
      report_table  <= {SOURCES * SUR_TID_W{1'b0}};
      report_addr   <= {SOURCES * 16{1'b0}};
      notice_drop   <= 1'b0;
    end else begin
      report_valid  <= in_valid;
      report_double <= in_double;
      report_table  <= in_table;
      report_addr   <= in_addr;
      notice_drop   <= in_drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and capture

  reg [31:0] singles_q;
  reg [31:0] doubles_q;
  reg [31:0] drops_q;
  reg err_valid_q;
  reg err_double_q;
  reg [SUR_TID_W-1:0] err_table_q;
  reg [15:0] err_addr_q;

  wire [SOURCES-1:0] is_single;
  wire [SOURCES-1:0] is_double;
  wire [SOURCES-1:0] admit;
  wire [SOURCES-1:0] lost;
  wire [2:0] single_count;
  wire [2:0] double_count;
  wire [2:0] drop_count;

  assign is_single = report_valid & ~report_double;
  assign is_double = report_valid & report_double;
  assign lost      = report_valid & ~admit;

  function [2:0] ones;
    input [SOURCES-1:0] flags;
    integer index;
    begin
      ones = 3'd0;
      for (index = 0; index < SOURCES; index = index + 1) ones = ones + {2'b00, flags[index]};
    end
  endfunction

  function [2:0] ones_below;
    input [SOURCES-1:0] flags;
    input integer limit;
    integer index;
    begin
      ones_below = 3'd0;
      for (index = 0; index < limit; index = index + 1) ones_below = ones_below + {2'b00, flags[index]};
    end
  endfunction

  function [31:0] counter_next;
    input [31:0] value;
    input [2:0] step;
    input clear;
    reg [32:0] total;
    begin
      total = {1'b0, value} + {30'd0, step};
      if (clear) counter_next = {29'd0, step};
      else if (total[32]) counter_next = COUNT_MAX;
      else counter_next = total[31:0];
    end
  endfunction

  assign single_count = ones(is_single);
  assign double_count = ones(is_double);
  assign drop_count   = ones(lost) + {2'b00, notice_drop};

  // lowest source first
  reg first_double;
  reg [SUR_TID_W-1:0] first_table;
  reg [15:0] first_addr;
  integer source;

  always @* begin
    first_double = 1'b0;
    first_table  = {SUR_TID_W{1'b0}};
    first_addr   = 16'd0;
    for (source = SOURCES - 1; source >= 0; source = source - 1) begin
      if (report_valid[source]) begin
        first_double = report_double[source];
        first_table  = report_table[source*SUR_TID_W+:SUR_TID_W];
        first_addr   = report_addr[source*16+:16];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singles_q    <= 32'd0;
      doubles_q    <= 32'd0;
      drops_q      <= 32'd0;
      err_valid_q  <= 1'b0;
      err_double_q <= 1'b0;
      err_table_q  <= {SUR_TID_W{1'b0}};
      err_addr_q   <= 16'd0;
    end else begin
      singles_q <= counter_next(singles_q, single_count, clear_singles);
      doubles_q <= counter_next(doubles_q, double_count, clear_doubles);
      drops_q   <= counter_next(drops_q, drop_count, clear_drops);

      // A clear in the cycle of a new error still captures that error.
      if ((!err_valid_q || clear_info) && report_valid != {SOURCES{1'b0}}) begin
        err_valid_q  <= 1'b1;
        err_double_q <= first_double;
        err_table_q  <= first_table;
        err_addr_q   <= first_addr;
      end else if (clear_info) begin
        err_valid_q  <= 1'b0;
        err_double_q <= 1'b0;
        err_table_q  <= {SUR_TID_W{1'b0}};
        err_addr_q   <= 16'd0;
      end
    end
  end

  assign err_valid  = err_valid_q;
  assign err_double = err_double_q;
  assign err_table  = err_table_q;
  assign err_addr   = err_addr_q;
  assign singles    = singles_q;
  assign doubles    = doubles_q;
  assign drops      = drops_q;
  assign saw_single = (is_single != {SOURCES{1'b0}});
  assign saw_double = (is_double != {SOURCES{1'b0}});
  assign saw_drop   = (drop_count != 3'd0);

  // ---------------------------------------------------------------------------
  // Notice queue

  reg [ENTRY_W-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [FILL_W-1:0] fill;

  // A report is taken while the queue has room for all six of the cycle, so
  // no source waits on the ones before it. Singles stop at half the depth.
  wire [SOURCES-1:0] admit_flags;
  wire double_room;
  wire single_room;
  wire pop;
  wire [2:0] placed;

  assign double_room = (fill <= DOUBLE_LEVEL);
  assign single_room = (fill <= SINGLE_LEVEL);
  assign admit_flags = report_valid & ((report_double & {SOURCES{double_room}})
                                     | (~report_double & {SOURCES{single_room}}));
  assign admit = admit_flags;

  assign pop = (fill != {FILL_W{1'b0}});
  assign placed = ones(admit_flags);

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SOURCES; slot = slot + 1) begin
      if (admit_flags[slot])
        entries[write_ptr+{{(PTR_W-3) {1'b0}}, ones_below(
            admit_flags, slot
        )}] <= {
          report_double[slot], report_table[slot*SUR_TID_W+:SUR_TID_W], report_addr[slot*16+:16]
        };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr  <= {PTR_W{1'b0}};
      fill      <= {FILL_W{1'b0}};
    end else begin
      write_ptr <= write_ptr + {{(PTR_W - 3) {1'b0}}, placed};
      read_ptr  <= read_ptr + {{(PTR_W - 1) {1'b0}}, pop};
      fill      <= fill + {{(FILL_W - 3) {1'b0}}, placed} - {{(FILL_W - 1) {1'b0}}, pop};
    end
  end

  // beat out
  reg ntc_valid_q;
  reg [127:0] ntc_data_q;

  wire [ENTRY_W-1:0] head;
  wire head_double;
  wire [127:0] beat;

  assign head                   = entries[read_ptr];
  assign head_double            = head[ENTRY_W-1];

  assign beat[SUR_R_KIND+:8]    = head_double ? SUR_RJ_ALARM : SUR_RJ_NOTICE;
  assign beat[SUR_R_REASON+:8]  = head_double ? SUR_RSN_ECC_DOUBLE : SUR_RSN_ECC_SINGLE;
  assign beat[SUR_R_SESSION+:8] = 8'd0;
  assign beat[SUR_R_MSG+:8]     = 8'd0;
  assign beat[SUR_R_STAMP+:32]  = stamp;
  assign beat[SUR_R_TOKEN+:32]  = 32'd0;
  assign beat[SUR_R_DETAIL+:32] = {12'd0, head[ENTRY_W-2:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ntc_valid_q <= 1'b0;
      ntc_data_q  <= 128'd0;
    end else begin
      ntc_valid_q <= pop;
      if (pop) ntc_data_q <= beat;
    end
  end

  assign ntc_valid = ntc_valid_q;
  assign ntc_data  = ntc_data_q;

endmodule
