// Assertions bound into sur_evt
module sur_evt_chk (
  input                       clk,
  input                       rst_n,
  input                       ing_valid_c2,
  input [4:0]                 ing_kind_c2,
  input                       csr_ctl_req,
  input [4:0]                 csr_ctl_kind,
  input [3:0]                 csr_ctl_table,
  input                       csr_ctl_write,
  input [15:0]                csr_ctl_addr,
  input                       op_valid_p0,
  input [4:0]                 op_kind_p0,
  input [31:0]                op_stamp_p0,
  input                       ctl_valid_p0,
  input                       evt_ctl_ack,
  input                       evt_init_done,
  input [31:0]                evt_stamp,

  // internal state of the arbiter
  input                       stall,
  input                       launch_event,
  input                       queue_push,
  input                       queue_full
);

`include "sur_defs.vh"

  logic [15:0] ctl_seen;
  logic [15:0] events_seen;
  int unsigned waited;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_seen    <= '0;
      events_seen <= '0;
      waited      <= 0;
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
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // orders at their fixed slot, alone
  a_order_launch:  assert property (ing_valid_c2 |-> op_valid_p0 && op_kind_p0 == ing_kind_c2 &&
                                                     !ctl_valid_p0 && !evt_ctl_ack && !launch_event);
  a_no_early:      assert property (!evt_init_done |-> !op_valid_p0 && !ctl_valid_p0 && !evt_ctl_ack);

  // control operations
  a_ack_request:   assert property (evt_ctl_ack |-> csr_ctl_req);
  a_side_channel:  assert property (ctl_valid_p0 |-> evt_ctl_ack && csr_ctl_kind == SUR_OP_NONE);
  a_slot_control:  assert property (evt_ctl_ack && csr_ctl_kind != SUR_OP_NONE |->
                                    op_valid_p0 && op_kind_p0 == csr_ctl_kind && !ctl_valid_p0);
  a_slot_alone:    assert property (evt_ctl_ack && csr_ctl_kind != SUR_OP_NONE |-> !launch_event && !stall);
  a_starve_bound:  assert property (waited <= SUR_CTL_STARVE);
  a_request_held:  assert property (csr_ctl_req && !evt_ctl_ack |=> csr_ctl_req && $stable(csr_ctl_kind) &&
                                    $stable(csr_ctl_table) && $stable(csr_ctl_write) && $stable(csr_ctl_addr));
  a_request_drops: assert property (evt_ctl_ack |=> !csr_ctl_req);

  // events
  a_event_stall:   assert property (launch_event |-> !stall);
  a_queue_room:    assert property (queue_push |-> !queue_full);

  // state stamp, a side-channel operation beside an event counts first
  a_stamp_now:     assert property (evt_stamp == {ctl_seen, events_seen});
  a_stamp_launch:  assert property (op_valid_p0 |->
                                    op_stamp_p0 == {ctl_seen + 16'(launch_event && evt_ctl_ack), events_seen});

endmodule

bind sur_evt sur_evt_chk u_chk (
  .clk           (clk),
  .rst_n         (rst_n),
  .ing_valid_c2  (ing_valid_c2),
  .ing_kind_c2   (ing_kind_c2),
  .csr_ctl_req   (csr_ctl_req),
  .csr_ctl_kind  (csr_ctl_kind),
  .csr_ctl_table (csr_ctl_table),
  .csr_ctl_write (csr_ctl_write),
  .csr_ctl_addr  (csr_ctl_addr),
  .op_valid_p0   (op_valid_p0),
  .op_kind_p0    (op_kind_p0),
  .op_stamp_p0   (op_stamp_p0),
  .ctl_valid_p0  (ctl_valid_p0),
  .evt_ctl_ack   (evt_ctl_ack),
  .evt_init_done (evt_init_done),
  .evt_stamp     (evt_stamp),
  .stall         (stall),
  .launch_event  (launch_event),
  .queue_push    (queue_push),
  .queue_full    (queue_full)
);
