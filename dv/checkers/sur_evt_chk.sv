// Assertions bound into sur_evt
module sur_evt_chk (
  input                       clk,
  input                       rst_n,
  input                       s_evt_tvalid,
  input                       s_evt_tready,
  input                       s_evt_tlast,
  input                       ing_valid_c2,
  input [4:0]                 ing_kind_c2,
  input [51:0]                ing_sets_c2,
  input                       csr_ctl_req,
  input [4:0]                 csr_ctl_kind,
  input [3:0]                 csr_ctl_table,
  input                       csr_ctl_write,
  input [15:0]                csr_ctl_addr,
  input                       op_valid_p0,
  input [4:0]                 op_kind_p0,
  input [7:0]                 op_reason_p0,
  input [319:0]               op_desc_p0,
  input [51:0]                op_sets_p0,
  input [31:0]                op_stamp_p0,
  input                       ctl_valid_p0,
  input                       evt_ctl_ack,
  input                       evt_init_done,
  input                       evt_order_hold,
  input [31:0]                evt_stamp,

  // internal state of the arbiter
  input                       stall,
  input                       tbl_stall,
  input                       launch_event,
  input                       queue_push,
  input                       queue_full,
  input [7:0]                 backlog
);

`include "sur_defs.vh"

  logic [15:0] ctl_seen;
  logic [15:0] events_seen;
  int unsigned waited;
  logic [4:1]  order_read_at;
  logic        second_due;
  logic [4:0]  second_kind;
  logic [63:0] second_tokens;
  logic        order_read_p0;
  logic        slot_ctl;

  assign slot_ctl = evt_ctl_ack && csr_ctl_kind != SUR_OP_NONE;
  assign order_read_p0 = op_valid_p0 && op_kind_p0 inside {SUR_OP_CANCEL, SUR_OP_REPLACE, SUR_OP_CTL_ORDER_READ};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_seen      <= '0;
      events_seen   <= '0;
      waited        <= 0;
      order_read_at <= '0;
      second_due    <= 1'b0;
      second_kind   <= SUR_OP_NONE;
      second_tokens <= '0;
    end else begin
      if (evt_ctl_ack)
        ctl_seen <= ctl_seen + 1'b1;
      if (launch_event)
        events_seen <= events_seen + 1'b1;
      // cycles of a table stall do not count against a slot operation
      if (!(csr_ctl_req && evt_init_done) || evt_ctl_ack)
        waited <= 0;
      else if (!stall || csr_ctl_kind == SUR_OP_NONE)
        waited <= waited + 1;
      order_read_at <= {order_read_at[3:1], order_read_p0};
      if (launch_event) begin
        second_due    <= op_kind_p0 inside {SUR_OP_EV_REPL_CLOSE, SUR_OP_EV_REPL_REJECT};
        second_kind   <= (op_kind_p0 == SUR_OP_EV_REPL_CLOSE) ? SUR_OP_EV_REPL_SET : SUR_OP_EV_REPL_RESTORE;
        second_tokens <= {op_desc_p0[SUR_E_TOKEN +: 32], op_desc_p0[SUR_E_TOKEN2 +: 32]};
      end
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // orders at their fixed slot, alone
  a_order_launch:  assert property (ing_valid_c2 |-> op_valid_p0 && op_kind_p0 == ing_kind_c2 &&
                                                     !ctl_valid_p0 && !evt_ctl_ack && !launch_event);
  a_no_early:      assert property (!evt_init_done |-> !op_valid_p0 && !ctl_valid_p0 && !evt_ctl_ack);
  a_one_launch:    assert property ($onehot0({ing_valid_c2, launch_event, slot_ctl}));
  a_launch_valid:  assert property (op_valid_p0 == (ing_valid_c2 || launch_event || slot_ctl));

  // index sets travel with an order only
  a_sets_order:    assert property (ing_valid_c2 |-> op_sets_p0 == ing_sets_c2);
  a_sets_other:    assert property (!ing_valid_c2 |-> op_sets_p0 == '0);

  // control operations
  a_ack_request:   assert property (evt_ctl_ack |-> csr_ctl_req);
  a_side_channel:  assert property (ctl_valid_p0 |-> evt_ctl_ack && csr_ctl_kind == SUR_OP_NONE);
  a_slot_control:  assert property (slot_ctl |-> op_valid_p0 && op_kind_p0 == csr_ctl_kind && !ctl_valid_p0);
  a_slot_alone:    assert property (slot_ctl |-> !launch_event && !stall);
  a_starve_bound:  assert property (waited <= SUR_CTL_STARVE);
  a_request_held:  assert property (csr_ctl_req && !evt_ctl_ack |=> csr_ctl_req && $stable(csr_ctl_kind) &&
                                    $stable(csr_ctl_table) && $stable(csr_ctl_write) && $stable(csr_ctl_addr));
  a_request_drops: assert property (evt_ctl_ack |=> !csr_ctl_req);
  a_symbol_apart:  assert property (launch_event && op_kind_p0 == SUR_OP_EV_REF_PRICE && ctl_valid_p0 |->
                                    csr_ctl_table != SUR_TID_SYMBOL);

  // event queue handshake
  a_ready_init:    assert property (s_evt_tready |-> evt_init_done);
  a_ready_room:    assert property (queue_full |-> !s_evt_tready);
  a_queue_room:    assert property (queue_push |-> !queue_full);
  a_push_last:     assert property (queue_push |-> s_evt_tvalid && s_evt_tready && s_evt_tlast);
  a_backlog_bound: assert property (backlog <= SUR_EVT_QUEUE + 1);
  a_mark_hold:     assert property (backlog >= SUR_EVT_MARK |=> evt_order_hold);

  // The internal reset must close the port, a beat offered in the cycle after
  // it ends included, so this one is not disabled by reset. It samples on the
  // falling edge because a random start can leave the synchronized reset low
  // without an edge, and then the flops clear only at the first rising edge.
  a_ready_reset:   assert property (@(negedge clk) disable iff (1'b0) !rst_n |-> !s_evt_tready);

  // event launches
  a_event_stall:   assert property (launch_event |-> !stall);
  a_order_port:    assert property (launch_event |-> !order_read_at[4]);
  a_event_kind:    assert property (launch_event |-> op_kind_p0 inside {[SUR_OP_EV_ACK:SUR_OP_EV_REPL_RESTORE]});
  a_event_reason:  assert property (launch_event |->
                                    op_reason_p0 == ((op_kind_p0 == SUR_OP_EV_BAD) ? SUR_RSN_EV_GARBAGE : SUR_RSN_NONE));
  a_event_high:    assert property (launch_event |-> op_desc_p0[319:256] == '0);
  a_second_next:   assert property (launch_event && second_due |->
                                    op_kind_p0 == second_kind &&
                                    op_desc_p0[SUR_E_TOKEN +: 32] == second_tokens[31:0] &&
                                    op_desc_p0[SUR_E_TOKEN2 +: 32] == second_tokens[63:32]);
  a_second_only:   assert property (launch_event && !second_due |->
                                    !(op_kind_p0 inside {SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_RESTORE}));

  // state stamp, a side-channel operation beside an event counts first
  a_stamp_now:     assert property (evt_stamp == {ctl_seen, events_seen});
  a_stamp_launch:  assert property (op_valid_p0 |->
                                    op_stamp_p0 == {ctl_seen + 16'(launch_event && evt_ctl_ack), events_seen});

  // drain under the hold
  // Seven cycles after the hold rises with the tables free and no table
  // command, the orders of c0 and c1 and the ORDER port are past, so an event
  // launches in every cycle that two operations waited for. The unit testbench
  // launches orders regardless of the hold, and an order restarts the count.
  int unsigned held;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) held <= 0;
    else if (!evt_order_hold || tbl_stall || csr_ctl_req || ing_valid_c2) held <= 0;
    else if (held < 7) held <= held + 1;

  a_drain:         assert property (held >= 7 && !tbl_stall && !csr_ctl_req && !ing_valid_c2 && $past(backlog) >= 2
                                    |-> launch_event);

endmodule

bind sur_evt sur_evt_chk u_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .s_evt_tvalid   (s_evt_tvalid),
  .s_evt_tready   (s_evt_tready),
  .s_evt_tlast    (s_evt_tlast),
  .ing_valid_c2   (ing_valid_c2),
  .ing_kind_c2    (ing_kind_c2),
  .ing_sets_c2    (ing_sets_c2),
  .csr_ctl_req    (csr_ctl_req),
  .csr_ctl_kind   (csr_ctl_kind),
  .csr_ctl_table  (csr_ctl_table),
  .csr_ctl_write  (csr_ctl_write),
  .csr_ctl_addr   (csr_ctl_addr),
  .op_valid_p0    (op_valid_p0),
  .op_kind_p0     (op_kind_p0),
  .op_reason_p0   (op_reason_p0),
  .op_desc_p0     (op_desc_p0),
  .op_sets_p0     (op_sets_p0),
  .op_stamp_p0    (op_stamp_p0),
  .ctl_valid_p0   (ctl_valid_p0),
  .evt_ctl_ack    (evt_ctl_ack),
  .evt_init_done  (evt_init_done),
  .evt_order_hold (evt_order_hold),
  .evt_stamp      (evt_stamp),
  .stall          (stall),
  .tbl_stall      (tbl_stall),
  .launch_event   (launch_event),
  .queue_push     (queue_push),
  .queue_full     (queue_full),
  .backlog        (8'(backlog))
);
