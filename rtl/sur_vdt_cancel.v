// Gate-cancel queue
//
// An order that sends gate cancels leaves its crossing mask and slots here at
// P11, and its side, symbol and stamp follow at P21 when its verdict is
// formed. Both queues pop together, so the head entry is eligible only from
// the cycle after its P21 push, which is c24 of the order. The head then sends
// one GATE_CANCEL beat per set bit of its mask, lowest slot first, in each
// cycle that sur_vdt grants it the egress output register.
module sur_vdt_cancel (
  clk,
  rst_n,
  slot_push,
  slot_mask,
  slot_data,
  order_push,
  order_buy,
  order_symbol,
  order_stamp,
  send,
  cancel_valid,
  cancel_beat,
  cancel_dest,
  cancel_stamp,
  slot_count,
  slot_full,
  order_full
);

  `include "sur_defs.vh"

  parameter DEPTH = 32;

  localparam CW = $clog2(DEPTH + 1);
  localparam EGR_BEAT_W = 256;
  localparam SLOTS_W = SUR_WASH_SLOTS * SUR_GC_W;
  localparam SLOT_ENTRY_W = SUR_WASH_SLOTS + SLOTS_W;
  localparam ORDER_ENTRY_W = 1 + SUR_SYM_FIELD_W + SUR_STAMP_W;

  localparam [SUR_WASH_SLOTS-1:0] MASK_ONE = 1;

  // order entry fields
  localparam O_BUY = 0;
  localparam O_SYMBOL = 1;
  localparam O_STAMP = O_SYMBOL + SUR_SYM_FIELD_W;

  input clk;
  input rst_n;
  input slot_push;
  input [SUR_WASH_SLOTS-1:0] slot_mask;
  input [SLOTS_W-1:0] slot_data;
  input order_push;
  input order_buy;
  input [SUR_SYM_FIELD_W-1:0] order_symbol;
  input [SUR_STAMP_W-1:0] order_stamp;
  input send;
  output cancel_valid;
  output [EGR_BEAT_W-1:0] cancel_beat;
  output [SUR_SESSION_W-1:0] cancel_dest;
  output [SUR_STAMP_W-1:0] cancel_stamp;
  output [CW-1:0] slot_count;
  output slot_full;
  output order_full;

  wire [ SLOT_ENTRY_W-1:0] slot_head;
  wire [ORDER_ENTRY_W-1:0] order_head;
  wire                     entry_done;
  wire                     order_empty;

  // The order queue never holds more entries than the slot queue, so only
  // the slot queue is counted for credit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     slot_empty;
  wire [           CW-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  sur_fifo #(
      .WIDTH(SLOT_ENTRY_W),
      .DEPTH(DEPTH)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (slot_push),
      .push_data({slot_data, slot_mask}),
      .pop      (entry_done),
      .pop_data (slot_head),
      .empty    (slot_empty),
      .full     (slot_full),
      .count    (slot_count)
  );

  sur_fifo #(
      .WIDTH(ORDER_ENTRY_W),
      .DEPTH(DEPTH)
  ) u_orders (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (order_push),
      .push_data({order_stamp, order_symbol, order_buy}),
      .pop      (entry_done),
      .pop_data (order_head),
      .empty    (order_empty),
      .full     (order_full),
      .count    (order_count)
  );

  // slots of the head entry still owed a cancel
  reg  [SUR_WASH_SLOTS-1:0] sent;

  wire [SUR_WASH_SLOTS-1:0] owed;
  wire [SUR_WASH_SLOTS-1:0] next_slot;
  wire [SUR_WASH_SLOTS-1:0] owed_after;

  assign owed       = slot_head[SUR_WASH_SLOTS-1:0] & ~sent;
  assign next_slot  = owed & (~owed + MASK_ONE);
  assign owed_after = owed & ~next_slot;
  assign entry_done = send && (owed_after == {SUR_WASH_SLOTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent <= {SUR_WASH_SLOTS{1'b0}};
    else if (entry_done) sent <= {SUR_WASH_SLOTS{1'b0}};
    else if (send) sent <= sent | next_slot;
  end

  // one-hot slot select
  reg     [SUR_GC_W-1:0] slot;
  integer                index;

  always @* begin
    slot = {SUR_GC_W{1'b0}};
    for (index = 0; index < SUR_WASH_SLOTS; index = index + 1) begin
      if (next_slot[index]) slot = slot | slot_head[SUR_WASH_SLOTS+SUR_GC_W*index+:SUR_GC_W];
    end
  end

  // GATE_CANCEL beat with the resting order's side code. A resting short sale
  // keeps its own code 3, which the crossing order's side cannot tell.
  reg  [EGR_BEAT_W-1:0] beat;
  wire [           7:0] resting_side;

  assign resting_side = slot[SUR_GC_SHORT] ? SUR_SIDE_SHORT : order_head[O_BUY] ? SUR_SIDE_SELL : SUR_SIDE_BUY;

  always @* begin
    beat                                = {EGR_BEAT_W{1'b0}};
    beat[SUR_G_MSG+:8]                  = SUR_EGR_GATE_CANCEL;
    beat[SUR_G_SIDE+:8]                 = resting_side;
    beat[SUR_G_TOKEN+:SUR_TOKEN_W]      = slot[SUR_GC_TOKEN+:SUR_TOKEN_W];
    beat[SUR_G_SYMBOL+:SUR_SYM_FIELD_W] = order_head[O_SYMBOL+:SUR_SYM_FIELD_W];
  end

  assign cancel_valid = !order_empty;
  assign cancel_beat  = beat;
  assign cancel_dest  = slot[SUR_GC_SESSION+:SUR_SESSION_W];
  assign cancel_stamp = order_head[O_STAMP+:SUR_STAMP_W];

endmodule
