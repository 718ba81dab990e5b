// Checks and effect of one execution report on one view of its record
//
// We work out the alarm of the report, its detail word and the record it
// would leave, on a record and pending word that the caller has already
// brought up to date. The caller runs two of these, one on the view as it
// stands and one with the operation at P10 applied.
module sur_wot_evcheck (
  kind,
  found,
  handle,
  token_gen,
  session,
  word2,
  leaves,
  qty,
  exec_id,
  gate,
  amount,
  rec_dbe,
  xid_hit,
  xid_dbe,
  rec,
  pend,
  taken,
  reason,
  detail,
  used,
  close,
  rec_we,
  new_rec,
  pend_clear
);

  `include "sur_defs.vh"
  `include "sur_report_close.vh"

  parameter PEND_W = 17;

  localparam PEND_VALID = 0;
  localparam PEND_REPLACE = 1;
  localparam PEND_LINK = 2;

  input [SUR_OP_W-1:0] kind;
  input found;
  input [SUR_HANDLE_W-1:0] handle;
  input [SUR_GEN_W-1:0] token_gen;
  input [7:0] session;
  input [31:0] word2;
  input [SUR_QTY_W-1:0] leaves;
  input [SUR_QTY_W-1:0] qty;
  input [SUR_EXECID_W-1:0] exec_id;
  input gate;
  input [SUR_NOTIONAL_W-1:0] amount;
  input rec_dbe;
  input xid_hit;
  input xid_dbe;
  input [SUR_ORD_W-1:0] rec;
  input [PEND_W-1:0] pend;
  input taken;
  output reg [SUR_REASON_W-1:0] reason;
  output reg [31:0] detail;
  output used;
  output close;
  output rec_we;
  output reg [SUR_ORD_W-1:0] new_rec;
  output pend_clear;

  // kinds
  wire is_ack = (kind == SUR_OP_EV_ACK);
  wire is_fill = (kind == SUR_OP_EV_FILL);
  wire is_end = (kind == SUR_OP_EV_CANCEL_ACK) | (kind == SUR_OP_EV_UNSOL_CANCEL) | (kind == SUR_OP_EV_EXCH_REJECT);
  wire is_repl_close = (kind == SUR_OP_EV_REPL_CLOSE);
  wire is_repl_set = (kind == SUR_OP_EV_REPL_SET);
  wire is_repl_reject = (kind == SUR_OP_EV_REPL_REJECT);
  wire is_cancel_rej = (kind == SUR_OP_EV_CANCEL_REJ);
  wire is_restore = (kind == SUR_OP_EV_REPL_RESTORE);
  wire uses_filter = ~is_repl_set & ~is_restore;

  // record as software sees it
  wire [SUR_STATE_W-1:0] rec_state = rec[SUR_ORD_STATE+:SUR_STATE_W];
  wire [SUR_GEN_W-1:0] rec_gen = rec[SUR_ORD_GEN+:SUR_GEN_W];
  wire [SUR_QTY_W-1:0] rec_leaves = rec[SUR_ORD_LEAVES+:SUR_QTY_W];
  wire flag = rec[SUR_ORD_REPLACEMENT];
  wire pend_cancel = pend[PEND_VALID] & ~pend[PEND_REPLACE];
  wire pend_replace = pend[PEND_VALID] & pend[PEND_REPLACE];
  wire [SUR_STATE_W-1:0] state = pend_replace ? SUR_ST_REPLACE_SENT : pend_cancel ? SUR_ST_CANCEL_SENT : rec_state;
  wire [SUR_HANDLE_W-1:0] link = pend_replace ? pend[PEND_LINK+:SUR_HANDLE_W] : rec[SUR_ORD_LINK+:SUR_HANDLE_W];
  wire live = (rec_state != SUR_ST_FREE);
  wire gen_ok = (rec_gen == token_gen);
  wire sent_r = (state == SUR_ST_SENT) & flag;

  // checks
  wire early = taken & gen_ok;
  wire id_bad;
  wire mismatch;
  wire over = is_fill & (qty > rec_leaves);
  wire [SUR_QTY_W-1:0] fill_left = rec_leaves - qty;
  wire leaves_bad;
  wire duplicate;
  wire state_bad;
  wire closing;

  assign id_bad = is_repl_close ? (word2[SUR_HANDLE_W-1:0] != link)
                : (is_repl_set | is_repl_reject) ? (qty != rec[SUR_ORD_CLORDID +: 32])
                : (word2 != rec[SUR_ORD_CLORDID +: 32]);
  assign mismatch = (session != {{(8 - SUR_SESSION_W) {1'b0}}, rec[SUR_ORD_SESSION+:SUR_SESSION_W]}) | id_bad;

  assign leaves_bad = ((is_ack | is_cancel_rej) & (leaves != rec_leaves))
                    | (is_fill & ~over & (leaves != fill_left))
                    | (is_end & (leaves != {SUR_QTY_W{1'b0}}))
                    | (is_repl_set & (leaves > rec_leaves));

  assign duplicate = (exec_id == rec[SUR_ORD_EXEC_ID+:SUR_EXECID_W]) | (uses_filter & xid_hit);

  assign state_bad = ((is_ack | is_fill | is_end) & sent_r)
                   | (is_ack & (state == SUR_ST_WORKING))
                   | (is_repl_close & (state != SUR_ST_REPLACE_SENT))
                   | ((is_repl_set | is_repl_reject) & ~sent_r);

  assign closing = report_closes(kind, qty, leaves, rec_leaves);

  always @* begin
    reason = SUR_RSN_NONE;
    detail = 32'd0;
    if (is_restore) reason = SUR_RSN_NONE;
    else if (rec_dbe) reason = SUR_RSN_ECC_DOUBLE;
    else if (~found | ~live | early) reason = SUR_RSN_EV_UNKNOWN;
    else if (~gen_ok) begin
      reason = SUR_RSN_EV_STALE;
      detail = {rec_gen, handle};
    end else if (uses_filter & xid_dbe) reason = SUR_RSN_ECC_DOUBLE;
    else if (mismatch) begin
      reason = SUR_RSN_EV_MISMATCH;
      detail = rec[SUR_ORD_CLORDID+:32];
    end else if (leaves_bad) begin
      reason = SUR_RSN_EV_LEAVES;
      detail = rec_leaves;
    end else if (duplicate) begin
      reason = SUR_RSN_EV_DUP_EXEC;
      detail = exec_id;
    end else if (state_bad) begin
      reason = SUR_RSN_EV_STATE;
      detail = {28'd0, flag, state};
    end else if (over) begin
      reason = SUR_RSN_EV_OVERFILL;
      detail = rec_leaves;
    end
  end

  assign used = ~is_restore & found & ~rec_dbe & live & gen_ok & ~early;

  // Effect, applied only when the report commits. A restore also needs the
  // original's generation, because once the replacement is closed its handle
  // can be taken again and linked from a newer order on the original's handle.
  wire restore_ok = is_restore & found & ~rec_dbe & gen_ok & pend_replace & (link == word2[SUR_HANDLE_W-1:0]);
  wire back_to_work = is_cancel_rej & ~gate & pend_cancel;

  assign close      = ~is_restore & closing;
  assign rec_we     = (is_restore ? restore_ok : ~(is_cancel_rej & gate));
  assign pend_clear = restore_ok | back_to_work | close;

  always @* begin
    new_rec                             = rec;
    new_rec[SUR_ORD_LINK+:SUR_HANDLE_W] = link;
    if (!is_restore) new_rec[SUR_ORD_EXEC_ID+:SUR_EXECID_W] = exec_id;
    if (close) begin
      new_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_FREE;
      new_rec[SUR_ORD_GEN+:SUR_GEN_W]     = rec_gen + {{(SUR_GEN_W - 1) {1'b0}}, 1'b1};
    end else if (is_fill) begin
      new_rec[SUR_ORD_LEAVES+:SUR_QTY_W]        = fill_left;
      new_rec[SUR_ORD_RESERVED+:SUR_NOTIONAL_W] = rec[SUR_ORD_RESERVED+:SUR_NOTIONAL_W] - amount;
      if (!pend[PEND_VALID]) new_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_WORKING;
    end else if (is_ack) begin
      if (!pend[PEND_VALID]) new_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_WORKING;
    end else if (is_repl_set) begin
      new_rec[SUR_ORD_LEAVES+:SUR_QTY_W]        = leaves;
      new_rec[SUR_ORD_RESERVED+:SUR_NOTIONAL_W] = amount;
      new_rec[SUR_ORD_REPLACEMENT]              = 1'b0;
      new_rec[SUR_ORD_STATE+:SUR_STATE_W]       = SUR_ST_WORKING;
    end else if (back_to_work | restore_ok) begin
      new_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_WORKING;
    end
  end

endmodule
