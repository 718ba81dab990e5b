// Top-level tests of the event reconciler
`ifndef SUR_TB_TESTS_EVT_SVH
`define SUR_TB_TESTS_EVT_SVH

// One order the test created, with the token the gate gave it
class sur_evt_order;
  sur_order_fields fields;
  bit [31:0]       token;

  function int handle();
    return token[14:0];
  endfunction
endclass

// Directed event stimulus with its own log of alarms and egress beats, so that a test can check
// outcomes worked out by hand on top of the model
virtual class sur_evt_test extends sur_test;
  bit [31:0]  next_exec;
  bit [127:0] alarm_log[$];
  bit [127:0] reject_log[$];
  sur_egr_obs egress_log[$];
  bit [255:0] events_sent[$];
  longint     evt_cycles[$];
  bit         logging;

  function new(sur_env env);
    super.new(env);
    next_exec = 32'h0001_0000;
    logging   = 1'b0;
  endfunction

  // port log

  task start_log();
    if (logging)
      return;
    logging = 1'b1;
    fork
      watch();
    join_none
  endtask

  task watch();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n !== 1'b1) begin
        if (env.vif.s_evt_tready === 1'b1 || env.vif.s_ord_tready === 1'b1)
          error($sformatf("[%0d] a stream input is ready while rst_n is low", env.vif.cycle));
        continue;
      end
      if (env.vif.m_rej_tvalid === 1'b1 && env.vif.m_rej_tready === 1'b1 &&
          env.vif.m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_ALARM)
        alarm_log.push_back(env.vif.m_rej_tdata);
      if (env.vif.m_rej_tvalid === 1'b1 && env.vif.m_rej_tready === 1'b1 &&
          env.vif.m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT)
        reject_log.push_back(env.vif.m_rej_tdata);
      if (env.vif.m_egr_tvalid === 1'b1 && env.vif.m_egr_tready === 1'b1) begin
        sur_egr_obs beat = new();
        beat.data  = env.vif.m_egr_tdata;
        beat.dest  = env.vif.m_egr_tdest;
        beat.stamp = env.vif.m_egr_tuser;
        beat.cycle = longint'(env.vif.cycle);
        egress_log.push_back(beat);
      end
      if (env.vif.s_evt_tvalid === 1'b1 && env.vif.s_evt_tready === 1'b1)
        evt_cycles.push_back(longint'(env.vif.cycle));
    end
  endtask

  // tables: groups 1 and 3 REJECT_NEW, 2 CANCEL_OLD; symbols at 10.00 with a 10% collar

  task evt_setup(int symbols = 16, int first_account = 40, int accounts = 0);
    env.axil.max_delay = 0;
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.put_group(2, SUR_POLICY_CANCEL_OLD);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.simple_account(11, 1, 1);
    env.simple_account(12, 1, 1);
    env.simple_account(21, 2, 1);
    env.simple_account(22, 2, 1);
    for (int a = 0; a < accounts; a++)
      env.simple_account(first_account + a, 3, 1);
    for (int s = 0; s < symbols; s++)
      env.simple_symbol(400 + s, 0, 0, 10_000_000, 1000);
    env.axil.max_delay = 3;
    env.wait_quiet();
    start_log();
  endtask

  function sur_order_fields buy(int account, int symbol, int qty = 100, longint price = 10_000_000);
    return env.order(account % 16, account, symbol, 1'b0, qty, price);
  endfunction

  function sur_order_fields sell(int account, int symbol, int qty = 100, longint price = 10_000_000);
    return env.order(account % 16, account, symbol, 1'b1, qty, price);
  endfunction

  // Sends a request, waits for its verdict and keeps the token of an accepted one
  task place(sur_order_fields fields, int reason, string note, output sur_evt_order order);
    bit [67:0] key;
    order = new();
    order.fields = fields;
    order.token  = '0;
    expect_order(fields, reason, note);
    env.wait_quiet();
    key = env.model.index_key(fields.session, fields.clordid);
    if (reason == SUR_RSN_NONE && fields.msg != SUR_MSG_CANCEL) begin
      if (env.model.index_map.exists(key))
        order.token = env.model.token_of(env.model.index_map[key]);
      else
        error($sformatf("%s: the model holds no order with ID 0x%0h", note, fields.clordid));
    end
  endtask

  // State stamp of the verdict of a request, from the port logs, or -1 before it left
  function longint stamp_of(sur_order_fields fields);
    for (int i = egress_log.size() - 1; i >= 0; i--)
      if (egress_log[i].data[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL &&
          egress_log[i].data[SUR_G_CLORDID_LO +: 32] == fields.clordid[31:0] && egress_log[i].dest == fields.session)
        return egress_log[i].stamp;
    for (int i = reject_log.size() - 1; i >= 0; i--)
      if (reject_log[i][SUR_R_CLORDID +: 64] == fields.clordid && reject_log[i][SUR_R_SESSION +: 4] == fields.session)
        return reject_log[i][SUR_R_STAMP +: 32];
    return -1;
  endfunction

  // event beats

  function bit [255:0] beat(bit [7:0] kind, bit [3:0] session, bit [31:0] token, bit [31:0] word2,
                            bit [31:0] leaves, bit [63:0] price = 0, bit [31:0] word6 = 0);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]       = kind;
    data[SUR_E_SESSION +: 8]    = session;
    data[SUR_E_TOKEN +: 32]     = token;
    data[SUR_E_TOKEN2 +: 32]    = word2;
    data[SUR_E_LEAVES +: 32]    = leaves;
    data[SUR_E_PRICE +: 64]     = price;
    data[SUR_E_FILL_QTY +: 32]  = word6;
    data[SUR_E_EXEC_ID +: 32]   = next_exec;
    next_exec++;
    return data;
  endfunction

  function bit [255:0] report(bit [7:0] kind, sur_evt_order order, int leaves);
    return beat(kind, order.fields.session, order.token, order.fields.clordid[31:0], leaves);
  endfunction

  function bit [255:0] fill(sur_evt_order order, int qty, int leaves, longint price = 0);
    if (price == 0)
      price = order.fields.price;
    return beat(SUR_EV_FILL, order.fields.session, order.token, order.fields.clordid[31:0], leaves, price, qty);
  endfunction

  function bit [255:0] cancel_reject(sur_evt_order order, int leaves, bit gate);
    bit [255:0] data = report(SUR_EV_CANCEL_REJ, order, leaves);
    data[SUR_E_SYMBOL] = gate;
    return data;
  endfunction

  function bit [255:0] replace_ack(sur_evt_order original, sur_evt_order replacement, int leaves);
    return beat(SUR_EV_REPLACE_ACK, original.fields.session, original.token, replacement.token, leaves, 0,
                replacement.fields.clordid[31:0]);
  endfunction

  function bit [255:0] replace_reject(sur_evt_order original, sur_evt_order replacement);
    return beat(SUR_EV_REPLACE_REJ, replacement.fields.session, replacement.token, original.token, 0, 0,
                replacement.fields.clordid[31:0]);
  endfunction

  function bit [255:0] ref_price(int symbol, longint price);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]    = SUR_EV_REF_PRICE;
    data[SUR_E_SYMBOL +: 16] = symbol;
    data[SUR_E_PRICE +: 64]  = price;
    return data;
  endfunction

  // delivery

  task post(bit [255:0] data, bit last = 1'b1, bit error_bit = 1'b0);
    events_sent.push_back(data);
    env.send_event(data, last, error_bit);
  endtask

  task events_taken(int limit = 4000);
    int waited = 0;
    while (env.edrv.queued > 0 && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
    // a port that takes nothing ends the run, since every later step would wait on it
    if (env.edrv.queued > 0) begin
      error($sformatf("%0d event beats not taken within %0d cycles", env.edrv.queued, limit));
      env.finish();
    end
  endtask

  // Every event taken, launched and its alarm on the reject stream
  task settle();
    events_taken();
    env.wait_cycles(48);
    env.wait_quiet();
  endtask

  task deliver(bit [255:0] data);
    post(data);
    settle();
  endtask

  // hand-worked outcomes

  // The alarms since the last call, against a list of codes (0 ends the list) and detail words
  task expect_alarms(string what, bit [7:0] codes[$], bit [31:0] details[$] = {}, bit check_detail = 1'b1);
    settle();
    if (alarm_log.size() != codes.size()) begin
      string seen = "";
      foreach (alarm_log[i])
        seen = {seen, " ", sur_reason_name(alarm_log[i][SUR_R_REASON +: 8])};
      error($sformatf("%s: %0d alarms (%s ), expected %0d", what, alarm_log.size(), seen, codes.size()));
    end else begin
      foreach (codes[i]) begin
        bit [7:0]  code   = alarm_log[i][SUR_R_REASON +: 8];
        bit [31:0] detail = alarm_log[i][SUR_R_DETAIL +: 32];
        if (code != codes[i])
          error($sformatf("%s: alarm %0d is %s, expected %s", what, i, sur_reason_name(code),
                          sur_reason_name(codes[i])));
        else if (check_detail && i < details.size() && detail != details[i])
          error($sformatf("%s: %s detail 0x%08h, expected 0x%08h", what, sur_reason_name(code), detail, details[i]));
      end
    end
    alarm_log.delete();
  endtask

  task expect_none(string what);
    bit [7:0] none[$];
    expect_alarms(what, none);
  endtask

  task expect_one(string what, bit [7:0] code, bit [31:0] detail);
    expect_alarms(what, '{code}, '{detail});
  endtask

  task order_state(sur_evt_order order, bit [2:0] state, string what);
    sur_cmd cmd;
    env.table_read(SUR_TID_ORDER, order.handle(), cmd);
    if (cmd.read_obs[SUR_ORD_STATE +: 3] != state)
      error($sformatf("%s: handle %0d in state %0d, expected %0d", what, order.handle(),
                      cmd.read_obs[SUR_ORD_STATE +: 3], state));
  endtask

  task order_leaves(sur_evt_order order, int leaves, string what);
    sur_cmd cmd;
    env.table_read(SUR_TID_ORDER, order.handle(), cmd);
    if (cmd.read_obs[SUR_ORD_LEAVES +: 32] != leaves)
      error($sformatf("%s: handle %0d has leaves %0d, expected %0d", what, order.handle(),
                      cmd.read_obs[SUR_ORD_LEAVES +: 32], leaves));
  endtask

  // EXPOSURE of an account against worked figures; a negative figure is not checked
  task exposure_is(int account, longint open_buy, longint open_sell, longint credit, int working, string what,
                   int group = -1, bit quiet = 1'b1);
    sur_cmd cmd;
    if (quiet)
      env.wait_quiet();
    env.table_read(SUR_TID_EXPOSURE, account, cmd);
    if (open_buy >= 0 && cmd.read_obs[SUR_EXP_OPEN_BUY +: 64] != open_buy)
      error($sformatf("%s: account %0d open buy %0d, expected %0d", what, account,
                      cmd.read_obs[SUR_EXP_OPEN_BUY +: 64], open_buy));
    if (open_sell >= 0 && cmd.read_obs[SUR_EXP_OPEN_SELL +: 64] != open_sell)
      error($sformatf("%s: account %0d open sell %0d, expected %0d", what, account,
                      cmd.read_obs[SUR_EXP_OPEN_SELL +: 64], open_sell));
    if (credit >= 0 && cmd.read_obs[SUR_EXP_CREDIT +: 64] != credit)
      error($sformatf("%s: account %0d credit use %0d, expected %0d", what, account,
                      cmd.read_obs[SUR_EXP_CREDIT +: 64], credit));
    if (working >= 0 && cmd.read_obs[SUR_EXP_WORKING +: 16] != working)
      error($sformatf("%s: account %0d working count %0d, expected %0d", what, account,
                      cmd.read_obs[SUR_EXP_WORKING +: 16], working));
    if (group >= 0 && cmd.read_obs[SUR_EXP_GROUP +: 12] != group)
      error($sformatf("%s: account %0d working group %0d, expected %0d", what, account,
                      cmd.read_obs[SUR_EXP_GROUP +: 12], group));
  endtask

  task position_is(int account, int symbol, longint net, longint open_buy, longint open_sell, string what);
    sur_cmd cmd;
    env.table_read(SUR_TID_POSITION, account, cmd, symbol);
    if (longint'(cmd.read_obs[SUR_POS_NET +: 64]) != net || cmd.read_obs[SUR_POS_OPEN_BUY +: 64] != open_buy ||
        cmd.read_obs[SUR_POS_OPEN_SELL +: 64] != open_sell)
      error($sformatf("%s: position of %0d in %0d is net %0d, open buy %0d, open sell %0d; expected %0d, %0d, %0d",
                      what, account, symbol, longint'(cmd.read_obs[SUR_POS_NET +: 64]),
                      cmd.read_obs[SUR_POS_OPEN_BUY +: 64], cmd.read_obs[SUR_POS_OPEN_SELL +: 64], net, open_buy,
                      open_sell));
  endtask

  // Every account's exposure and every position the model holds, read back and compared by the
  // scoreboard, and the reservations summed over the live records
  task read_books();
    sur_cmd cmd;
    env.check_exposures();
    foreach (env.model.pos[key]) begin
      bit [27:0] pair = key;
      env.table_read(SUR_TID_POSITION, 16'(pair[13:0]), cmd, 16'(pair[27:14]));
    end
    env.wait_quiet();
    $display("[%0d] %0d positions read back", env.vif.cycle, env.model.pos.size());
  endtask
endclass

// Every cell of the two lifecycle tables, every alarm with its detail word, duplicate execution
// IDs and the two-operation replace answers
class sur_test_evt_lifecycle extends sur_evt_test;
  localparam int FREE_COL     = 0;
  localparam int SENT_COL     = 1;
  localparam int SENT_R_COL   = 2;
  localparam int WORKING_COL  = 3;
  localparam int CANCEL_COL   = 4;
  localparam int REPLACE_COL  = 5;

  sur_evt_order spare;
  int           symbol_turn;
  string        column_name[6] = '{"FREE", "SENT", "SENT R", "WORKING", "CANCEL_SENT", "REPLACE_SENT"};

  function new(sur_env env);
    super.new(env);
    symbol_turn = 0;
  endfunction

  // buys of account 11 on a rotating symbol, so that no wash side fills up
  function sur_order_fields next_buy();
    symbol_turn = (symbol_turn + 1) % 16;
    return buy(11, 400 + symbol_turn);
  endfunction

  // An order in the state of a column. For SENT R the order is the replacement and other its
  // original, for REPLACE_SENT the reverse.
  task make(int column, output sur_evt_order order, output sur_evt_order other);
    sur_evt_order original;
    sur_evt_order replacement;
    other = null;
    place(next_buy(), SUR_RSN_NONE, "new buy", order);
    if (column == SENT_COL)
      return;
    deliver(report(SUR_EV_ACK, order, 100));
    case (column)
      FREE_COL: deliver(report(SUR_EV_UNSOL_CANCEL, order, 0));
      CANCEL_COL: begin
        sur_evt_order cancel;
        place(env.cancel_of(order.fields), SUR_RSN_NONE, "cancel", cancel);
      end
      SENT_R_COL, REPLACE_COL: begin
        original = order;
        place(env.replace_of(original.fields, 100, 10_050_000), SUR_RSN_NONE, "replace", replacement);
        order = column == SENT_R_COL ? replacement : original;
        other = column == SENT_R_COL ? original : replacement;
      end
      default: ;
    endcase
    alarm_log.delete();
  endtask

  function bit [2:0] state_of(int column);
    case (column)
      FREE_COL:    return SUR_ST_FREE;
      SENT_COL:    return SUR_ST_SENT;
      SENT_R_COL:  return SUR_ST_SENT;
      WORKING_COL: return SUR_ST_WORKING;
      CANCEL_COL:  return SUR_ST_CANCEL_SENT;
      default:     return SUR_ST_REPLACE_SENT;
    endcase
  endfunction

  function bit [31:0] state_detail(int column);
    return {28'd0, column == SENT_R_COL, state_of(column)};
  endfunction

  // One event of the table on one column: the alarm it raises (0 for none) and the state after
  task check_cell(string row, int column, bit [255:0] data, sur_evt_order order, bit [7:0] code, bit [31:0] detail,
            bit [2:0] state_after);
    string    what = $sformatf("%s on %s", row, column_name[column]);
    bit [7:0] none[$];
    deliver(data);
    if (code == 0)
      expect_alarms(what, none);
    else
      expect_one(what, code, detail);
    if (column != FREE_COL)
      order_state(order, state_after, what);
  endtask

  // The single-operation rows
  task event_rows();
    sur_evt_order order;
    sur_evt_order other;
    for (int column = 0; column < 6; column++) begin
      bit live = column != FREE_COL;
      bit sent_r = column == SENT_R_COL;
      bit [2:0] state = state_of(column);
      bit [7:0] gone = SUR_RSN_EV_UNKNOWN;

      make(column, order, other);
      check_cell("ACK", column, report(SUR_EV_ACK, order, 100), order,
           !live ? gone : (sent_r || column == WORKING_COL) ? SUR_RSN_EV_STATE : 8'd0,
           !live ? 0 : state_detail(column), column == SENT_COL ? SUR_ST_WORKING : state);

      make(column, order, other);
      check_cell("FILL below the leaves", column, fill(order, 30, 70), order, !live ? gone : sent_r ? SUR_RSN_EV_STATE : 8'd0,
           !live ? 0 : state_detail(column), column == SENT_COL ? SUR_ST_WORKING : state);
      if (live && !sent_r)
        order_leaves(order, 70, "FILL below the leaves");

      make(column, order, other);
      check_cell("FILL of the leaves", column, fill(order, 100, 0), order, !live ? gone : sent_r ? SUR_RSN_EV_STATE : 8'd0,
           !live ? 0 : state_detail(column), sent_r ? state : SUR_ST_FREE);

      make(column, order, other);
      check_cell("FILL above the leaves", column, fill(order, 130, 0), order,
           !live ? gone : sent_r ? SUR_RSN_EV_STATE : SUR_RSN_EV_OVERFILL, !live ? 0 : sent_r ? state_detail(column) : 100,
           sent_r ? state : SUR_ST_FREE);

      make(column, order, other);
      check_cell("CANCEL_ACK", column, report(SUR_EV_CANCEL_ACK, order, 0), order,
           !live ? gone : sent_r ? SUR_RSN_EV_STATE : 8'd0, !live ? 0 : state_detail(column),
           sent_r ? state : SUR_ST_FREE);

      make(column, order, other);
      check_cell("UNSOL_CANCEL", column, report(SUR_EV_UNSOL_CANCEL, order, 0), order,
           !live ? gone : sent_r ? SUR_RSN_EV_STATE : 8'd0, !live ? 0 : state_detail(column),
           sent_r ? state : SUR_ST_FREE);

      make(column, order, other);
      check_cell("EXCH_REJECT", column, report(SUR_EV_EXCH_REJECT, order, 0), order,
           !live ? gone : sent_r ? SUR_RSN_EV_STATE : 8'd0, !live ? 0 : state_detail(column),
           sent_r ? state : SUR_ST_FREE);

      make(column, order, other);
      check_cell("CANCEL_REJECT", column, cancel_reject(order, 100, 1'b0), order, !live ? gone : 8'd0, 0,
           column == CANCEL_COL ? SUR_ST_WORKING : state);

      make(column, order, other);
      check_cell("CANCEL_REJECT of a gate cancel", column, cancel_reject(order, 100, 1'b1), order, !live ? gone : 8'd0, 0,
           state);
    end
  endtask

  // Operation 1 of REPLACE_ACK on the original, operation 2 on the replacement, and operation 1
  // of REPLACE_REJECT on the replacement. The operation not under test names the spare FREE handle
  // or the order's partner, so its outcome is known too.
  task replace_rows();
    sur_evt_order order;
    sur_evt_order other;
    sur_evt_order partner;
    bit [255:0]   data;
    for (int column = 0; column < 6; column++) begin
      bit       live  = column != FREE_COL;
      bit [2:0] state = state_of(column);
      string    what;

      // op 1 on the original. A new order's link is 0, so token 2 names handle 0, which is FREE.
      make(column, order, other);
      partner = column == REPLACE_COL || column == SENT_R_COL ? other : spare;
      data = replace_ack(order, partner, 100);
      what = $sformatf("REPLACE_ACK op 1 on %s", column_name[column]);
      deliver(data);
      case (column)
        FREE_COL: expect_alarms(what, '{SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_UNKNOWN}, '{0, 0});
        REPLACE_COL: begin
          expect_none(what);
          order_state(order, SUR_ST_FREE, what);
          order_state(other, SUR_ST_WORKING, what);
        end
        SENT_R_COL: begin
          // op 2 then meets the REPLACE_SENT original
          expect_alarms(what, '{SUR_RSN_EV_STATE, SUR_RSN_EV_STATE}, '{state_detail(column), SUR_ST_REPLACE_SENT});
          order_state(order, state, what);
          order_state(other, SUR_ST_REPLACE_SENT, what);
        end
        default: begin
          expect_alarms(what, '{SUR_RSN_EV_STATE, SUR_RSN_EV_UNKNOWN}, '{state_detail(column), 0});
          order_state(order, state, what);
        end
      endcase

      // op 2 on the replacement, with op 1 on the spare FREE handle
      make(column, order, other);
      data = beat(SUR_EV_REPLACE_ACK, order.fields.session, spare.token, order.token, column == FREE_COL ? 0 : 100,
                  0, order.fields.clordid[31:0]);
      what = $sformatf("REPLACE_ACK op 2 on %s", column_name[column]);
      deliver(data);
      if (!live)
        expect_alarms(what, '{SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_UNKNOWN}, '{0, 0});
      else if (column == SENT_R_COL)
        expect_alarms(what, '{SUR_RSN_EV_UNKNOWN}, '{0});
      else
        expect_alarms(what, '{SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_STATE}, '{0, state_detail(column)});
      if (live)
        order_state(order, column == SENT_R_COL ? SUR_ST_WORKING : state, what);

      // REPLACE_REJECT op 1 on the replacement
      make(column, order, other);
      partner = column == SENT_R_COL ? other : spare;
      data = replace_reject(partner, order);
      what = $sformatf("REPLACE_REJECT op 1 on %s", column_name[column]);
      deliver(data);
      if (!live)
        expect_one(what, SUR_RSN_EV_UNKNOWN, 0);
      else if (column == SENT_R_COL)
        expect_none(what);
      else
        expect_one(what, SUR_RSN_EV_STATE, state_detail(column));
      if (live)
        order_state(order, column == SENT_R_COL ? SUR_ST_FREE : state, what);
      if (column == SENT_R_COL)
        order_state(other, SUR_ST_WORKING, "REPLACE_REJECT op 2 restores the original");
    end
  endtask

  // CANCEL and REPLACE on a target in every state
  task request_rows();
    sur_evt_order order;
    sur_evt_order other;
    sur_evt_order result;
    int           expect_reason[6] = '{SUR_RSN_UNKNOWN_ORDER, SUR_RSN_NONE, SUR_RSN_ORDER_CLOSING, SUR_RSN_NONE,
                                       SUR_RSN_ORDER_CLOSING, SUR_RSN_ORDER_CLOSING};
    for (int column = 0; column < 6; column++) begin
      make(column, order, other);
      place(env.cancel_of(order.fields), expect_reason[column], $sformatf("CANCEL on %s", column_name[column]),
            result);
      if (column == SENT_COL || column == WORKING_COL)
        order_state(order, SUR_ST_CANCEL_SENT, "CANCEL accepted");
      make(column, order, other);
      place(env.replace_of(order.fields, 100, 10_020_000), expect_reason[column],
            $sformatf("REPLACE on %s", column_name[column]), result);
      if (column == SENT_COL || column == WORKING_COL)
        order_state(order, SUR_ST_REPLACE_SENT, "REPLACE accepted");
    end
  endtask

  // The checks ahead of EV_STATE, in their priority, with their detail words
  task check_rows();
    sur_evt_order order;
    sur_evt_order second;
    sur_evt_order other;
    bit [255:0]   data;
    bit [255:0]   again;

    make(WORKING_COL, order, other);
    data = report(SUR_EV_ACK, order, 100);
    data[SUR_E_SESSION +: 8] = order.fields.session ^ 4'h1;
    deliver(data);
    expect_one("ACK from another session", SUR_RSN_EV_MISMATCH, order.fields.clordid[31:0]);
    data = report(SUR_EV_ACK, order, 100);
    data[SUR_E_CLORDID_LO +: 32] = ~order.fields.clordid[31:0];
    deliver(data);
    expect_one("ACK with another client order ID", SUR_RSN_EV_MISMATCH, order.fields.clordid[31:0]);
    deliver(fill(order, 10, 80));
    expect_one("FILL with wrong leaves", SUR_RSN_EV_LEAVES, 100);
    deliver(report(SUR_EV_CANCEL_ACK, order, 5));
    expect_one("CANCEL_ACK with leaves above 0", SUR_RSN_EV_LEAVES, 100);
    deliver(cancel_reject(order, 99, 1'b0));
    expect_one("CANCEL_REJECT with wrong leaves", SUR_RSN_EV_LEAVES, 100);

    // mismatch ranks above leaves, leaves above state
    data = fill(order, 10, 80);
    data[SUR_E_SESSION +: 8] = order.fields.session ^ 4'h2;
    deliver(data);
    expect_one("FILL with wrong session and leaves", SUR_RSN_EV_MISMATCH, order.fields.clordid[31:0]);
    deliver(report(SUR_EV_ACK, order, 90));
    expect_one("ACK on WORKING with wrong leaves", SUR_RSN_EV_LEAVES, 100);

    // duplicate execution IDs: the record's last ID, the filter, and the next cycle
    data = fill(order, 10, 90);
    deliver(data);
    expect_none("first fill");
    again = data;
    again[SUR_E_LEAVES +: 32] = 80;
    deliver(again);
    expect_one("fill again with the ID of the record", SUR_RSN_EV_DUP_EXEC, data[SUR_E_EXEC_ID +: 32]);
    make(WORKING_COL, second, other);
    again = fill(second, 10, 90);
    again[SUR_E_EXEC_ID +: 32] = data[SUR_E_EXEC_ID +: 32];
    deliver(again);
    expect_one("fill of another order with an ID in the filter", SUR_RSN_EV_DUP_EXEC, data[SUR_E_EXEC_ID +: 32]);
    data  = fill(order, 10, 80);
    again = fill(second, 10, 90);
    again[SUR_E_EXEC_ID +: 32] = data[SUR_E_EXEC_ID +: 32];
    post(data);
    post(again);
    expect_one("the same ID in the next cycle", SUR_RSN_EV_DUP_EXEC, data[SUR_E_EXEC_ID +: 32]);
    order_leaves(order, 80, "first of two fills with one ID");
    order_leaves(second, 100, "second of two fills with one ID");

    // overfill: closes, releases the leaves and still counts the whole fill
    deliver(fill(second, 250, 0));
    expect_one("overfill", SUR_RSN_EV_OVERFILL, 100);
    order_state(second, SUR_ST_FREE, "overfill");

    // stale and unknown answers of a closed order at full size
    deliver(report(SUR_EV_CANCEL_ACK, second, 0));
    expect_one("cancel ack of a closed order", SUR_RSN_EV_UNKNOWN, 0);
  endtask

  // Garbage beats of every kind, each raising EV_GARBAGE with detail 0
  task garbage_rows();
    bit [255:0] data;
    bit [7:0]   codes[$];
    sur_evt_order order;
    sur_evt_order other;
    make(WORKING_COL, order, other);

    data = report(SUR_EV_ACK, order, 100);
    post(data, 1'b1, 1'b1);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = report(SUR_EV_ACK, order, 100);
    post(data, 1'b0);
    post(data, 1'b0);
    post(data, 1'b1);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = report(SUR_EV_ACK, order, 100);
    data[SUR_E_TYPE +: 8] = 8'd0;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data[SUR_E_TYPE +: 8] = 8'd10;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = report(SUR_EV_ACK, order, 100);
    data[SUR_E_SESSION +: 8] = 8'd16;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = report(SUR_EV_ACK, order, 100);
    data[SUR_E_EXEC_ID +: 32] = 0;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    post(fill(order, 0, 100));
    codes.push_back(SUR_RSN_EV_GARBAGE);
    post(fill(order, 32'h8000_0001, 100));
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = fill(order, 10, 90);
    data[SUR_E_PRICE +: 64] = 0;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    data = fill(order, 10, 90);
    data[SUR_E_PRICE +: 64] = -64'sd5;
    post(data);
    codes.push_back(SUR_RSN_EV_GARBAGE);
    post(ref_price(env.cfg.symbols, 10_000_000));
    codes.push_back(SUR_RSN_EV_GARBAGE);
    post(ref_price(400, 0));
    codes.push_back(SUR_RSN_EV_GARBAGE);
    post(ref_price(400, -64'sd10_000_000));
    codes.push_back(SUR_RSN_EV_GARBAGE);
    expect_alarms("garbage beats", codes, '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0});
    order_state(order, SUR_ST_WORKING, "after the garbage");
    order_leaves(order, 100, "after the garbage");

    // a good reference price raises nothing
    deliver(ref_price(401, 10_010_000));
    expect_none("reference price");
  endtask

  // Flips two bits of one word in the RAM model and tells the model, twice to repair it
  task double_error(bit [3:0] table_id, bit [15:0] address, output bit ok);
    int bits;
    env.wait_quiet();
    env.inject_mem(table_id, address, 4, 5, ok, bits);
    if (!ok)
      error($sformatf("no RAM path for table %0d, so no error can be injected", table_id));
    else
      env.model.inject(table_id, address, 2);
  endtask

  // ECC_DOUBLE as an event's alarm: in its own record nothing is locked, in the exposure of its
  // account the account is locked until software clears it
  task ecc_rows();
    sur_evt_order order;
    sur_evt_order other;
    sur_evt_order result;
    bit           ok;

    make(WORKING_COL, order, other);
    double_error(SUR_TID_ORDER, 16'(order.handle()), ok);
    if (!ok)
      return;
    deliver(fill(order, 10, 90));
    expect_one("fill over a double-bit error in its record", SUR_RSN_ECC_DOUBLE,
               {12'd0, SUR_TID_ORDER, 16'(order.handle())});
    double_error(SUR_TID_ORDER, 16'(order.handle()), ok);
    order_leaves(order, 100, "fill not applied");
    place(buy(11, 400), SUR_RSN_NONE, "account not locked by an error in the record", result);

    place(buy(12, 401), SUR_RSN_NONE, "order of account 12", order);
    deliver(report(SUR_EV_ACK, order, 100));
    double_error(SUR_TID_EXPOSURE, 16'd12, ok);
    deliver(fill(order, 10, 90));
    expect_one("fill over a double-bit error in the exposure", SUR_RSN_ECC_DOUBLE, {12'd0, SUR_TID_EXPOSURE, 16'd12});
    double_error(SUR_TID_EXPOSURE, 16'd12, ok);
    order_leaves(order, 100, "fill not applied");
    place(buy(12, 402), SUR_RSN_ACCOUNT_LOCKED, "account locked by the event", result);
    place(env.cancel_of(order.fields), SUR_RSN_NONE, "cancel of a locked account", result);
    env.clear_lock(12);
    env.wait_quiet();
    place(buy(12, 402), SUR_RSN_NONE, "lock cleared", result);
    exposure_is(12, -1, 0, 0, 2, "account 12 after the error");
  endtask

  // Handles reused at this size: a stale token names a live record of a later generation
  task stale_rows();
    sur_evt_order first;
    sur_evt_order order;
    sur_evt_order other;
    sur_evt_order now_live;
    int           guard = 0;

    make(FREE_COL, first, other);
    // open and close until the handle comes round again, and keep that order
    forever begin
      place(next_buy(), SUR_RSN_NONE, "filler", now_live);
      if (now_live.handle() == first.handle() || guard > 2 * env.cfg.orders)
        break;
      post(report(SUR_EV_EXCH_REJECT, now_live, 0));
      guard++;
    end
    settle();
    alarm_log.delete();
    if (now_live.handle() != first.handle()) begin
      error($sformatf("handle %0d not taken again after %0d orders", first.handle(), guard));
      return;
    end
    $display("[%0d] handle %0d taken again after %0d orders, token 0x%08h", env.vif.cycle, first.handle(), guard,
             now_live.token);
    order = new();
    order.fields = first.fields;
    order.token  = first.token;
    deliver(report(SUR_EV_ACK, order, 100));
    expect_one("ACK with a stale token", SUR_RSN_EV_STALE, now_live.token);
    deliver(fill(order, 10, 90));
    expect_one("FILL with a stale token", SUR_RSN_EV_STALE, now_live.token);
    order_state(now_live, SUR_ST_SENT, "order under the new generation");
    if (env.cfg.orders < 32768) begin
      deliver(beat(SUR_EV_ACK, 0, 32'(env.cfg.orders), 0, 100));
      expect_one("ACK of the handle ORDERS", SUR_RSN_EV_UNKNOWN, 0);
      deliver(beat(SUR_EV_CANCEL_ACK, 0, 32'h0000_7FFF, 0, 0));
      expect_one("CANCEL_ACK of the last 15-bit handle", SUR_RSN_EV_UNKNOWN, 0);
    end
  endtask

  task body();
    sur_evt_order other;
    env.reset();
    env.wait_init();
    evt_setup();
    // handle 0 is closed at once and serves as a known FREE handle
    make(FREE_COL, spare, other);
    if (spare.handle() != 0)
      error($sformatf("the first order took handle %0d, expected 0", spare.handle()));

    event_rows();
    replace_rows();
    request_rows();
    check_rows();
    garbage_rows();
    ecc_rows();
    stale_rows();
    env.wait_quiet();
    read_books();
    env.check_registers();
  endtask
endclass

// A fill that meets a replace of the same order, around the worked example
class sur_test_evt_fill_replace extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  // buy 100 at 10.00 on its own account, acked
  task working_buy(int account, int symbol, output sur_evt_order order);
    place(buy(account, symbol), SUR_RSN_NONE, "buy 100 at 10.00", order);
    deliver(report(SUR_EV_ACK, order, 100));
    alarm_log.delete();
  endtask

  // The worked example step by step, then fills of the replacement
  task worked_example();
    sur_evt_order original;
    sur_evt_order replacement;
    working_buy(40, 400, original);
    exposure_is(40, 1_000_000_000, 0, 0, 1, "buy 100 at 10.00");
    place(env.replace_of(original.fields, 100, 10_050_000), SUR_RSN_NONE, "replace to 10.05", replacement);
    exposure_is(40, 2_005_000_000, 0, 0, 2, "replace accepted");
    position_is(40, 400, 0, 200, 0, "replace accepted");
    deliver(fill(original, 40, 60));
    expect_none("fill 40 of the original");
    exposure_is(40, 1_605_000_000, 0, 400_000_000, 2, "fill 40 of the original");
    position_is(40, 400, 40, 160, 0, "fill 40 of the original");
    deliver(replace_ack(original, replacement, 60));
    expect_none("replace ack at 60");
    exposure_is(40, 603_000_000, 0, 400_000_000, 1, "replace ack at 60");
    position_is(40, 400, 40, 60, 0, "replace ack at 60");
    order_state(original, SUR_ST_FREE, "original after the replace ack");
    order_state(replacement, SUR_ST_WORKING, "replacement after the replace ack");
    order_leaves(replacement, 60, "replacement after the replace ack");

    // fills of the replacement at its own price
    deliver(fill(replacement, 20, 40));
    expect_none("fill 20 of the replacement");
    exposure_is(40, 402_000_000, 0, 601_000_000, 1, "fill 20 of the replacement");
    position_is(40, 400, 60, 40, 0, "fill 20 of the replacement");
    deliver(fill(replacement, 40, 0, 10_040_000));
    expect_none("fill of the rest");
    exposure_is(40, 0, 0, 1_002_600_000, 0, "replacement filled");
    position_is(40, 400, 100, 0, 0, "replacement filled");
  endtask

  // The fill beat offered a number of cycles after the replace packet is queued, from well
  // ahead of its launch to well after it. The replace's stamp says on which side it fell.
  task sweep(int account, int delay, bit whole, ref int early, ref int late);
    sur_evt_order    original;
    sur_evt_order    replacement;
    sur_order_fields fields;
    int unsigned     fill_op;
    int              egress_mark;
    bit              seen;
    working_buy(account, 401 + delay % 8, original);
    fill_op     = env.model.evt_count;
    egress_mark = egress_log.size();
    fields = env.replace_of(original.fields, 100, 10_050_000);
    expect_order(fields, -1, $sformatf("replace with a fill %0d cycles later", delay));
    env.wait_cycles(delay);
    post(fill(original, whole ? 100 : 40, whole ? 0 : 60));
    settle();
    seen = 1'b0;
    for (int i = egress_mark; i < egress_log.size(); i++)
      if (egress_log[i].data[SUR_G_MSG +: 8] == SUR_MSG_REPLACE) begin
        if (egress_log[i].stamp[15:0] > 16'(fill_op))
          early++;
        else
          late++;
        seen = 1'b1;
      end
    if (!whole && !seen)
      error($sformatf("replace with a fill %0d cycles later was not forwarded", delay));
    // a whole fill ahead of the replace closes the order, and the replace fails UNKNOWN_ORDER
    if (whole && !seen)
      early++;
    replacement = new();
    replacement.fields = fields;
    begin
      bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
      replacement.token = env.model.index_map.exists(key) ? env.model.token_of(env.model.index_map[key]) : '0;
    end
    if (!whole) begin
      expect_none("fill and replace");
      deliver(replace_ack(original, replacement, 60));
      expect_none("replace ack at 60");
      exposure_is(account, 603_000_000, 0, 400_000_000, 1, $sformatf("fill %0d cycles after the replace", delay));
      position_is(account, 401 + delay % 8, 40, 60, 0, $sformatf("fill %0d cycles after the replace", delay));
    end else begin
      alarm_log.delete();
      if (seen) begin
        // the original closed under its replace, and the exchange refuses the replace
        deliver(replace_reject(original, replacement));
        alarm_log.delete();
      end
      exposure_is(account, 0, 0, 1_000_000_000, 0, $sformatf("whole fill %0d cycles after the replace", delay));
      position_is(account, 401 + delay % 8, 100, 0, 0, $sformatf("whole fill %0d cycles after the replace", delay));
    end
  endtask

  // An order between the two operations of a replace ack: a cancel of the replacement queued
  // from 4 cycles after the ack to 9 cycles ahead of it. Its stamp tells where it launched against
  // the two operations.
  task between(int account, int delay, ref int ahead, ref int amid, ref int behind);
    sur_evt_order    original;
    sur_evt_order    replacement;
    sur_order_fields cancel;
    int unsigned     first_op;
    longint          stamp;
    working_buy(account, 410, original);
    place(env.replace_of(original.fields, 100, 10_050_000), SUR_RSN_NONE, "replace", replacement);
    first_op = env.model.evt_count;
    cancel   = env.cancel_of(replacement.fields);
    if (delay < 0) begin
      post(replace_ack(original, replacement, 100));
      env.wait_cycles(-delay);
      expect_order(cancel, -1, $sformatf("cancel %0d cycles after the replace ack", -delay));
    end else begin
      expect_order(cancel, -1, $sformatf("cancel %0d cycles ahead of the replace ack", delay));
      env.wait_cycles(delay);
      post(replace_ack(original, replacement, 100));
    end
    settle();
    expect_none("replace ack");
    stamp = stamp_of(cancel);
    if (stamp < 0)
      error($sformatf("no verdict seen for the cancel %0d cycles ahead of the replace ack", delay));
    else if (stamp[15:0] == 16'(first_op + 1))
      amid++;
    else if (stamp[15:0] == 16'(first_op))
      ahead++;
    else
      behind++;
    exposure_is(account, 1_005_000_000, 0, 0, 1, $sformatf("cancel %0d cycles ahead of the replace ack", delay));
  endtask

  task body();
    int early = 0;
    int late  = 0;
    int whole_before = 0;
    int whole_after  = 0;
    int ahead  = 0;
    int amid = 0;
    int behind = 0;
    env.reset();
    env.wait_init();
    evt_setup(16, 40, 36);

    worked_example();
    for (int delay = 0; delay < 12; delay++)
      sweep(41 + delay, delay, 1'b0, early, late);
    for (int delay = 0; delay < 8; delay++)
      sweep(53 + delay, delay, 1'b1, whole_before, whole_after);
    for (int delay = -4; delay < 10; delay++)
      between(65 + delay, delay, ahead, amid, behind);
    $display("fill and replace: partial fill before %0d, after %0d; whole fill before %0d, after %0d", early, late,
             whole_before, whole_after);
    $display("cancel around a replace ack: ahead of it %0d, between its operations %0d, after it %0d", ahead, amid,
             behind);
    if (amid == 0 || ahead == 0 || behind == 0)
      error("the cancels did not launch ahead of, between and after the two operations of a replace ack");
    if (early == 0 || late == 0)
      error("the partial fill did not fall on both sides of the replace");
    if (whole_after == 0 || env.sb.reason_seen[SUR_RSN_UNKNOWN_ORDER] == 0)
      error("the whole fill did not fall on both sides of the replace");
    read_books();
    env.check_registers();
  endtask
endclass

// An account moved to another group while it has working orders
class sur_test_evt_group_move extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_evt_order    orders[3];
    sur_evt_order    resting_buy;
    sur_evt_order    resting_sell;
    sur_evt_order    result;
    sur_account_info info;
    int              gates;
    env.reset();
    env.wait_init();
    evt_setup(16, 40, 4);

    // group 1 rests a sell at 9.00, group 2 a buy at 10.00
    place(sell(12, 405, 100, 9_000_000), SUR_RSN_NONE, "group 1 sell at 9.00", resting_sell);
    deliver(report(SUR_EV_ACK, resting_sell, 100));
    place(buy(22, 405, 100, 10_000_000), SUR_RSN_NONE, "group 2 buy at 10.00", resting_buy);
    deliver(report(SUR_EV_ACK, resting_buy, 100));

    // account 40 works three orders under group 3
    for (int i = 0; i < 3; i++) begin
      place(buy(40, 406 + i, 100, 10_000_000), SUR_RSN_NONE, "buy under group 3", orders[i]);
      deliver(report(SUR_EV_ACK, orders[i], 100));
    end
    exposure_is(40, 64'd3_000_000_000, 0, 0, 3, "three working orders", 3);

    info = env.accounts[40];
    info.group = 2;
    env.put_account(info);
    env.wait_quiet();
    place(buy(40, 410), SUR_RSN_GROUP_MOVE, "new order after the move", result);
    place(env.replace_of(orders[0].fields, 100, 10_010_000), SUR_RSN_GROUP_MOVE, "replace after the move", result);
    place(env.cancel_of(orders[1].fields), SUR_RSN_NONE, "cancel after the move", result);

    deliver(fill(orders[0], 100, 0));
    expect_none("fill closes the first");
    exposure_is(40, 2_000_000_000, 0, 1_000_000_000, 2, "two left", 3);
    place(sell(40, 411), SUR_RSN_GROUP_MOVE, "new order with two working", result);
    deliver(report(SUR_EV_CANCEL_ACK, orders[1], 0));
    expect_none("cancel ack closes the second");
    place(buy(40, 410), SUR_RSN_GROUP_MOVE, "new order with one working", result);
    deliver(fill(orders[2], 60, 40));
    deliver(fill(orders[2], 40, 0));
    expect_none("two fills close the third");
    exposure_is(40, 0, 0, 2_000_000_000, 0, "none left");

    // under group 2 now: the sell at 9.00 of group 1 no longer crosses, the buy at 10.00 does
    place(buy(40, 405, 100, 9_500_000), SUR_RSN_NONE, "first order under the new group", result);
    exposure_is(40, 950_000_000, 0, 2_000_000_000, 1, "first order under the new group", 2);
    gates = env.sb.gate_seen;
    place(sell(40, 405, 100, 10_000_000), SUR_RSN_WASH_RETRY, "sell crossing group 2's buy", result);
    env.wait_cycles(64);
    if (env.sb.gate_seen - gates != 1)
      error($sformatf("%0d gate cancels after the crossing sell, expected 1", env.sb.gate_seen - gates));
    deliver(report(SUR_EV_CANCEL_ACK, resting_buy, 0));
    expect_none("gate cancel acked");
    place(sell(40, 405, 100, 10_000_000), SUR_RSN_NONE, "sell once group 2's buy closed", result);
    place(sell(40, 405, 100, 9_500_000), SUR_RSN_WASH_RETRY, "sell crossing its own buy at 9.50", result);
    read_books();
    env.check_registers();
  endtask
endclass

// The event backlog mark, and events applied while egress is held
class sur_test_evt_watermark extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_evt_order working[$];
    longint       credit;
    longint       held_from;
    longint       beats_then;
    longint       beats_held;
    int           hold_cycles = 12000;
    env.reset();
    env.wait_init();
    evt_setup(32, 40, 6);

    // Orders back to back take every other slot, and reference prices at one beat a cycle get
    // only the others, so the backlog climbs to the mark and holds there until the burst ends.
    env.mon.offered = 0;
    env.mon.stalled = 0;
    for (int i = 0; i < 300; i++)
      env.send(buy(40 + i % 4, 400 + i % 16, 1, 9_900_000 + 1000 * (i % 50)));
    env.wait_cycles(8);
    for (int i = 0; i < 400; i++)
      post(ref_price(400 + i % 16, 10_000_000));
    env.wait_quiet();
    settle();
    $display("burst: %0d cycles with an order beat offered, %0d of them not taken with both outputs ready",
             env.mon.offered, env.mon.stalled);
    if (env.mon.stalled == 0)
      error("order ingress never stopped while the event backlog was at the mark");
    if (env.sb.latency_max != 24 || env.sb.latency_min != 24)
      error($sformatf("verdict latency %0d to %0d, expected 24", env.sb.latency_min, env.sb.latency_max));
    expect_none("burst");

    // ingress resumes with the backlog drained
    env.mon.offered = 0;
    env.mon.stalled = 0;
    for (int i = 0; i < 100; i++)
      env.send(buy(40 + i % 4, 400 + i % 16, 1, 9_900_000 + 1000 * (i % 50)));
    env.wait_quiet();
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled %0d cycles with no events", env.mon.stalled));

    // working sells of account 44, closed by the exchange while egress is held
    for (int i = 0; i < 12; i++) begin
      sur_evt_order order;
      place(sell(44, 400 + i, 100, 10_000_000 + 10_000 * i), SUR_RSN_NONE, "sell of account 44", order);
      working.push_back(order);
    end
    foreach (working[i])
      post(report(SUR_EV_ACK, working[i], 100));
    settle();
    exposure_is(44, 0, -1, 0, 12, "twelve sells");
    env.egr_sink.hold = 1'b1;
    held_from  = longint'(env.vif.cycle);
    beats_held = env.sb.ingress_beats;
    for (int i = 0; i < 200; i++)
      env.send(buy(45, 416 + i % 16, 1, 9_990_000));
    credit = 0;
    foreach (working[i]) begin
      env.wait_cycles(hold_cycles / 16);
      if (i == 2)
        beats_then = env.sb.ingress_beats;
      if (i % 2) begin
        post(report(SUR_EV_UNSOL_CANCEL, working[i], 0));
      end else begin
        post(fill(working[i], 100, 0));
        credit += 100 * working[i].fields.price;
      end
      post(ref_price(415, 10_000_000 + 1000 * i));
    end
    events_taken();
    env.wait_cycles(64);
    // read while egress is still held, so only the events can have moved it
    exposure_is(44, 0, 0, credit, 0, "closed while egress is held", -1, 1'b0);
    while (longint'(env.vif.cycle) - held_from < hold_cycles)
      env.wait_cycles(100);
    if (env.sb.ingress_beats != beats_then)
      error($sformatf("%0d order beats taken while egress was held with its queue full",
                      env.sb.ingress_beats - beats_then));
    $display("[%0d] egress held %0d cycles, %0d order beats taken in the first %0d", env.vif.cycle,
             longint'(env.vif.cycle) - held_from, beats_then - beats_held, 3 * hold_cycles / 16);
    env.egr_sink.hold = 1'b0;
    env.wait_quiet();
    expect_none("events during the hold");
    exposure_is(44, 0, 0, credit, 0, "after the hold");
    exposure_is(45, 1_998_000_000, 0, 0, 200, "buys held through the hold");
    read_books();
    env.check_registers();
  endtask
endclass

// Handles and generations wrapping at a reduced ORDERS, in free-list order, with stale and
// unknown tokens
class sur_test_evt_recycle extends sur_evt_test;
  int        free_fifo[$];
  bit [16:0] generation[int];
  int        per_symbol[int];
  int        stale_sent;
  int        unknown_sent;
  int        checked;
  int        stale_seen;

  function new(sur_env env);
    super.new(env);
    stale_sent   = 0;
    unknown_sent = 0;
    checked      = 0;
    stale_seen   = 0;
  endfunction

  function bit [16:0] generation_of(int handle);
    return generation.exists(handle) ? generation[handle] : 17'd0;
  endfunction

  // the free list as the specification builds it
  function bit [31:0] predict();
    int handle = free_fifo.pop_front();
    return {generation_of(handle), 15'(handle)};
  endfunction

  function void freed(int handle);
    generation[handle] = generation_of(handle) + 17'd1;
    free_fifo.push_back(handle);
  endfunction

  // the symbol with the fewest live orders, so that no wash side fills up
  function int quiet_symbol();
    int best = 400;
    for (int s = 400; s < 408; s++)
      if (per_symbol[s] < per_symbol[best])
        best = s;
    return best;
  endfunction

  // Each answer of a closed token raises EV_STALE with the live token when its handle was taken
  // again and EV_UNKNOWN otherwise, and a handle beyond ORDERS raises EV_UNKNOWN
  function void check_closed_alarms(int round, bit live_handle[int]);
    foreach (alarm_log[i]) begin
      bit [7:0]  code   = alarm_log[i][SUR_R_REASON +: 8];
      bit [31:0] token  = alarm_log[i][SUR_R_TOKEN +: 32];
      int        handle = token[14:0];
      bit [31:0] now    = {generation_of(handle), 15'(handle)};
      if (handle >= env.cfg.orders || !live_handle.exists(handle)) begin
        if (code != SUR_RSN_EV_UNKNOWN || alarm_log[i][SUR_R_DETAIL +: 32] != 0)
          error($sformatf("round %0d: token 0x%08h of a free handle raised %s", round, token, sur_reason_name(code)));
      end else if (code != SUR_RSN_EV_STALE || alarm_log[i][SUR_R_DETAIL +: 32] != now) begin
        error($sformatf("round %0d: token 0x%08h raised %s with detail 0x%08h, expected EV_STALE with 0x%08h", round,
                        token, sur_reason_name(code), alarm_log[i][SUR_R_DETAIL +: 32], now));
      end else begin
        stale_seen++;
      end
    end
    alarm_log.delete();
  endfunction

  task body();
    sur_evt_order live[$];
    sur_evt_order fresh[$];
    sur_evt_order closed[$];
    int           rounds = 200;
    int           egress_mark;
    env.reset();
    env.wait_init();
    evt_setup(8, 40, 4);
    for (int h = 0; h < env.cfg.orders; h++)
      free_fifo.push_back(h);
    for (int s = 400; s < 408; s++)
      per_symbol[s] = 0;
    void'($value$plusargs("rounds=%d", rounds));

    for (int round = 0; round < rounds; round++) begin
      int room  = env.cfg.orders - 4 - live.size();
      int opens = room < 1 ? 0 : $urandom_range(room, 1);
      bit live_handle[int];

      // opens, each accepted NEW on the next handle of the free list
      egress_mark = egress_log.size();
      fresh.delete();
      for (int i = 0; i < opens; i++) begin
        sur_evt_order order = new();
        int symbol = quiet_symbol();
        order.fields = buy(40 + i % 4, symbol, 10 * $urandom_range(9, 1), 10_000_000);
        per_symbol[symbol]++;
        expect_order(order.fields, -1, "open");
        fresh.push_back(order);
      end
      env.wait_quiet();
      env.wait_cycles(4);
      for (int i = egress_mark; i < egress_log.size(); i++)
        if (egress_log[i].data[SUR_G_MSG +: 8] == SUR_MSG_NEW) begin
          bit [31:0] want = predict();
          bit [31:0] got  = egress_log[i].data[SUR_G_TOKEN +: 32];
          checked++;
          if (got != want)
            error($sformatf("round %0d: NEW took token 0x%08h, the free list gives 0x%08h", round, got, want));
        end
      foreach (fresh[i]) begin
        bit [67:0] key = env.model.index_key(fresh[i].fields.session, fresh[i].fields.clordid);
        if (env.model.index_map.exists(key)) begin
          fresh[i].token = env.model.token_of(env.model.index_map[key]);
          post(report(SUR_EV_ACK, fresh[i], fresh[i].fields.qty));
          live.push_back(fresh[i]);
        end else begin
          per_symbol[fresh[i].fields.symbol]--;
        end
      end
      settle();
      alarm_log.delete();

      // closes of a random part of the live orders, in random order
      live.shuffle();
      for (int n = $urandom_range(live.size()); n > 0; n--) begin
        sur_evt_order order = live.pop_front();
        case ($urandom_range(3))
          0: post(fill(order, order.fields.qty, 0));
          1: post(report(SUR_EV_UNSOL_CANCEL, order, 0));
          2: post(report(SUR_EV_EXCH_REJECT, order, 0));
          default: post(report(SUR_EV_CANCEL_ACK, order, 0));
        endcase
        freed(order.handle());
        per_symbol[order.fields.symbol]--;
        closed.push_back(order);
        if (closed.size() > 64)
          void'(closed.pop_front());
      end

      // answers naming closed orders, and a handle beyond ORDERS
      foreach (live[i])
        live_handle[live[i].handle()] = 1'b1;
      if (closed.size() > 0)
        repeat ($urandom_range(3, 1)) begin
          sur_evt_order old = closed[$urandom_range(closed.size() - 1)];
          post(report(SUR_EV_CANCEL_ACK, old, 0));
          stale_sent++;
        end
      post(beat(SUR_EV_ACK, 0, {17'($urandom), 15'(env.cfg.orders + $urandom_range(32767 - env.cfg.orders))}, 0, 0));
      unknown_sent++;
      settle();
      check_closed_alarms(round, live_handle);
    end
    $display("recycle: %0d handles checked against the free list; %0d answers of closed orders (%0d stale), %0d beyond ORDERS",
             checked, stale_sent, stale_seen, unknown_sent);
    if (checked < 2000)
      error($sformatf("only %0d orders opened", checked));
    if (stale_seen == 0)
      error("no answer met a handle taken again");
    read_books();
    env.check_registers();
  endtask
endclass

// Reset in the middle of order and event traffic
class sur_test_evt_reset extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  // Orders with reference prices between them, and now and then an ACK of a handle that no order
  // of the test takes, so that no report names an order before its verdict
  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      env.send(buy(40 + i % 4, 400 + i % 16, 1, 10_000_000));
      if (i % 4 == 3)
        post(beat(SUR_EV_ACK, 4'(i), 32'(30000 + i % 64), 0, 1));
      else
        post(ref_price(400 + i % 16, 10_000_000 + 1000 * (i % 7)));
    end
  endtask

  task body();
    bit [31:0] id;
    bit [31:0] status;
    bit [1:0]  resp;
    longint    release_cycle;
    longint    last_busy;
    int        taken_before;
    env.reset();
    env.wait_init();
    evt_setup(16, 40, 4);
    traffic(200);
    env.wait_cycles(120 + $urandom_range(30));

    // reset with traffic in flight and a beat offered through it
    env.reset_assert();
    taken_before = evt_cycles.size();
    post(ref_price(400, 10_000_000));
    env.axil.max_delay = 0;
    env.wait_cycles(5);
    env.reset_release();
    release_cycle = env.reset_release_cycle;

    // a register read issued in the first cycle after rst_n rises
    env.axil.read(SUR_REG_ID, id, resp);
    if (id != SUR_ID_VALUE || resp != 2'b00)
      error($sformatf("ID read at the end of the reset returned 0x%08h, response %0d", id, resp));
    if (env.axil.last_ar_cycle > release_cycle + 3)
      error($sformatf("the read issued at the end of the reset was taken %0d cycles after rst_n rose",
                      env.axil.last_ar_cycle - release_cycle + 1));

    // the beat waits for the end of the sweep
    last_busy = release_cycle;
    forever begin
      env.axil.read_ok(SUR_REG_STATUS, status);
      if (status[SUR_STATUS_INIT_DONE])
        break;
      last_busy = longint'(env.vif.cycle);
      if (evt_cycles.size() != taken_before)
        break;
      if (last_busy - release_cycle > 40000)
        break;
    end
    env.axil.max_delay = 3;
    env.wait_init();
    events_taken();
    if (evt_cycles.size() != taken_before + 1)
      error($sformatf("%0d event beats taken after the reset, expected 1", evt_cycles.size() - taken_before));
    else if (evt_cycles[taken_before] < last_busy - 2)
      error($sformatf("the beat offered through the reset was taken at %0d, while STATUS read the sweep busy at %0d",
                      evt_cycles[taken_before], last_busy));
    else
      $display("[%0d] the beat offered through the reset was taken %0d cycles after rst_n rose", env.vif.cycle,
               evt_cycles[taken_before] - release_cycle);

    // normal operation afterwards
    alarm_log.delete();
    evt_setup(16, 40, 4);
    traffic(100);
    env.wait_quiet();
    settle();
    read_books();
    env.check_registers();
  endtask
endclass

// Orders at full rate with the automatic exchange answering in the other slots, a share of them
// on one account and symbol. +orders=N, +hot_pct=P, +noise, +corrupt_pct=P.
class sur_test_evt_random extends sur_evt_test;
  int    orders;
  int    hot_pct;
  bit    noise;
  bit    target_run;
  string label;

  function new(sur_env env, string label, int orders, int hot_pct, bit noise, bit target_run);
    super.new(env);
    this.label      = label;
    this.orders     = orders;
    this.hot_pct    = hot_pct;
    this.noise      = noise;
    this.target_run = target_run;
    void'($value$plusargs("orders=%d", this.orders));
    void'($value$plusargs("hot_pct=%d", this.hot_pct));
    if ($test$plusargs("noise"))
      this.noise = 1'b1;
  endfunction

  task body();
    sur_traffic traffic = new(env, this);
    longint     started;
    longint     cycles;
    int         forwarded;
    env.reset();
    env.wait_init();
    if (orders > 20000)
      traffic.setup(64, 64, 16, 512);
    else
      traffic.setup(64, 16, 16, 128);
    traffic.control_gap = target_run ? 2000 : 400;
    env.wait_quiet();
    start_log();

    // answers at up to one beat every other cycle, with fills often enough to keep the book small
    env.exch.min_gap       = 1;
    env.exch.max_queued    = 1;
    env.exch.fill_permille = 200;
    env.exch.start_auto(noise);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);
    // four quarters: spread, the hot share, every order hot, the hot share again
    for (int quarter = 0; quarter < 4; quarter++) begin
      traffic.hot_pct = quarter == 0 ? 0 : quarter == 2 ? 100 : hot_pct;
      // the table-command loop of the first quarter runs on to the end
      traffic.control = quarter == 0;
      traffic.run(quarter < 3 ? orders / 4 : orders - 3 * (orders / 4));
    end
    // The automatic exchange never falls quiet, so once the last packet is in it answers what is left,
    // stops, and then the gate drains.
    while (env.drv.queued > 0)
      @(posedge env.vif.clk);
    repeat (SUR_VERDICT_CYCLE + 8) @(posedge env.vif.clk);
    cycles = longint'(env.vif.cycle) - started;
    env.exch.settle();
    env.exch.stop_auto();
    env.wait_quiet();
    settle();

    forwarded = 0;
    foreach (egress_log[i])
      if (egress_log[i].data[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL)
        forwarded++;
    $display("%0d packets, %0d forwarded, in %0d cycles; %0d event beats taken, %0d alarms", env.sb.packets_seen,
             forwarded, cycles, evt_cycles.size(), alarm_log.size());
    env.report_throughput("ingress");
    traffic.report();
    if (env.sb.latency_count > 0 && (env.sb.latency_min != 24 || env.sb.latency_max != 24))
      error($sformatf("verdict latency %0d to %0d cycles while the outputs were ready", env.sb.latency_min,
                      env.sb.latency_max));
    if (target_run && env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (evt_cycles.size() < orders / 10)
      error($sformatf("only %0d event beats for %0d orders", evt_cycles.size(), orders));
    $display("RESULT %s orders=%0d packets=%0d events=%0d alarms=%0d offered=%0d stalls_ready=%0d latency_min=%0d latency_max=%0d verdicts=%0d",
             label, orders, env.sb.packets_seen, evt_cycles.size(), alarm_log.size(), env.mon.offered,
             env.mon.stalled, env.sb.latency_min, env.sb.latency_max, env.sb.latency_count);
    alarm_log.delete();
    sur_book_check::compare(env, label);
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_evt_test(string name, sur_env env);
  case (name)
    "evt_lifecycle": begin
      sur_test_evt_lifecycle test = new(env);
      return test;
    end
    "evt_fill_replace": begin
      sur_test_evt_fill_replace test = new(env);
      return test;
    end
    "evt_group_move": begin
      sur_test_evt_group_move test = new(env);
      return test;
    end
    "evt_watermark": begin
      sur_test_evt_watermark test = new(env);
      return test;
    end
    "evt_recycle": begin
      sur_test_evt_recycle test = new(env);
      return test;
    end
    "evt_reset": begin
      sur_test_evt_reset test = new(env);
      return test;
    end
    "evt_random": begin
      sur_test_evt_random test = new(env, "evt_random", 20000, 30, 1'b1, 1'b0);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
