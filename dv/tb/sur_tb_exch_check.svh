// Self-check of the model's event operations against worked examples, without the gate

class sur_model_check;
  sur_cfg     cfg;
  sur_model   model;
  sur_session sessions[16];
  int         errors;
  int         checks;
  bit [31:0]  exec;
  bit [127:0] beats[$];
  sur_verdict verdict;
  int         alarm_counts[256];

  function new(sur_cfg cfg);
    this.cfg = cfg;
    model    = new(cfg);
    foreach (sessions[s])
      sessions[s] = new(s);
    errors = 0;
    checks = 0;
    exec   = 32'd100;
  endfunction

  function void expect_value(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) begin
      errors++;
      $error("model check: %s is %0d, expected %0d", what, got, want);
    end
  endfunction

  function void write(bit [3:0] table_id, bit [15:0] addr, bit [511:0] data);
    sur_cmd cmd = new();
    cmd.table_id = table_id;
    cmd.write    = 1'b1;
    cmd.addr     = addr;
    cmd.data     = data;
    model.apply_cmd(cmd);
  endfunction

  function void setup();
    sur_limit_info   limit = new();
    sur_account_info acct  = new();
    sur_symbol_info  sym   = new();
    bit [511:0]      group = '0;
    limit.id = 1;
    write(SUR_TID_LIMIT, 1, limit.record());
    acct.id    = 1;
    acct.group = 1;
    acct.limit = 1;
    acct.valid = 1'b1;
    write(SUR_TID_ACCOUNT, 1, acct.record());
    group[1:0] = SUR_POLICY_REJECT_NEW;
    write(SUR_TID_GROUP, 1, group);
    sym.id        = 7;
    sym.ref_price = 64'd10_000_000;
    write(SUR_TID_SYMBOL, 7, sym.record());
  endfunction

  // One packet through the model; returns the token or 0 with the reason reported
  function bit [31:0] order(sur_order_fields fields, int expect_reason = 0);
    sur_stim    stim;
    sur_packet  packet = new();
    stim = sessions[fields.session].build(fields);
    packet.beats = stim.beats;
    verdict = model.process_packet(packet, {16'(model.ctl_count), 16'(model.evt_count)}, 64'd1000, 0, 0);
    if (expect_reason >= 0)
      expect_value($sformatf("reason of order 0x%0h", fields.clordid), verdict.reason, expect_reason);
    return verdict.accept ? verdict.egr[SUR_G_TOKEN +: 32] : '0;
  endfunction

  function sur_order_fields new_order(int qty, longint price, bit sell = 1'b0);
    sur_order_fields fields = new();
    fields.session = 2;
    fields.account = 1;
    fields.symbol  = 7;
    fields.side    = sell ? SUR_SIDE_SELL : SUR_SIDE_BUY;
    fields.qty     = qty;
    fields.price   = price;
    fields.clordid = sessions[2].fresh_id();
    return fields;
  endfunction

  function sur_order_fields replace_of(sur_order_fields target, int qty, longint price);
    sur_order_fields fields = target.copy();
    fields.msg     = SUR_MSG_REPLACE;
    fields.origid  = target.clordid;
    fields.clordid = sessions[2].fresh_id();
    fields.qty     = qty;
    fields.price   = price;
    return fields;
  endfunction

  function bit [255:0] report(bit [7:0] kind, bit [31:0] token, sur_order_fields fields, int leaves);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]        = kind;
    data[SUR_E_SESSION +: 8]     = fields.session;
    data[SUR_E_TOKEN +: 32]      = token;
    data[SUR_E_CLORDID_LO +: 32] = fields.clordid[31:0];
    data[SUR_E_LEAVES +: 32]     = leaves;
    data[SUR_E_EXEC_ID +: 32]    = exec++;
    return data;
  endfunction

  function bit [255:0] fill(bit [31:0] token, sur_order_fields fields, int qty, int leaves, longint price);
    bit [255:0] data = report(SUR_EV_FILL, token, fields, leaves);
    data[SUR_E_FILL_QTY +: 32] = qty;
    data[SUR_E_PRICE +: 64]    = price;
    return data;
  endfunction

  function bit [255:0] replace_answer(bit [7:0] kind, bit [31:0] token, bit [31:0] token2,
                                      sur_order_fields replacement, int leaves);
    bit [255:0] data = report(kind, token, replacement, leaves);
    data[SUR_E_TOKEN2 +: 32]    = token2;
    data[SUR_E_NEW_ID_LO +: 32] = replacement.clordid[31:0];
    return data;
  endfunction

  // Applies every operation of one event and collects what it raised
  function void event_in(bit [255:0] data, bit garbage = 1'b0);
    int ops;
    garbage |= model.event_garbage(data, 1'b0);
    ops = model.event_ops(data, garbage);
    beats.delete();
    for (int op = 1; op <= ops; op++) begin
      model.process_event_op(data, garbage, op, {16'(model.ctl_count), 16'(model.evt_count)}, 0, 0);
      while (model.event_beats.size() > 0) begin
        bit [127:0] beat = model.event_beats.pop_front();
        alarm_counts[beat[SUR_R_REASON +: 8]]++;
        beats.push_back(beat);
      end
    end
  endfunction

  // The automatic exchange answers the model's egress directly. Without noise, no report it sends
  // may raise an alarm.
  task exchange_loop(virtual sur_tb_if vif, int requests, bit noise);
    sur_evt_driver   edrv;
    sur_exchange     exch;
    sur_order_fields working[bit [31:0]];
    bit [31:0]       tokens[$];
    sur_evt_item     item;
    bit [255:0]      frame;
    int              frame_beats;
    bit              frame_error;
    int              sent;
    int              accepted;
    int              events;
    int              unexpected;
    bit [511:0]      group;

    model.reset();
    foreach (sessions[s])
      sessions[s] = new(s);
    setup();
    group[1:0] = SUR_POLICY_CANCEL_OLD;
    write(SUR_TID_GROUP, 1, group);
    for (int symbol = 8; symbol < 12; symbol++) begin
      sur_symbol_info sym = new();
      sym.id        = symbol;
      sym.ref_price = 64'd10_000_000;
      write(SUR_TID_SYMBOL, 16'(symbol), sym.record());
    end
    foreach (alarm_counts[i])
      alarm_counts[i] = 0;
    edrv = new(vif);
    exch = new(vif, cfg, edrv);
    exch.delay_max     = 40;
    exch.fill_permille = 200;
    exch.start_auto(noise);
    sent        = 0;
    accepted    = 0;
    events      = 0;
    unexpected  = 0;
    frame_beats = 0;
    frame_error = 1'b0;
    while (sent < requests || exch.requests.size() > 0) begin
      @(posedge vif.clk);
      if (sent < requests && vif.cycle % 2 == 0) begin
        sur_order_fields fields;
        bit [31:0]       token;
        int              choice = $urandom_range(99);
        tokens.delete();
        foreach (working[t])
          tokens.push_back(t);
        foreach (tokens[i])
          if (model.token_of(tokens[i][14:0]) != tokens[i] || model.ord[tokens[i][14:0]].state == SUR_ST_FREE)
            working.delete(tokens[i]);
        tokens.delete();
        foreach (working[t])
          tokens.push_back(t);
        if (choice < 65 || tokens.size() == 0) begin
          bit sell = $urandom_range(3) == 0;
          fields = new_order($urandom_range(200, 1), sell ? 10_000_000 + $urandom_range(10) * 10_000 :
                             10_000_000 - $urandom_range(30) * 10_000, sell);
          fields.symbol = 16'($urandom_range(11, 7));
        end else begin
          sur_order_fields target = working[tokens[$urandom_range(tokens.size() - 1)]];
          if (choice < 85) begin
            fields = target.copy();
            fields.msg     = SUR_MSG_CANCEL;
            fields.origid  = target.clordid;
            fields.clordid = sessions[2].fresh_id();
            fields.qty     = 0;
            fields.price   = 0;
            fields.otype   = 0;
          end else begin
            fields = replace_of(target, $urandom_range(200, 1), target.price);
          end
        end
        token = order(fields, -1);
        sent++;
        if (verdict.accept) begin
          accepted++;
          exch.egress_seen(verdict.egr, verdict.dest, longint'(vif.cycle));
          if (fields.msg != SUR_MSG_CANCEL)
            working[token] = fields;
        end
        foreach (verdict.cancels[i])
          exch.egress_seen(verdict.cancels[i].data, verdict.cancels[i].dest, longint'(vif.cycle));
      end
      exch.auto_step();
      while (edrv.box.try_get(item)) begin
        edrv.queued--;
        if (frame_beats == 0)
          frame = item.data;
        frame_beats++;
        frame_error |= item.error;
        if (!item.last)
          continue;
        event_in(frame, frame_beats != 1 || frame_error);
        events++;
        frame_beats = 0;
        frame_error = 1'b0;
        if (!noise)
          foreach (beats[i]) begin
            unexpected++;
            if (unexpected <= 10)
              $error("model check: the exchange's %s on 0x%08h raised %s (detail 0x%0h)",
                     sur_event_name(frame[7:0]), frame[SUR_E_TOKEN +: 32], sur_reason_name(beats[i][SUR_R_REASON +: 8]),
                     beats[i][SUR_R_DETAIL +: 32]);
          end
      end
    end
    errors += unexpected;
    checks++;
    $display("model check: exchange loop%s: %0d requests, %0d accepted, %0d events, %0d live at the end",
             noise ? " with noise" : "", sent, accepted, events, model.exposure_of(1).working);
    for (int code = 8'h40; code <= 8'h49; code++)
      if (alarm_counts[code] > 0)
        $display("  %s %0d", sur_reason_name(code), alarm_counts[code]);
    exch.summary();
  endtask

  function void expect_alarm(string what, int code, bit [31:0] detail = 0, bit check_detail = 1'b0);
    checks++;
    if (code < 0) begin
      if (beats.size() != 0) begin
        errors++;
        $error("model check: %s raised %s", what, sur_reason_name(beats[0][SUR_R_REASON +: 8]));
      end
      return;
    end
    if (beats.size() != 1 || beats[0][SUR_R_REASON +: 8] != code ||
        (check_detail && beats[0][SUR_R_DETAIL +: 32] != detail)) begin
      errors++;
      $error("model check: %s raised %0d beats (first %h), expected %s detail 0x%0h", what, beats.size(),
             beats.size() > 0 ? beats[0] : '0, sur_reason_name(code), detail);
    end
  endfunction

  function void expect_totals(string what, longint unsigned open_buy, longint net, longint unsigned open_qty,
                              longint unsigned credit, int working);
    sur_exposure_t exp_rec = model.exposure_of(1);
    bit [27:0]     pkey    = model.pos_key(1, 7);
    expect_value({what, ": open buy"}, exp_rec.open_buy, open_buy);
    expect_value({what, ": credit use"}, exp_rec.credit, credit);
    expect_value({what, ": working count"}, exp_rec.working, working);
    expect_value({what, ": net position"}, longint'(model.pos[pkey].net), longint'(net));
    expect_value({what, ": open buy quantity"}, model.pos[pkey].open_buy, open_qty);
  endfunction

  function int run();
    sur_order_fields original;
    sur_order_fields replacement;
    sur_order_fields second;
    sur_order_fields other;
    bit [31:0]       t_orig;
    bit [31:0]       t_repl;
    bit [31:0]       t_second;
    bit [31:0]       t_other;
    bit [255:0]      data;
    bit [255:0]      dup;
    int              freed_first;

    setup();

    // the fill that meets a replace (Order lifecycle)
    original = new_order(100, 10_000_000);
    t_orig   = order(original);
    event_in(report(SUR_EV_ACK, t_orig, original, 100));
    expect_alarm("ack", -1);
    expect_totals("working buy", 1_000_000_000, 0, 100, 0, 1);
    replacement = replace_of(original, 100, 10_050_000);
    t_repl      = order(replacement);
    expect_totals("after the replace", 2_005_000_000, 0, 200, 0, 2);
    event_in(fill(t_orig, original, 40, 60, 10_000_000));
    expect_alarm("fill of the original after the replace", -1);
    expect_totals("after the fill", 1_605_000_000, 40, 160, 400_000_000, 2);
    event_in(replace_answer(SUR_EV_REPLACE_ACK, t_orig, t_repl, replacement, 60));
    expect_alarm("replace ack at 60", -1);
    expect_totals("after the replace ack", 603_000_000, 40, 60, 400_000_000, 1);
    expect_value("original state", model.ord[t_orig[14:0]].state, SUR_ST_FREE);
    expect_value("replacement state", model.ord[t_repl[14:0]].state, SUR_ST_WORKING);
    expect_value("replacement leaves", model.ord[t_repl[14:0]].leaves, 60);
    expect_value("original generation", model.token_of(t_orig[14:0]), {17'd1, t_orig[14:0]});

    // the same replace ack again: each operation's alarm carries the token it acts on
    event_in(replace_answer(SUR_EV_REPLACE_ACK, t_orig, t_repl, replacement, 60));
    expect_value("alarms of a replace ack sent twice", beats.size(), 2);
    if (beats.size() == 2) begin
      expect_value("first alarm", beats[0][SUR_R_REASON +: 8], SUR_RSN_EV_UNKNOWN);
      expect_value("first alarm's token", beats[0][SUR_R_TOKEN +: 32], t_orig);
      expect_value("second alarm", beats[1][SUR_R_REASON +: 8], SUR_RSN_EV_STATE);
      expect_value("second alarm's token", beats[1][SUR_R_TOKEN +: 32], t_repl);
      expect_value("second alarm's detail", beats[1][SUR_R_DETAIL +: 32], SUR_ST_WORKING);
    end

    // a second replace, rejected: the replacement closes, the original works again
    second   = replace_of(replacement, 50, 10_000_000);
    t_second = order(second);
    expect_value("replaced state", model.ord[t_repl[14:0]].state, SUR_ST_REPLACE_SENT);
    event_in(fill(t_second, second, 1, 49, 10_000_000));
    expect_alarm("fill of an unconfirmed replacement", SUR_RSN_EV_STATE, {28'd0, 1'b1, SUR_ST_SENT}, 1'b1);
    data = replace_answer(SUR_EV_REPLACE_REJ, t_second, t_repl, second, 0);
    data[SUR_E_NEW_ID_LO +: 32] ^= 32'd1;
    event_in(data);
    expect_alarm("replace reject with a wrong client order ID", SUR_RSN_EV_MISMATCH, second.clordid[31:0], 1'b1);
    expect_value("original after the refused reject", model.ord[t_repl[14:0]].state, SUR_ST_REPLACE_SENT);
    event_in(replace_answer(SUR_EV_REPLACE_REJ, t_second, t_repl, second, 0));
    expect_alarm("replace reject", -1);
    expect_value("original after the reject", model.ord[t_repl[14:0]].state, SUR_ST_WORKING);
    expect_value("rejected replacement", model.ord[t_second[14:0]].state, SUR_ST_FREE);
    expect_totals("after the replace reject", 603_000_000, 40, 60, 400_000_000, 1);

    // alarms in their priority, with their detail words
    event_in(report(SUR_EV_ACK, t_orig, original, 100));
    expect_alarm("ack of a closed order", SUR_RSN_EV_UNKNOWN, 0, 1'b1);
    data = report(SUR_EV_ACK, t_repl, replacement, 60);
    data[SUR_E_SESSION +: 8] = 3;
    event_in(data);
    expect_alarm("ack from another session", SUR_RSN_EV_MISMATCH, replacement.clordid[31:0], 1'b1);
    event_in(report(SUR_EV_CANCEL_REJ, t_repl, replacement, 59));
    expect_alarm("cancel reject with wrong leaves", SUR_RSN_EV_LEAVES, 60, 1'b1);
    event_in(report(SUR_EV_ACK, t_repl, replacement, 60));
    expect_alarm("ack of a working order", SUR_RSN_EV_STATE, {28'd0, 1'b0, SUR_ST_WORKING}, 1'b1);
    dup = fill(t_repl, replacement, 10, 50, 10_100_000);
    event_in(dup);
    expect_alarm("fill of 10", -1);
    expect_totals("after the fill of 10", 502_500_000, 50, 50, 501_000_000, 1);
    event_in(dup);
    expect_alarm("the same fill again", SUR_RSN_EV_LEAVES, 50, 1'b1);
    dup[SUR_E_LEAVES +: 32] = 40;
    event_in(dup);
    expect_alarm("the same execution ID again", SUR_RSN_EV_DUP_EXEC, dup[SUR_E_EXEC_ID +: 32], 1'b1);

    // a gate flag reject leaves the client's state alone
    other   = new_order(10, 10_000_000);
    t_other = order(other);
    data = report(SUR_EV_CANCEL_REJ, t_other, other, 10);
    data[SUR_E_SYMBOL] = 1'b1;
    event_in(data);
    expect_alarm("gate cancel reject", -1);
    expect_value("state after the gate cancel reject", model.ord[t_other[14:0]].state, SUR_ST_SENT);
    expect_value("last execution ID after the gate cancel reject", model.ord[t_other[14:0]].exec_id, 0);
    data[SUR_E_SYMBOL] = 1'b0;
    event_in(data);
    expect_alarm("its execution ID again, from the filter", SUR_RSN_EV_DUP_EXEC, data[SUR_E_EXEC_ID +: 32], 1'b1);
    event_in(report(SUR_EV_EXCH_REJECT, t_other, other, 0));
    expect_alarm("exchange reject", -1);

    // overfill: releases the leaves, the whole fill counts
    event_in(fill(t_repl, replacement, 70, 0, 10_000_000));
    expect_alarm("overfill", SUR_RSN_EV_OVERFILL, 50, 1'b1);
    expect_totals("after the overfill", 0, 120, 0, 1_201_000_000, 0);
    expect_value("overfilled state", model.ord[t_repl[14:0]].state, SUR_ST_FREE);

    // handles: fresh ones first, then the freed ones in the order they were freed
    freed_first = t_orig[14:0];
    for (int i = 0; i < cfg.orders - 4; i++) begin
      sur_order_fields fields = new_order(1, 10_000_000);
      event_in(report(SUR_EV_EXCH_REJECT, order(fields), fields, 0));
    end
    t_other = order(new_order(1, 10_000_000));
    expect_value("first recycled handle", t_other[14:0], freed_first);
    expect_value("its generation", t_other[31:15], 1);
    event_in(report(SUR_EV_ACK, t_orig, original, 100));
    expect_alarm("ack under the old generation", SUR_RSN_EV_STALE, t_other, 1'b1);
    if (cfg.orders < 32768) begin
      event_in(report(SUR_EV_ACK, {17'd0, 15'(cfg.orders)}, original, 0));
      expect_alarm("handle beyond the table", SUR_RSN_EV_UNKNOWN, 0, 1'b1);
    end

    // garbage and the stamp of its alarm
    data = report(SUR_EV_FILL, t_other, original, 0);
    event_in(data);
    expect_alarm("fill of quantity 0", SUR_RSN_EV_GARBAGE, 0, 1'b1);
    if (beats.size() > 0)
      expect_value("event half of the garbage alarm's stamp", beats[0][SUR_R_STAMP +: 16], model.evt_count - 1);
    expect_value("IRQ_STATUS.ALARM", model.irq_status[SUR_IRQ_ALARM], 1);

    locate_examples();
    $display("model check: %0d checks, %0d failed", checks, errors);
    return errors;
  endfunction

  function sur_cmd locate_cmd(bit [15:0] account, bit [15:0] symbol, longint delta);
    sur_cmd cmd = new();
    cmd.table_id = SUR_TID_LOCATE;
    cmd.write    = 1'b1;
    cmd.addr     = account;
    cmd.data     = '0;
    cmd.data[SUR_LC_DELTA +: 48]  = 48'(delta);
    cmd.data[SUR_PW_SYMBOL +: 16] = symbol;
    model.apply_cmd(cmd);
    return cmd;
  endfunction

  function longint locate_of(bit [15:0] account, bit [15:0] symbol);
    bit [27:0] key = model.pos_key(account, symbol);
    return model.pos.exists(key) ? longint'(model.pos[key].locate) : -64'sd1 <<< 62;
  endfunction

  function longint open_short_of(bit [15:0] account, bit [15:0] symbol);
    bit [27:0] key = model.pos_key(account, symbol);
    return model.pos.exists(key) ? longint'(model.pos[key].open_short) : -1;
  endfunction

  // Short sales and locates (Short sales, Locate command)
  function void locate_examples();
    sur_order_fields s1;
    sur_order_fields s2;
    sur_order_fields fields;
    sur_account_info acct = new();
    sur_order_fields bought;
    sur_symbol_info  sym = new();
    bit [31:0]       t1;

    model.reset();
    foreach (sessions[s])
      sessions[s] = new(s);
    setup();
    sym.ref_price = 64'd10_000_000;
    for (int symbol = 8; symbol < 10; symbol++)
      write(SUR_TID_SYMBOL, 16'(symbol), sym.record());

    // the worked example: locate 150, S1 of 100, its fill of 100, S2 of 100
    void'(locate_cmd(1, 7, 150));
    expect_value("locate created by LOCATE", locate_of(1, 7), 150);
    s1 = new_order(100, 10_000_000, 1'b1);
    s1.side = SUR_SIDE_SHORT;
    t1 = order(s1, SUR_RSN_NONE);
    expect_value("open short with S1 working", open_short_of(1, 7), 100);
    expect_value("egress side of a short sale", verdict.egr[SUR_G_SIDE +: 8], SUR_SIDE_SHORT);
    event_in(fill(t1, s1, 100, 0, 10_000_000));
    expect_value("locate after the fill", locate_of(1, 7), 50);
    expect_value("open short after the fill", open_short_of(1, 7), 0);
    s2 = new_order(100, 10_000_000, 1'b1);
    s2.side = SUR_SIDE_SHORT;
    void'(order(s2, SUR_RSN_LOCATE));
    s2 = new_order(50, 10_000_000, 1'b1);
    s2.side = SUR_SIDE_SHORT;
    t1 = order(s2, SUR_RSN_NONE);

    // the side code of a cancel, an overfill, and a grant that covers the deficit only
    fields = s2.copy();
    fields.msg     = SUR_MSG_CANCEL;
    fields.origid  = s2.clordid;
    fields.clordid = sessions[2].fresh_id();
    fields.side    = SUR_SIDE_SELL;
    void'(order(fields, SUR_RSN_ORDER_MISMATCH));
    event_in(fill(t1, s2, 80, 0, 10_000_000));
    expect_value("locate after an overfill", locate_of(1, 7), -30);
    expect_value("open short after an overfill", open_short_of(1, 7), 0);
    void'(locate_cmd(1, 7, 30));
    s2 = new_order(1, 10_000_000, 1'b1);
    s2.side = SUR_SIDE_SHORT;
    void'(order(s2, SUR_RSN_LOCATE));

    // saturation
    void'(locate_cmd(1, 7, 64'sh7FFF_FFFF_FFFF));
    void'(locate_cmd(1, 7, 1));
    expect_value("locate at the top", locate_of(1, 7), 64'sh7FFF_FFFF_FFFF);
    void'(locate_cmd(1, 7, -64'sh8000_0000_0000));
    void'(locate_cmd(1, 7, -64'sh8000_0000_0000));
    expect_value("locate at the floor", locate_of(1, 7), -64'sh8000_0000_0000);

    // a pair with no entry, a LOCATE read refused
    s2 = new_order(1, 10_000_000, 1'b1);
    s2.side   = SUR_SIDE_SHORT;
    s2.symbol = 8;
    void'(order(s2, SUR_RSN_LOCATE));
    expect_value("LOCATE read refused", model.cmd_refused(SUR_TID_LOCATE, 1'b0, 16'd1), 1);

    // the long-sale rule, on a pair whose net no short sale has lowered
    acct.id        = 1;
    acct.group     = 1;
    acct.limit     = 1;
    acct.valid     = 1'b1;
    acct.long_sale = 1'b1;
    write(SUR_TID_ACCOUNT, 1, acct.record());
    fields = new_order(10, 10_000_000, 1'b1);
    fields.symbol = 9;
    void'(order(fields, SUR_RSN_LONG_SALE));
    bought = new_order(100, 10_000_000);
    bought.symbol = 9;
    t1 = order(bought, SUR_RSN_NONE);
    fields = new_order(10, 10_000_000, 1'b1);
    fields.symbol = 9;
    void'(order(fields, SUR_RSN_LONG_SALE));
    event_in(fill(t1, bought, 100, 0, 10_000_000));
    fields = new_order(100, 10_000_000, 1'b1);
    fields.symbol = 9;
    void'(order(fields, SUR_RSN_NONE));
    fields = new_order(1, 10_000_000, 1'b1);
    fields.symbol = 9;
    void'(order(fields, SUR_RSN_LONG_SALE));
    expect_value("net of the short-sale pair", model.pos[model.pos_key(1, 7)].net, -180);
  endfunction
endclass

// End-of-run comparison of the books through the memory read-back, so that it costs no cycles.
// Every exposure word of a known account and every valid position entry must equal the model's
// record, no entry may be missing or extra, and the open quantities must equal the leaves of
// the live orders.
class sur_book_check;
  static task compare(sur_env env, string label);
    bit [63:0]  reserved[bit [16:0]];
    bit [63:0]  leaves[bit [28:0]];
    bit [SUR_POS_W-1:0] records[bit [27:0]];
    bit [63:0]  shorts[bit [27:0]];
    bit [511:0] data;
    int         differences;
    int         exposures;
    bit         ok;

    env.wait_quiet();
    env.model.open_totals(reserved, leaves);
    env.model.short_totals(shorts);
    differences = 0;
    exposures   = 0;

    // exposure
    foreach (env.accounts[account]) begin
      sur_exposure_t want = env.model.exposure_of(account);
      bit [63:0]     buy  = reserved.exists({1'b0, 16'(account)}) ? reserved[{1'b0, 16'(account)}] : 64'd0;
      bit [63:0]     sell = reserved.exists({1'b1, 16'(account)}) ? reserved[{1'b1, 16'(account)}] : 64'd0;
      env.peek_mem(SUR_TID_EXPOSURE, account, data, ok);
      if (!ok) begin
        env.error("no read-back path for EXPOSURE");
        return;
      end
      exposures++;
      if (data[SUR_EXP_W-1:0] != want || data[511:SUR_EXP_W] != '0) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: exposure of account %0d reads %h, model %h", label, account, data[SUR_EXP_W-1:0],
                              want));
      end
      if (data[SUR_EXP_OPEN_BUY +: 64] != buy || data[SUR_EXP_OPEN_SELL +: 64] != sell) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: account %0d reserves buy %0d, sell %0d; its live orders hold buy %0d, sell %0d",
                              label, account, data[SUR_EXP_OPEN_BUY +: 64], data[SUR_EXP_OPEN_SELL +: 64], buy, sell));
      end
    end

    // positions, both ways round
    env.peek_positions(records, ok);
    if (!ok) begin
      env.error("no read-back path for POSITION");
      return;
    end
    foreach (env.model.pos[key]) begin
      sur_position_rec want = env.model.pos[key];
      bit [63:0]       buy  = leaves.exists({1'b0, key}) ? leaves[{1'b0, key}] : 64'd0;
      bit [63:0]       sell = leaves.exists({1'b1, key}) ? leaves[{1'b1, key}] : 64'd0;
      bit [63:0]       short_leaves;
      if (!records.exists(key)) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: no position entry of account %0d, symbol %0d", label, key[13:0], key[27:14]));
        continue;
      end
      short_leaves = shorts.exists(key) ? shorts[key] : 64'd0;
      if (records[key][SUR_POS_LOCATE +: 48] != want.locate || records[key][SUR_POS_OPEN_SHORT +: 48] != want.open_short ||
          64'(want.open_short) != short_leaves) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: position of account %0d, symbol %0d holds locate %0d, open short %0d; model %0d, %0d; live short sales leave %0d",
                              label, key[13:0], key[27:14], $signed(records[key][SUR_POS_LOCATE +: 48]),
                              records[key][SUR_POS_OPEN_SHORT +: 48], want.locate, want.open_short, short_leaves));
      end
      if (records[key][SUR_POS_NET +: 64] != want.net || records[key][SUR_POS_OPEN_BUY +: 64] != want.open_buy ||
          records[key][SUR_POS_OPEN_SELL +: 64] != want.open_sell || want.open_buy != buy ||
          want.open_sell != sell) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: position of account %0d, symbol %0d holds net %0d, open buy %0d, sell %0d; model %0d, %0d, %0d; live orders leave buy %0d, sell %0d",
                              label, key[13:0], key[27:14], $signed(records[key][SUR_POS_NET +: 64]),
                              records[key][SUR_POS_OPEN_BUY +: 64], records[key][SUR_POS_OPEN_SELL +: 64], want.net,
                              want.open_buy, want.open_sell, buy, sell));
      end
    end
    foreach (records[key])
      if (!env.model.pos.exists(key)) begin
        differences++;
        if (differences <= 10)
          env.error($sformatf("%s: position entry of account %0d, symbol %0d that the model does not hold", label,
                              key[13:0], key[27:14]));
      end
    $display("[%0d] %s: exposure of %0d accounts and %0d positions read back from the tables, %0d differences",
             env.vif.cycle, label, exposures, env.model.pos.size(), differences);
  endtask
endclass
