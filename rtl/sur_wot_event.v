// Execution reports at P9 and P10
//
// A report is checked at P9 on its view as it stands and on the view with
// the operation at P10 applied, and both outcomes are registered. At P10 the
// commit of that operation, now at P11, picks one, so the decision loop stays
// a register and a mux. What an event at P10 writes itself hangs on the
// commit at P11, so the applied view comes in two copies, one for each
// outcome there, and we pick between their checks only at the end of P9.
// The second operation of a replace reject acts only when the first one
// committed, which we keep in a register.
module sur_wot_event (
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
  d_unmark,
  d_rec_we,
  d_rec,
  d_pend_clear,
  d_v_close,
  d_v_rec_we,
  d_v_rec,
  d_v_pend_clear
);

  `include "sur_defs.vh"

  parameter PEND_W = 17;

  input clk;
  input rst_n;

  // P9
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
  // applied view, one copy per outcome of the commit at P11
  input [2*SUR_ORD_W-1:0] a_rec;
  input [2*PEND_W-1:0] a_pend;
  input [1:0] a_taken;
  output [2*SUR_QTY_W-1:0] ev_leaves_p9;
  output [2*SUR_NOTIONAL_W-1:0] ev_reserved_p9;

  // P11, the operation ahead
  input l_valid;
  input [SUR_OP_W-1:0] l_kind;
  input vdt_commit_p11;

  // P10
  output d_event;
  output [SUR_REASON_W-1:0] d_reason;
  output d_fail;
  output [31:0] d_detail;
  output d_used;
  output d_dbe;
  output d_close;
  output d_unmark;
  output d_rec_we;
  output [SUR_ORD_W-1:0] d_rec;
  output d_pend_clear;

  // the writes of the event at P10, one version per outcome at P11
  output [1:0] d_v_close;
  output [1:0] d_v_rec_we;
  output [2*SUR_ORD_W-1:0] d_v_rec;
  output [1:0] d_v_pend_clear;

  function is_report;
    input [SUR_OP_W-1:0] kind;
    is_report = (kind >= SUR_OP_EV_ACK) && (kind <= SUR_OP_EV_UNSOL_CANCEL);
  endfunction

  wire                    c_event = c_valid & (is_report(c_kind) | (c_kind == SUR_OP_EV_REPL_RESTORE));
  wire                    c_filter = (c_kind != SUR_OP_EV_REPL_SET) & (c_kind != SUR_OP_EV_REPL_RESTORE);

  // both versions
  wire [SUR_REASON_W-1:0] v_reason                                                                       [0:1];
  wire [            31:0] v_detail                                                                       [0:1];
  wire [             1:0] v_used;
  wire [             1:0] v_close;
  wire [             1:0] v_rec_we;
  wire [   SUR_ORD_W-1:0] v_rec                                                                          [0:1];
  wire [             1:0] v_pend_clear;
  wire [             1:0] v_fail;

  sur_wot_evcheck #(
      .PEND_W(PEND_W)
  ) u_as_is (
      .kind      (c_kind),
      .found     (c_found),
      .handle    (c_handle),
      .token_gen (c_token_gen),
      .session   (c_session),
      .word2     (c_word2),
      .leaves    (c_leaves),
      .qty       (c_qty),
      .exec_id   (c_exec_id),
      .gate      (c_gate),
      .amount    (c_amount),
      .rec_dbe   (c_dbe),
      .xid_hit   (xid_hit_p9[0]),
      .xid_dbe   (xid_dbe_p9),
      .rec       (c_rec),
      .pend      (c_pend),
      .taken     (c_taken),
      .reason    (v_reason[0]),
      .detail    (v_detail[0]),
      .used      (v_used[0]),
      .close     (v_close[0]),
      .rec_we    (v_rec_we[0]),
      .new_rec   (v_rec[0]),
      .pend_clear(v_pend_clear[0])
  );

  // outcome of the commit at P11 in this cycle
  wire                    pick = l_valid & vdt_commit_p11;

  wire [SUR_REASON_W-1:0] w_reason                        [0:1];
  wire [            31:0] w_detail                        [0:1];
  wire [             1:0] w_used;
  wire [             1:0] w_close;
  wire [             1:0] w_rec_we;
  wire [   SUR_ORD_W-1:0] w_rec                           [0:1];
  wire [             1:0] w_pend_clear;

  genvar v;
  generate
    for (v = 0; v < 2; v = v + 1) begin : gen_applied
      sur_wot_evcheck #(
          .PEND_W(PEND_W)
      ) u_check (
          .kind      (c_kind),
          .found     (c_found),
          .handle    (c_handle),
          .token_gen (c_token_gen),
          .session   (c_session),
          .word2     (c_word2),
          .leaves    (c_leaves),
          .qty       (c_qty),
          .exec_id   (c_exec_id),
          .gate      (c_gate),
          .amount    (c_amount),
          .rec_dbe   (c_dbe),
          .xid_hit   (xid_hit_p9[1]),
          .xid_dbe   (xid_dbe_p9),
          .rec       (a_rec[v*SUR_ORD_W+:SUR_ORD_W]),
          .pend      (a_pend[v*PEND_W+:PEND_W]),
          .taken     (a_taken[v]),
          .reason    (w_reason[v]),
          .detail    (w_detail[v]),
          .used      (w_used[v]),
          .close     (w_close[v]),
          .rec_we    (w_rec_we[v]),
          .new_rec   (w_rec[v]),
          .pend_clear(w_pend_clear[v])
      );
    end
  endgenerate

  assign v_reason[1]     = pick ? w_reason[1] : w_reason[0];
  assign v_detail[1]     = pick ? w_detail[1] : w_detail[0];
  assign v_used[1]       = pick ? w_used[1] : w_used[0];
  assign v_close[1]      = pick ? w_close[1] : w_close[0];
  assign v_rec_we[1]     = pick ? w_rec_we[1] : w_rec_we[0];
  assign v_rec[1]        = pick ? w_rec[1] : w_rec[0];
  assign v_pend_clear[1] = pick ? w_pend_clear[1] : w_pend_clear[0];

  // EV_OVERFILL is applied with its alarm, so it does not fail the event
  function fails;
    input [SUR_REASON_W-1:0] reason;
    fails = (reason != SUR_RSN_NONE) && (reason != SUR_RSN_EV_OVERFILL);
  endfunction

  // fail flags of the two applied copies
  wire [1:0] w_fail;

  assign w_fail[0] = fails(w_reason[0]);
  assign w_fail[1] = fails(w_reason[1]);
  assign v_fail[0] = fails(v_reason[0]);
  assign v_fail[1] = pick ? w_fail[1] : w_fail[0];

  // what sur_exp needs at P9
  wire [SUR_QTY_W-1:0] a_leaves = pick ? a_rec[SUR_ORD_W+SUR_ORD_LEAVES+:SUR_QTY_W] : a_rec[SUR_ORD_LEAVES+:SUR_QTY_W];
  wire [SUR_NOTIONAL_W-1:0] a_reserved = pick ? a_rec[SUR_ORD_W+SUR_ORD_RESERVED+:SUR_NOTIONAL_W]
                                              : a_rec[SUR_ORD_RESERVED+:SUR_NOTIONAL_W];

  assign ev_leaves_p9   = {a_leaves, c_rec[SUR_ORD_LEAVES+:SUR_QTY_W]};
  assign ev_reserved_p9 = {a_reserved, c_rec[SUR_ORD_RESERVED+:SUR_NOTIONAL_W]};

  // P9 to P10
  reg                    event_q;
  reg                    restore_q;
  reg                    gate_q;
  reg                    dbe_q;
  reg [SUR_REASON_W-1:0] reason_q      [0:1];
  reg [             1:0] fail_q;
  reg [            31:0] detail_q      [0:1];
  reg [             1:0] used_q;
  reg [             1:0] close_q;
  reg [             1:0] rec_we_q;
  reg [   SUR_ORD_W-1:0] rec_q         [0:1];
  reg [             1:0] pend_clear_q;
  reg                    reject_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q      <= 1'b0;
      restore_q    <= 1'b0;
      gate_q       <= 1'b0;
      dbe_q        <= 1'b0;
      reason_q[0]  <= SUR_RSN_NONE;
      reason_q[1]  <= SUR_RSN_NONE;
      fail_q       <= 2'b00;
      used_q       <= 2'b00;
      close_q      <= 2'b00;
      rec_we_q     <= 2'b00;
      pend_clear_q <= 2'b00;
    end else begin
      event_q      <= c_event;
      restore_q    <= c_event & (c_kind == SUR_OP_EV_REPL_RESTORE);
      gate_q       <= c_event & (c_kind == SUR_OP_EV_CANCEL_REJ) & c_gate;
      dbe_q        <= c_event & c_filter & xid_dbe_p9;
      reason_q[0]  <= c_event ? v_reason[0] : SUR_RSN_NONE;
      reason_q[1]  <= c_event ? v_reason[1] : SUR_RSN_NONE;
      fail_q       <= {2{c_event}} & v_fail;
      used_q       <= {2{c_event}} & v_used;
      close_q      <= {2{c_event}} & v_close & ~v_fail;
      rec_we_q     <= {2{c_event}} & v_rec_we & ~v_fail;
      pend_clear_q <= {2{c_event}} & v_pend_clear & ~v_fail;
    end
  end

  always @(posedge clk) begin
    detail_q[0] <= v_detail[0];
    detail_q[1] <= v_detail[1];
    rec_q[0]    <= v_rec[0];
    rec_q[1]    <= v_rec[1];
  end

  // commit of the last replace reject, read by its second operation
  wire l_reject = l_valid & (l_kind == SUR_OP_EV_REPL_REJECT);
  wire reject_done = l_reject ? vdt_commit_p11 : reject_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reject_done_q <= 1'b0;
    else if (l_reject) reject_done_q <= vdt_commit_p11;
  end

  // P10: the operation ahead picks the version. A restore acts only after
  // its reject, and when that reject is at P11 its outcome is the pick.
  wire       act = ~restore_q | reject_done;
  wire [1:0] act_v = {~restore_q | (l_reject | reject_done_q), ~restore_q | (~l_reject & reject_done_q)};

  assign d_v_close      = close_q;
  assign d_v_rec_we     = rec_we_q & act_v;
  assign d_v_rec        = {rec_q[1], rec_q[0]};
  assign d_v_pend_clear = pend_clear_q & act_v;

  assign d_event        = event_q;
  assign d_reason       = pick ? reason_q[1] : reason_q[0];
  assign d_fail         = pick ? fail_q[1] : fail_q[0];
  assign d_detail       = pick ? detail_q[1] : detail_q[0];
  assign d_used         = pick ? used_q[1] : used_q[0];
  assign d_dbe          = dbe_q;
  assign d_close        = pick ? close_q[1] : close_q[0];
  assign d_unmark       = gate_q & ~d_fail;
  assign d_rec_we       = (pick ? rec_we_q[1] : rec_we_q[0]) & act;
  assign d_rec          = pick ? rec_q[1] : rec_q[0];
  assign d_pend_clear   = (pick ? pend_clear_q[1] : pend_clear_q[0]) & act;

endmodule
