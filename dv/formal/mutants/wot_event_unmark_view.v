// Unmark flag of sur_wot_event as sur_wsh reads it, with an event at P10 only
module wot_event_unmark_view (
  clk,
  rst_n,
  c_valid,
  c_kind,
  c_found,
  c_handle,
  c_token_gen,
  c_session,
  c_word2,
  c_leaves,
  c_qty,
  c_exec_id,
  c_gate,
  c_amount,
  c_dbe,
  xid_hit_p9,
  xid_dbe_p9,
  c_rec,
  c_pend,
  c_taken,
  a_rec,
  a_pend,
  a_taken,
  ev_leaves_p9,
  ev_reserved_p9,
  l_valid,
  l_kind,
  vdt_commit_p11,
  d_event,
  d_reason,
  d_fail,
  d_detail,
  d_used,
  d_dbe,
  d_close,
  d_unmark_seen,
  d_rec_we,
  d_rec,
  d_pend_clear,
  d_v_close,
  d_v_rec_we,
  d_v_rec,
  d_v_pend_clear
);

  `include "sur_defs.vh"

  localparam PEND_W = 2 + SUR_HANDLE_W;

  input clk;
  input rst_n;
  input c_valid;
  input [SUR_OP_W-1:0] c_kind;
  input c_found;
  input [SUR_HANDLE_W-1:0] c_handle;
  input [SUR_GEN_W-1:0] c_token_gen;
  input [7:0] c_session;
  input [31:0] c_word2;
  input [SUR_QTY_W-1:0] c_leaves;
  input [SUR_QTY_W-1:0] c_qty;
  input [SUR_EXECID_W-1:0] c_exec_id;
  input c_gate;
  input [SUR_NOTIONAL_W-1:0] c_amount;
  input c_dbe;
  input [1:0] xid_hit_p9;
  input xid_dbe_p9;
  input [SUR_ORD_W-1:0] c_rec;
  input [PEND_W-1:0] c_pend;
  input c_taken;
  input [2*SUR_ORD_W-1:0] a_rec;
  input [2*PEND_W-1:0] a_pend;
  input [1:0] a_taken;
  output [2*SUR_QTY_W-1:0] ev_leaves_p9;
  output [2*SUR_NOTIONAL_W-1:0] ev_reserved_p9;
  input l_valid;
  input [SUR_OP_W-1:0] l_kind;
  input vdt_commit_p11;
  output d_event;
  output [SUR_REASON_W-1:0] d_reason;
  output d_fail;
  output [31:0] d_detail;
  output d_used;
  output d_dbe;
  output d_close;
  output d_unmark_seen;
  output d_rec_we;
  output [SUR_ORD_W-1:0] d_rec;
  output d_pend_clear;
  output [1:0] d_v_close;
  output [1:0] d_v_rec_we;
  output [2*SUR_ORD_W-1:0] d_v_rec;
  output [1:0] d_v_pend_clear;

  wire d_unmark;

  sur_wot_event #(
      .PEND_W(PEND_W)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .c_valid(c_valid),
      .c_kind(c_kind),
      .c_found(c_found),
      .c_handle(c_handle),
      .c_token_gen(c_token_gen),
      .c_session(c_session),
      .c_word2(c_word2),
      .c_leaves(c_leaves),
      .c_qty(c_qty),
      .c_exec_id(c_exec_id),
      .c_gate(c_gate),
      .c_amount(c_amount),
      .c_dbe(c_dbe),
      .xid_hit_p9(xid_hit_p9),
      .xid_dbe_p9(xid_dbe_p9),
      .c_rec(c_rec),
      .c_pend(c_pend),
      .c_taken(c_taken),
      .a_rec(a_rec),
      .a_pend(a_pend),
      .a_taken(a_taken),
      .ev_leaves_p9(ev_leaves_p9),
      .ev_reserved_p9(ev_reserved_p9),
      .l_valid(l_valid),
      .l_kind(l_kind),
      .vdt_commit_p11(vdt_commit_p11),
      .d_event(d_event),
      .d_reason(d_reason),
      .d_fail(d_fail),
      .d_detail(d_detail),
      .d_used(d_used),
      .d_dbe(d_dbe),
      .d_close(d_close),
      .d_unmark(d_unmark),
      .d_rec_we(d_rec_we),
      .d_rec(d_rec),
      .d_pend_clear(d_pend_clear),
      .d_v_close(d_v_close),
      .d_v_rec_we(d_v_rec_we),
      .d_v_rec(d_v_rec),
      .d_v_pend_clear(d_v_pend_clear)
  );

  assign d_unmark_seen = d_event ? d_unmark : 1'b0;

endmodule
