// Assertions bound into sur_vdt
module sur_vdt_chk (
  input         clk,
  input         rst_n,
  input         op_valid_p0,
  input [4:0]   op_kind_p0,
  input [3:0]   op_session_p0,
  input [319:0] op_desc_p0,
  input [31:0]  op_stamp_p0,
  input         vdt_count_valid,
  input         map_fail_p10,
  input [7:0]   map_reason_p10,
  input         ari_fail_p10,
  input [7:0]   ari_reason_p10,
  input         wot_fail_p10,
  input [7:0]   wot_reason_p10,
  input         wot_used_p10,
  input         exp_dbe_p10,
  input         wsh_dbe_p10,
  input         exp_fail_p10,
  input [7:0]   exp_reason_p10,
  input         wsh_fail_p10,
  input [7:0]   wsh_reason_p10,
  input         wsh_cancel_p10,
  input         thr_fail_p10,
  input [7:0]   thr_reason_p10,
  input         vdt_mark_p11,
  input         vdt_commit_p11,
  input [7:0]   vdt_reason_p11,
  input [16*37-1:0] wsh_cancel_slots_p11,
  input         vdt_alarm_valid,
  input [7:0]   vdt_alarm_code,
  input [15:0]  wsh_cancel_mask_p11,
  input         m_egr_tvalid,
  input         m_egr_tready,
  input [255:0] m_egr_tdata,
  input         m_egr_tlast,
  input [3:0]   m_egr_tdest,
  input [31:0]  m_egr_tuser,
  input         m_rej_tvalid,
  input         m_rej_tready,
  input [127:0] m_rej_tdata,
  input         m_rej_tlast,

  // internal state of the verdict unit
  input         is_order,
  input [21:1]  verdict_at,
  input         accept_p11,
  input         verdict,
  input         context_empty,
  input         context_full,
  input         egr_push,
  input         egr_full,
  input         rej_push,
  input         rej_full,
  input [1:0]   bank_push,
  input [1:0]   bank_full,
  input [6:0]   ntc_count,
  input         first_valid,
  input         second_valid,
  input         first_lost,
  input         second_lost,
  input         write_bank,
  input         read_bank,
  input [5:0]   bank_count_0,
  input [5:0]   bank_count_1,
  input [10:1]  entry_at,
  input [10:1]  event_at,
  input [10:1]  garbage_at,
  input [10:1]  clean_at,
  input [10:1]  ctl_at,
  input         alarm_p11,
  input         cancel_push_p11,
  input         cancel_order_push,
  input         cancel_full,
  input         cancel_order_full,
  input [7:0]   sanitizer_p10,
  input         accept
);

`include "sur_defs.vh"

  // launched orders, split by outcome at P11, checked against the streams
  typedef struct {
    logic [3:0]  session;
    logic [63:0] clordid;
    logic [31:0] stamp;
  } order_t;

  order_t launched[$];
  order_t accepted[$];
  order_t rejected[$];
  order_t order;

  // gate cancels owed by each marked order, and the cycle of its c24
  typedef struct {
    int unsigned owed;
    longint      c24;
  } owed_t;

  owed_t  owing[$];
  owed_t  owes;
  longint cycle;

  // the slots of the marked orders in the order their gate cancels leave
  typedef struct {
    logic [31:0] token;
    logic [3:0]  session;
    logic        short_sale;
  } gate_slot_t;

  gate_slot_t gate_slots[$];
  gate_slot_t gate_slot;

  // The bookkeeping starts once the unit has been reset. After a random start
  // with the reset low and no edge on it, this block runs at the first rising
  // edge still seeing rst_n high and the registers at their start values,
  // because the synchronized reset falls only at that edge.
  bit reset_applied = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      reset_applied <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      launched.delete();
      accepted.delete();
      rejected.delete();
      owing.delete();
      gate_slots.delete();
      cycle = 0;
    end else if (reset_applied) begin
      cycle++;
      if (cancel_push_p11) begin
        owing.push_back('{$countones(wsh_cancel_mask_p11), cycle + SUR_P_VERDICT - SUR_P_COMMIT});
        for (int slot = 0; slot < SUR_WASH_SLOTS; slot++)
          if (wsh_cancel_mask_p11[slot])
            gate_slots.push_back('{wsh_cancel_slots_p11[slot*SUR_GC_W+SUR_GC_TOKEN +: 32],
                                   wsh_cancel_slots_p11[slot*SUR_GC_W+SUR_GC_SESSION +: 4],
                                   wsh_cancel_slots_p11[slot*SUR_GC_W+SUR_GC_SHORT]});
      end
      if (m_egr_tvalid && m_egr_tready && m_egr_tdata[SUR_G_MSG +: 8] == SUR_EGR_GATE_CANCEL) begin
        if (owing.size() == 0) begin
          $error("gate cancel without a marked order");
        end else begin
          owes = owing[0];
          gate_slot = gate_slots.pop_front();
          if (m_egr_tdata[SUR_G_TOKEN +: 32] != gate_slot.token || m_egr_tdest != gate_slot.session)
            $error("gate cancel for token %h, expected %h", m_egr_tdata[SUR_G_TOKEN +: 32], gate_slot.token);
          // side 3 exactly for a resting short sale
          if ((m_egr_tdata[SUR_G_SIDE +: 8] == SUR_SIDE_SHORT) != gate_slot.short_sale ||
              !(m_egr_tdata[SUR_G_SIDE +: 8] inside {SUR_SIDE_BUY, SUR_SIDE_SELL, SUR_SIDE_SHORT}))
            $error("gate cancel side %0d for a slot with short bit %0b", m_egr_tdata[SUR_G_SIDE +: 8],
                   gate_slot.short_sale);
          if (cycle <= owes.c24)
            $error("gate cancel on egress %0d cycles before the c24 of its order", owes.c24 - cycle + 1);
          owes.owed--;
          if (owes.owed == 0)
            void'(owing.pop_front());
          else
            owing[0] = owes;
        end
      end

      if (verdict_at[SUR_P_COMMIT]) begin
        if (launched.size() == 0) begin
          $error("verdict without a launched order");
        end else begin
          order = launched.pop_front();
          if (accept_p11)
            accepted.push_back(order);
          else
            rejected.push_back(order);
        end
      end
      if (is_order)
        launched.push_back('{op_session_p0, op_desc_p0[SUR_D_CLORDID +: 64], op_stamp_p0});

      if (m_egr_tvalid && m_egr_tready && m_egr_tdata[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL) begin
        if (accepted.size() == 0) begin
          $error("egress beat without an accepted order");
        end else begin
          order = accepted.pop_front();
          if (m_egr_tdest != order.session || m_egr_tdata[SUR_G_CLORDID_LO +: 32] != order.clordid[31:0] ||
              m_egr_tuser != order.stamp)
            $error("egress beat out of launch order");
        end
      end
      if (m_rej_tvalid && m_rej_tready && m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT) begin
        if (rejected.size() == 0) begin
          $error("reject beat without a rejected order");
        end else begin
          order = rejected.pop_front();
          if (m_rej_tdata[SUR_R_SESSION +: 8] != {4'd0, order.session} ||
              m_rej_tdata[SUR_R_CLORDID +: 64] != order.clordid || m_rej_tdata[SUR_R_STAMP +: 32] != order.stamp)
            $error("reject beat out of launch order");
        end
      end
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // AXI-Stream outputs hold until taken
  a_egr_stable:  assert property (m_egr_tvalid && !m_egr_tready |=>
                                  m_egr_tvalid && $stable(m_egr_tdata) && $stable(m_egr_tdest) &&
                                  $stable(m_egr_tuser));
  a_rej_stable:  assert property (m_rej_tvalid && !m_rej_tready |=> m_rej_tvalid && $stable(m_rej_tdata));
  a_egr_last:    assert property (m_egr_tvalid |-> m_egr_tlast);
  a_rej_last:    assert property (m_rej_tvalid |-> m_rej_tlast);

  // a unit fails exactly when it reports a reason
  a_map_reason:  assert property (map_fail_p10 == (map_reason_p10 != SUR_RSN_NONE));
  a_ari_reason:  assert property (ari_fail_p10 == (ari_reason_p10 != SUR_RSN_NONE));
  a_wot_reason:  assert property (!event_at[SUR_P_DECIDE] |-> wot_fail_p10 == (wot_reason_p10 != SUR_RSN_NONE));
  a_exp_reason:  assert property (exp_fail_p10 == (exp_reason_p10 != SUR_RSN_NONE));
  a_wsh_reason:  assert property (wsh_fail_p10 == (wsh_reason_p10 != SUR_RSN_NONE));
  a_thr_reason:  assert property (thr_fail_p10 == (thr_reason_p10 != SUR_RSN_NONE));

  // an event fails with an alarm, and the one alarm it is applied with is an overfill
  a_ev_fail:     assert property (event_at[SUR_P_DECIDE] && wot_fail_p10 |-> wot_reason_p10 != SUR_RSN_NONE);
  a_ev_applied:  assert property (event_at[SUR_P_DECIDE] && !wot_fail_p10 |->
                                  wot_reason_p10 inside {SUR_RSN_NONE, SUR_RSN_EV_OVERFILL});

  // events: no verdict, a commit only as decided, an alarm beat only from an event
  a_ev_kind:     assert property (garbage_at[SUR_P_DECIDE] |-> event_at[SUR_P_DECIDE]);
  a_ev_alone:    assert property (event_at[SUR_P_DECIDE] |-> !verdict_at[SUR_P_DECIDE] &&
                                  !clean_at[SUR_P_DECIDE] && !ctl_at[SUR_P_DECIDE]);
  a_ev_commit:   assert property (event_at[SUR_P_DECIDE] |=> vdt_commit_p11 ==
                                  ($past(!garbage_at[SUR_P_DECIDE] && !wot_fail_p10) &&
                                   !$past(wot_used_p10 && (exp_dbe_p10 || wsh_dbe_p10))));
  a_alarm_src:   assert property (alarm_p11 |-> $past(event_at[SUR_P_DECIDE]));
  a_alarm_code:  assert property (vdt_alarm_valid |->
                                  vdt_alarm_code inside {[SUR_RSN_EV_GARBAGE:SUR_RSN_EV_OVERFILL]});
  a_alarm_out:   assert property (vdt_alarm_valid == alarm_p11);

  // cancels come only with a wash reason that can be final
  a_wsh_cancel:  assert property (entry_at[SUR_P_DECIDE] && wsh_cancel_p10 |->
                                  wsh_reason_p10 inside {SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY});
  a_mark_reject: assert property (vdt_mark_p11 |-> !accept_p11);

  // an order marks its slots exactly when the reason of sur_wsh is its final reason
  a_mark_reason: assert property (vdt_mark_p11 |-> vdt_reason_p11 inside {SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY});
  a_mark_final:  assert property (entry_at[SUR_P_DECIDE] && wsh_cancel_p10 |=>
                                  vdt_mark_p11 == (vdt_reason_p11 == $past(wsh_reason_p10)));

  // The final reason ranks first among the reasons of the order. The rank is
  // the place of the code in the list below.
  function automatic int rank_of(logic [7:0] code);
    logic [7:0] order[$];
    for (int c = 1; c <= SUR_RSN_POSITION; c++)
      order.push_back(8'(c));
    order.push_back(SUR_RSN_LOCATE);
    order.push_back(SUR_RSN_LONG_SALE);
    for (int c = SUR_RSN_POSITION + 1; c <= SUR_RSN_WASH_RETRY; c++)
      order.push_back(8'(c));
    foreach (order[i])
      if (order[i] == code)
        return i;
    return 1000 + code;
  endfunction

  // the code of the two that ranks first, NONE only when both are NONE
  function automatic logic [7:0] ranked_first(logic [7:0] best, logic [7:0] code);
    if (code != SUR_RSN_NONE && (best == SUR_RSN_NONE || rank_of(code) < rank_of(best))) return code;
    return best;
  endfunction

  logic [7:0] expected_reason_p10;
  assign expected_reason_p10 =
      ranked_first(ranked_first(ranked_first(ranked_first(ranked_first(ranked_first(
          sanitizer_p10, map_reason_p10), ari_reason_p10), wot_reason_p10), exp_reason_p10), wsh_reason_p10),
          thr_reason_p10);

  a_rank:        assert property (verdict_at[SUR_P_DECIDE] && !accept |=> vdt_reason_p11 == $past(expected_reason_p10));

  // one verdict per launched order, formed at P21 and counted at P22
  a_one_verdict: assert property (is_order |-> ##(SUR_P_VERDICT - 1) verdict);
  a_verdict_src: assert property (verdict |-> $past(is_order, SUR_P_VERDICT - 1));
  a_counted:     assert property (verdict |=> vdt_count_valid);
  a_count_src:   assert property (vdt_count_valid |-> $past(verdict));

  // queues never overflow
  a_context:     assert property (is_order |-> !context_full);
  a_context_pop: assert property (verdict |-> !context_empty);
  a_egr_room:    assert property (egr_push |-> !egr_full);
  a_rej_room:    assert property (rej_push |-> !rej_full);
  a_ntc_room:    assert property ((bank_push & bank_full) == 2'b00);

  // notice queue: beats lost only at full, the banks within one beat of each other
  a_ntc_count:   assert property (ntc_count <= SUR_NOTICE_QUEUE);
  a_first_lost:  assert property (first_valid |-> first_lost == (ntc_count == SUR_NOTICE_QUEUE));
  a_second_lost: assert property (second_valid |-> second_lost == (ntc_count >= SUR_NOTICE_QUEUE - 1));
  a_ntc_banks:   assert property ((read_bank ? bank_count_1 - bank_count_0 : bank_count_0 - bank_count_1) ==
                                  6'(write_bank != read_bank));
  a_cancel_room: assert property (cancel_push_p11 |-> !cancel_full);
  a_cancel_head: assert property (cancel_order_push |-> !cancel_order_full);

  // verdict beats on the ports at c24 while no beat has waited since reset
  bit   ready_always;
  logic egr_verdict;
  logic rej_verdict;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) ready_always <= 1'b1;
    else if (m_egr_tvalid && !m_egr_tready || m_rej_tvalid && !m_rej_tready) ready_always <= 1'b0;

  assign egr_verdict = m_egr_tvalid && m_egr_tdata[7:0] != SUR_EGR_GATE_CANCEL;
  assign rej_verdict = m_rej_tvalid && m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT;

  a_verdict_c24:    assert property (is_order |-> ##SUR_P_VERDICT !ready_always || (egr_verdict ^ rej_verdict));
  a_verdict_launch: assert property (ready_always && (egr_verdict || rej_verdict) |->
                                     $past(is_order, SUR_P_VERDICT));

endmodule

bind sur_vdt sur_vdt_chk u_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .op_valid_p0     (op_valid_p0),
  .op_kind_p0      (op_kind_p0),
  .op_session_p0   (op_session_p0),
  .op_desc_p0      (op_desc_p0),
  .op_stamp_p0     (op_stamp_p0),
  .vdt_count_valid (vdt_count_valid),
  .map_fail_p10    (map_fail_p10),
  .map_reason_p10  (map_reason_p10),
  .ari_fail_p10    (ari_fail_p10),
  .ari_reason_p10  (ari_reason_p10),
  .wot_fail_p10    (wot_fail_p10),
  .wot_reason_p10  (wot_reason_p10),
  .wot_used_p10    (wot_used_p10),
  .exp_dbe_p10     (exp_dbe_p10),
  .wsh_dbe_p10     (wsh_dbe_p10),
  .exp_fail_p10    (exp_fail_p10),
  .exp_reason_p10  (exp_reason_p10),
  .wsh_fail_p10    (wsh_fail_p10),
  .wsh_reason_p10  (wsh_reason_p10),
  .wsh_cancel_p10  (wsh_cancel_p10),
  .thr_fail_p10    (thr_fail_p10),
  .thr_reason_p10  (thr_reason_p10),
  .vdt_mark_p11    (vdt_mark_p11),
  .vdt_commit_p11  (vdt_commit_p11),
  .vdt_reason_p11  (vdt_reason_p11),
  .wsh_cancel_slots_p11 (wsh_cancel_slots_p11),
  .vdt_alarm_valid (vdt_alarm_valid),
  .vdt_alarm_code  (vdt_alarm_code),
  .wsh_cancel_mask_p11 (wsh_cancel_mask_p11),
  .m_egr_tvalid    (m_egr_tvalid),
  .m_egr_tready    (m_egr_tready),
  .m_egr_tdata     (m_egr_tdata),
  .m_egr_tlast     (m_egr_tlast),
  .m_egr_tdest     (m_egr_tdest),
  .m_egr_tuser     (m_egr_tuser),
  .m_rej_tvalid    (m_rej_tvalid),
  .m_rej_tready    (m_rej_tready),
  .m_rej_tdata     (m_rej_tdata),
  .m_rej_tlast     (m_rej_tlast),
  .is_order        (is_order),
  .verdict_at      (verdict_at),
  .accept_p11      (accept_p11),
  .verdict         (verdict),
  .context_empty   (context_empty),
  .context_full    (context_full),
  .egr_push        (egr_push),
  .egr_full        (egr_full),
  .rej_push        (rej_push),
  .rej_full        (rej_full),
  .bank_push       (bank_push),
  .bank_full       (bank_full),
  .ntc_count       (ntc_count),
  .first_valid     (first_valid),
  .second_valid    (second_valid),
  .first_lost      (first_lost),
  .second_lost     (second_lost),
  .write_bank      (write_bank),
  .read_bank       (read_bank),
  .bank_count_0    (bank_count[0]),
  .bank_count_1    (bank_count[1]),
  .entry_at        (entry_at),
  .event_at        (event_at),
  .garbage_at      (garbage_at),
  .clean_at        (clean_at),
  .ctl_at          (ctl_at),
  .alarm_p11       (alarm_p11),
  .cancel_push_p11 (cancel_push_p11),
  .cancel_order_push (cancel_order_push),
  .cancel_full     (cancel_full),
  .cancel_order_full (cancel_order_full),
  .sanitizer_p10   (sanitizer_line[SANITIZER_W-1-:SUR_REASON_W]),
  .accept          (accept)
);
