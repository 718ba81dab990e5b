// Verdict counters per reason code, and the event alarm counters
//
// Each counter is the saturated sum of two halves, one in each of two
// single-port RAMs. A count is a read-modify-write that reads one RAM and
// writes it back in the next cycle, and the next count uses the other RAM, so
// one count per cycle is sustained on any mix of counters. Counts, software
// reads and software clears pass through one queue in the order they happened,
// and a valid bit per half stands for the zero that reset or a clear leaves.
// The eight event alarm codes are counted in plain registers beside the RAMs,
// which software reads and clears at once.
module sur_csr_count (
  clk,
  rst_n,
  count_valid,
  count_reason,
  read_start,
  read_reason,
  clear_start,
  clear_reason,
  room,
  read_done,
  read_value,
  alarm_valid,
  alarm_code,
  alarm_clear,
  alarm_clear_index,
  alarm_read_index,
  alarm_value
);

  `include "sur_defs.vh"

  localparam ALARMS = 8;
  localparam ALARM_INDEX_W = 3;

  input clk;
  input rst_n;
  input count_valid;
  input [SUR_REASON_W-1:0] count_reason;
  input read_start;
  input [SUR_REASON_W-1:0] read_reason;
  input clear_start;
  input [SUR_REASON_W-1:0] clear_reason;
  output room;
  output read_done;
  output [31:0] read_value;
  input alarm_valid;
  input [SUR_REASON_W-1:0] alarm_code;
  input alarm_clear;
  input [ALARM_INDEX_W-1:0] alarm_clear_index;
  input [ALARM_INDEX_W-1:0] alarm_read_index;
  output [31:0] alarm_value;

  localparam COUNTERS = 1 << SUR_REASON_W;
  localparam DELTA_W = 8;

  // Every queue entry but a count takes at most two cycles at the head, so
  // letting software in only at ROOM_LEVEL or below keeps a queue of DEPTH
  // from overflowing under a count in every cycle.
  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = 5;
  localparam [COUNT_W-1:0] ROOM_LEVEL = 5'd3;

  localparam [1:0] KIND_COUNT = 2'd0;
  localparam [1:0] KIND_READ = 2'd1;
  localparam [1:0] KIND_CLEAR = 2'd2;
  localparam ENTRY_W = 2 + SUR_REASON_W + DELTA_W;

  localparam [DELTA_W-1:0] DELTA_ONE = 1;
  localparam [DELTA_W-1:0] DELTA_MAX = {DELTA_W{1'b1}};
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Queue

  reg [ENTRY_W-1:0] entries[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;
  reg [COUNT_W-1:0] fill;

  wire [ENTRY_W-1:0] head;
  wire [1:0] head_kind;
  wire [SUR_REASON_W-1:0] head_reason;
  wire [DELTA_W-1:0] head_delta;
  wire head_valid;
  wire pop;

  wire [PTR_W-1:0] tail_ptr;
  wire [ENTRY_W-1:0] tail;
  wire merge;
  wire count_push;
  wire [ENTRY_W-1:0] read_entry;
  wire [ENTRY_W-1:0] clear_entry;
  wire [ENTRY_W-1:0] count_entry;
  wire [ENTRY_W-1:0] slot0;
  wire [ENTRY_W-1:0] slot1;
  wire [1:0] pushes;
  wire [PTR_W-1:0] write_ptr_1;
  wire [PTR_W-1:0] write_ptr_2;

  assign head = entries[read_ptr];
  assign head_kind = head[ENTRY_W-1-:2];
  assign head_reason = head[DELTA_W+:SUR_REASON_W];
  assign head_delta = head[DELTA_W-1:0];
  assign head_valid = (fill != {COUNT_W{1'b0}});

  // A count joins the newest entry when that is a count of the same reason
  // still waiting, so a long run on one counter needs one entry.
  assign tail_ptr = write_ptr - 1'b1;
  assign tail = entries[tail_ptr];
  assign merge = count_valid && !read_start && !clear_start && head_valid
              && !(pop && fill == 5'd1)
              && tail[ENTRY_W-1 -: 2] == KIND_COUNT
              && tail[DELTA_W +: SUR_REASON_W] == count_reason
              && tail[DELTA_W-1:0] != DELTA_MAX;
  assign count_push = count_valid && !merge;

  // Within a cycle a read comes first, then a clear, then the count.
  assign read_entry = {KIND_READ, read_reason, {DELTA_W{1'b0}}};
  assign clear_entry = {KIND_CLEAR, clear_reason, {DELTA_W{1'b0}}};
  assign count_entry = {KIND_COUNT, count_reason, DELTA_ONE};
  assign slot0 = read_start ? read_entry : clear_start ? clear_entry : count_entry;
  assign slot1 = (read_start && clear_start) ? clear_entry : count_entry;
  assign pushes = {1'b0, read_start} + {1'b0, clear_start} + {1'b0, count_push};
  assign write_ptr_1 = write_ptr + 1'b1;
  assign write_ptr_2 = write_ptr + {{(PTR_W - 2) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    if (merge) entries[tail_ptr][DELTA_W-1:0] <= tail[DELTA_W-1:0] + DELTA_ONE;
    if (pushes != 2'd0) entries[write_ptr] <= slot0;
    if (pushes[1]) entries[write_ptr_1] <= slot1;
    if (pushes == 2'd3) entries[write_ptr_2] <= count_entry;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr  <= {PTR_W{1'b0}};
      fill      <= {COUNT_W{1'b0}};
    end else begin
      write_ptr <= write_ptr + {{(PTR_W - 2) {1'b0}}, pushes};
      read_ptr  <= read_ptr + {{(PTR_W - 1) {1'b0}}, pop};
      fill      <= fill + {{(COUNT_W - 2) {1'b0}}, pushes} - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  assign room = (fill <= ROOM_LEVEL);

  // ---------------------------------------------------------------------------
  // Head

  // The write of the count issued last cycle occupies its RAM in this one.
  reg modify_valid;
  reg modify_ram;
  reg [SUR_REASON_W-1:0] modify_reason;
  reg [DELTA_W-1:0] modify_delta;
  reg modify_seen;

  reg read_pending;
  reg read_seen_a;
  reg read_seen_b;

  reg [COUNTERS-1:0] valid_a;
  reg [COUNTERS-1:0] valid_b;

  wire issue_count;
  wire issue_ram;
  wire do_read;
  wire do_clear;

  assign issue_count = head_valid && head_kind == KIND_COUNT;
  assign issue_ram   = modify_valid && !modify_ram;
  assign do_read     = head_valid && head_kind == KIND_READ && !modify_valid;
  assign do_clear    = head_valid && head_kind == KIND_CLEAR && !modify_valid;
  assign pop         = issue_count || do_read || do_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      modify_valid  <= 1'b0;
      modify_ram    <= 1'b0;
      modify_reason <= {SUR_REASON_W{1'b0}};
      modify_delta  <= {DELTA_W{1'b0}};
      modify_seen   <= 1'b0;
      read_pending  <= 1'b0;
      read_seen_a   <= 1'b0;
      read_seen_b   <= 1'b0;
    end else begin
      modify_valid <= issue_count;
      if (issue_count) begin
        modify_ram    <= issue_ram;
        modify_reason <= head_reason;
        modify_delta  <= head_delta;
        modify_seen   <= issue_ram ? valid_b[head_reason] : valid_a[head_reason];
      end

      read_pending <= do_read;
      if (do_read) begin
        read_seen_a <= valid_a[head_reason];
        read_seen_b <= valid_b[head_reason];
      end
    end
  end

  // valid bits of the halves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= {COUNTERS{1'b0}};
      valid_b <= {COUNTERS{1'b0}};
    end else begin
      if (modify_valid && !modify_ram) valid_a[modify_reason] <= 1'b1;
      if (modify_valid && modify_ram) valid_b[modify_reason] <= 1'b1;
      if (do_clear) begin
        valid_a[head_reason] <= 1'b0;
        valid_b[head_reason] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs

  wire [31:0] rdata_a;
  wire [31:0] rdata_b;
  wire [31:0] old_half;
  wire [32:0] sum;
  wire [31:0] new_half;

  wire write_a;
  wire write_b;
  wire en_a;
  wire en_b;

  assign old_half = !modify_seen ? 32'd0 : modify_ram ? rdata_b : rdata_a;
  assign sum      = {1'b0, old_half} + {{(33 - DELTA_W) {1'b0}}, modify_delta};
  assign new_half = sum[32] ? COUNT_MAX : sum[31:0];

  assign write_a  = modify_valid && !modify_ram;
  assign write_b  = modify_valid && modify_ram;
  assign en_a     = write_a || (issue_count && !issue_ram) || do_read;
  assign en_b     = write_b || (issue_count && issue_ram) || do_read;

  sur_ram_sp #(
      .DEPTH(COUNTERS),
      .WIDTH(32)
  ) u_ram_a (
      .clk  (clk),
      .en   (en_a),
      .we   (write_a),
      .addr (write_a ? modify_reason : head_reason),
      .wdata(new_half),
      .rdata(rdata_a)
  );

  sur_ram_sp #(
      .DEPTH(COUNTERS),
      .WIDTH(32)
  ) u_ram_b (
      .clk  (clk),
      .en   (en_b),
      .we   (write_b),
      .addr (write_b ? modify_reason : head_reason),
      .wdata(new_half),
      .rdata(rdata_b)
  );

  // software read result
  wire [32:0] total;

  assign total      = {1'b0, read_seen_a ? rdata_a : 32'd0} + {1'b0, read_seen_b ? rdata_b : 32'd0};

  assign read_done  = read_pending;
  assign read_value = total[32] ? COUNT_MAX : total[31:0];

  // ---------------------------------------------------------------------------
  // Event alarm counters

  reg [31:0] alarm_counts[0:ALARMS-1];

  wire alarm_counted;
  wire [ALARM_INDEX_W-1:0] alarm_index;

  assign alarm_counted = alarm_valid && (alarm_code >= SUR_RSN_EV_GARBAGE) && (alarm_code <= SUR_RSN_EV_OVERFILL);
  assign alarm_index   = alarm_code[ALARM_INDEX_W-1:0];

  // A clear in the cycle of a count leaves that count.
  integer alarm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (alarm = 0; alarm < ALARMS; alarm = alarm + 1) alarm_counts[alarm] <= 32'd0;
    end else begin
      for (alarm = 0; alarm < ALARMS; alarm = alarm + 1) begin
        if (alarm_clear && alarm_clear_index == alarm[ALARM_INDEX_W-1:0])
          alarm_counts[alarm] <= {31'd0, alarm_counted && alarm_index == alarm[ALARM_INDEX_W-1:0]};
        else if (alarm_counted && alarm_index == alarm[ALARM_INDEX_W-1:0] && alarm_counts[alarm] != COUNT_MAX)
          alarm_counts[alarm] <= alarm_counts[alarm] + 32'd1;
      end
    end
  end

  assign alarm_value = alarm_counts[alarm_read_index];

endmodule
