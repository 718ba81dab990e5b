// Whether an execution report closes its order when applied, from the fill
// quantity and event leaves it carries and the leaves of the record it meets
function report_closes;
  input [SUR_OP_W-1:0] report_kind;
  input [SUR_QTY_W-1:0] report_qty;
  input [SUR_QTY_W-1:0] report_leaves;
  input [SUR_QTY_W-1:0] record_leaves;
  report_closes = ((report_kind == SUR_OP_EV_FILL) && (report_qty >= record_leaves))
               || (report_kind == SUR_OP_EV_CANCEL_ACK) || (report_kind == SUR_OP_EV_UNSOL_CANCEL)
               || (report_kind == SUR_OP_EV_EXCH_REJECT) || (report_kind == SUR_OP_EV_REPL_CLOSE)
               || (report_kind == SUR_OP_EV_REPL_REJECT)
               || ((report_kind == SUR_OP_EV_REPL_SET) && (report_leaves == {SUR_QTY_W{1'b0}}));
endfunction
