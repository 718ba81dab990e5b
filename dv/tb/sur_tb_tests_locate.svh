// Top-level tests of short sales, locates and the long-sale rule

// Hand-worked locate figures on top of the model and scoreboard
virtual class sur_locate_test extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task flagged_account(int account, int group, int limit, bit long_sale, sur_limit_info info = null);
    sur_account_info acct = new();
    if (info != null) begin
      info.id = limit;
      env.put_limit(info);
    end
    acct.id        = account;
    acct.group     = group;
    acct.limit     = limit;
    acct.valid     = 1'b1;
    acct.kill      = 1'b0;
    acct.long_sale = long_sale;
    env.put_account(acct);
  endtask

  // groups 1 REJECT_NEW and 2 CANCEL_OLD, accounts 11 and 12 in group 1, 21 and 22 in group 2, the
  // long-sale rule on 31 (group 1) and 23 (group 2), symbols from 500 at 10.00
  task locate_setup(int symbols = 64);
    env.axil.max_delay = 0;
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.put_group(2, SUR_POLICY_CANCEL_OLD);
    env.simple_account(11, 1, 1);
    env.simple_account(12, 1, 1);
    env.simple_account(21, 2, 1);
    env.simple_account(22, 2, 1);
    flagged_account(31, 1, 1, 1'b1);
    flagged_account(23, 2, 1, 1'b1);
    for (int s = 0; s < symbols; s++)
      env.simple_symbol(500 + s, 0, 0, 10_000_000, 1000);
    env.axil.max_delay = 3;
    env.wait_quiet();
    start_log();
  endtask

  function sur_order_fields short_sale(int account, int symbol, int qty = 100, longint price = 10_000_000);
    sur_order_fields fields = sell(account, symbol, qty, price);
    fields.side = SUR_SIDE_SHORT;
    return fields;
  endfunction

  // LOCATE with the outcome worked out by hand. The scoreboard compares the model's as well.
  task locate(int account, int symbol, longint delta, bit [4:0] status, string what);
    sur_cmd cmd;
    env.locate(account, symbol, delta, cmd);
    if ((cmd.status_obs & 5'b11110) != status)
      error($sformatf("%s: LOCATE of %0d on account %0d, symbol %0d ends with TBL_STATUS 0x%02h, expected 0x%02h",
                      what, delta, account, symbol, cmd.status_obs, status));
  endtask

  task locate_is(int account, int symbol, longint want_locate, longint want_short, string what);
    sur_cmd cmd;
    longint seen;
    env.wait_quiet();
    env.table_read(SUR_TID_POSITION, account, cmd, symbol);
    seen = longint'($signed(cmd.read_obs[SUR_POS_LOCATE +: 48]));
    if (cmd.status_obs[SUR_TBL_ST_NOT_FOUND] || seen != want_locate ||
        cmd.read_obs[SUR_POS_OPEN_SHORT +: 48] != want_short)
      error($sformatf("%s: account %0d, symbol %0d reads locate %0d, open short %0d (status 0x%02h); expected %0d, %0d",
                      what, account, symbol, seen, cmd.read_obs[SUR_POS_OPEN_SHORT +: 48], cmd.status_obs,
                      want_locate, want_short));
  endtask

  task no_entry(int account, int symbol, string what);
    sur_cmd cmd;
    env.wait_quiet();
    env.table_read(SUR_TID_POSITION, account, cmd, symbol);
    if (!cmd.status_obs[SUR_TBL_ST_NOT_FOUND])
      error($sformatf("%s: account %0d, symbol %0d has a position entry", what, account, symbol));
  endtask

  function int gate_cancels();
    int count = 0;
    foreach (egress_log[i])
      if (egress_log[i].data[SUR_G_MSG +: 8] == SUR_EGR_GATE_CANCEL)
        count++;
    return count;
  endfunction

  // The verdict of a request from the port logs: its reject reason, 0 when forwarded, -1 when absent
  function int verdict_of(sur_order_fields fields);
    foreach (reject_log[i])
      if (reject_log[i][SUR_R_CLORDID +: 64] == fields.clordid && reject_log[i][SUR_R_SESSION +: 4] == fields.session)
        return reject_log[i][SUR_R_REASON +: 8];
    foreach (egress_log[i])
      if (egress_log[i].data[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL &&
          egress_log[i].data[SUR_G_CLORDID_LO +: 32] == fields.clordid[31:0] && egress_log[i].dest == fields.session)
        return 0;
    return -1;
  endfunction

  // An event sent at once could launch ahead of the requests still in flight, so the gate is let
  // go quiet first.
  task answer(bit [255:0] data);
    env.wait_quiet();
    deliver(data);
  endtask

  task read_stamp(output bit [31:0] stamp);
    env.wait_quiet();
    env.axil.read_ok(SUR_REG_STAMP, stamp);
  endtask

  task finish_books();
    env.wait_quiet();
    env.check_positions();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Short sales up to the locate and one share past it, a pair with no entry, the rank of LOCATE and
// LONG_SALE, and the long-sale rule against a net position built by fills
class sur_test_locate_limits extends sur_locate_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_evt_order  first;
    sur_evt_order  second;
    sur_evt_order  bought;
    sur_evt_order  long_a;
    sur_evt_order  long_b;
    sur_evt_order  shorted;
    sur_evt_order  spare;
    sur_limit_info tight;
    sur_order_fields fields;

    env.reset();
    env.wait_init();
    locate_setup();

    // up to the locate and one share past it
    locate(11, 500, 300, 5'b0, "new pair");
    locate_is(11, 500, 300, 0, "entry created by LOCATE");
    place(short_sale(11, 500, 200), SUR_RSN_NONE, "short sale of 200 on a locate of 300", first);
    place(short_sale(11, 500, 100), SUR_RSN_NONE, "short sale up to the locate", second);
    expect_order(short_sale(11, 500, 1), SUR_RSN_LOCATE, "one share past the locate");
    expect_order(sell(11, 500, 1000), SUR_RSN_NONE, "long sale of the same pair, no locate needed");
    locate_is(11, 500, 300, 300, "two short sales working");
    locate(11, 500, 1, 5'b0, "one more share located");
    place(short_sale(11, 500, 1), SUR_RSN_NONE, "the located share", spare);
    locate_is(11, 500, 301, 301, "three short sales working");

    // no position entry counts as a locate of zero
    expect_order(short_sale(11, 501, 1), SUR_RSN_LOCATE, "pair with no position entry");
    no_entry(11, 501, "short sale refused for a pair with no entry");
    locate(11, 502, 0, 5'b0, "zero delta creates the entry");
    expect_order(short_sale(11, 502, 1), SUR_RSN_LOCATE, "entry with a locate of zero");

    // rank: POSITION and OPEN_SELL ahead of LOCATE, DUPLICATE_ID too
    tight = new();
    tight.max_position = 64'd150;
    flagged_account(13, 1, 2, 1'b0, tight);
    tight = new();
    tight.max_sell = 64'd500_000_000;
    flagged_account(14, 1, 3, 1'b0, tight);
    expect_order(short_sale(13, 503, 200), SUR_RSN_POSITION, "short sale past max position and locate");
    expect_order(short_sale(13, 503, 100), SUR_RSN_LOCATE, "short sale within max position, no locate");
    expect_order(short_sale(14, 503, 100), SUR_RSN_OPEN_SELL, "short sale past open sell and locate");
    fields = short_sale(11, 503, 100);
    fields.clordid = first.fields.clordid;
    fields.session = first.fields.session;
    expect_order(fields, SUR_RSN_DUPLICATE_ID, "short sale with a live ID and no locate");
    flagged_account(32, 1, 2, 1'b1);
    expect_order(sell(32, 503, 200), SUR_RSN_POSITION, "long sale past max position and holding");
    expect_order(sell(32, 503, 100), SUR_RSN_LONG_SALE, "long sale within max position, nothing held");

    // the long-sale rule against fills
    expect_order(sell(31, 504, 100), SUR_RSN_LONG_SALE, "long sale with no position");
    place(buy(31, 504, 300), SUR_RSN_NONE, "buy of 300", bought);
    expect_order(sell(31, 504, 100), SUR_RSN_LONG_SALE, "an open buy holds nothing yet");
    answer(fill(bought, 300, 0));
    place(sell(31, 504, 200), SUR_RSN_NONE, "long sale of 200 with 300 held", long_a);
    place(sell(31, 504, 100), SUR_RSN_NONE, "long sale up to the holding", long_b);
    expect_order(sell(31, 504, 1), SUR_RSN_LONG_SALE, "one share past the holding");

    // short sales are not subject to LONG_SALE and use up no holding
    expect_order(short_sale(31, 504, 100), SUR_RSN_LOCATE, "short sale of the flagged account, no locate");
    locate(31, 504, 100, 5'b0, "locate on the flagged pair");
    place(short_sale(31, 504, 100), SUR_RSN_NONE, "short sale of the flagged account", shorted);
    answer(fill(long_a, 50, 150));
    expect_order(sell(31, 504, 1), SUR_RSN_LONG_SALE, "a fill moves net and open sell together");
    answer(report(SUR_EV_UNSOL_CANCEL, long_b, 0));
    expect_order(sell(31, 504, 100), SUR_RSN_NONE, "long sale once a close frees the holding");
    expect_order(sell(31, 504, 1), SUR_RSN_LONG_SALE, "the holding is used up again");
    locate_is(31, 504, 100, 100, "short sale working beside the long sales");

    // the flag off and on
    flagged_account(31, 1, 1, 1'b0);
    expect_order(sell(31, 504, 1), SUR_RSN_NONE, "flag cleared");
    flagged_account(31, 1, 1, 1'b1);
    expect_order(sell(31, 504, 1), SUR_RSN_LONG_SALE, "flag set again");
    expect_order(buy(31, 504, 100, 9_900_000), SUR_RSN_NONE, "buys are not subject to the rule");

    finish_books();
  endtask
endclass

// LC1 and LC3: the short bit in the wash store and the gate cancel, the side code of cancels and
// replaces, and no cancel from an order rejected with LOCATE or LONG_SALE
class sur_test_locate_wash extends sur_locate_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_evt_order    resting;
    sur_evt_order    crossing;
    sur_evt_order    long_sale;
    sur_evt_order    rest_buy;
    sur_order_fields fields;
    int              cancels;

    env.reset();
    env.wait_init();
    locate_setup();

    // LC1: a resting short sale cancelled by a crossing buy under CANCEL_OLD
    locate(21, 510, 1000, 5'b0, "locate of the resting short sale");
    place(short_sale(21, 510, 100), SUR_RSN_NONE, "resting short sale at 10.00", resting);
    answer(report(SUR_EV_ACK, resting, 100));
    cancels = gate_cancels();
    place(buy(22, 510, 100), SUR_RSN_WASH_RETRY, "buy of the group crossing the short sale", crossing);
    expect_gates(cancels + 1, "one gate cancel for the short sale");
    foreach (egress_log[i])
      if (egress_log[i].data[SUR_G_MSG +: 8] == SUR_EGR_GATE_CANCEL &&
          egress_log[i].data[SUR_G_TOKEN +: 32] == resting.token && egress_log[i].data[SUR_G_SIDE +: 8] != SUR_SIDE_SHORT)
        error($sformatf("gate cancel of the short sale gives side %0d", egress_log[i].data[SUR_G_SIDE +: 8]));

    // the side code of a cancel or replace must be the target's
    fields = env.cancel_of(resting.fields);
    fields.side = SUR_SIDE_SELL;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "cancel of a short sale with side 2");
    fields = env.replace_of(resting.fields, 50, 10_000_000);
    fields.side = SUR_SIDE_SELL;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "replace of a short sale with side 2");
    place(sell(21, 511, 100, 10_100_000), SUR_RSN_NONE, "long sale", long_sale);
    fields = env.cancel_of(long_sale.fields);
    fields.side = SUR_SIDE_SHORT;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "cancel of a long sale with side 3");
    fields = env.replace_of(long_sale.fields, 50, 10_100_000);
    fields.side = SUR_SIDE_SHORT;
    expect_order(fields, SUR_RSN_ORDER_MISMATCH, "replace of a long sale with side 3");
    expect_order(env.cancel_of(resting.fields), SUR_RSN_NONE, "cancel of the short sale with side 3");
    answer(report(SUR_EV_CANCEL_ACK, resting, 0));
    expect_order(buy(22, 510, 100), SUR_RSN_NONE, "buy once the short sale closed");
    locate_is(21, 510, 1000, 0, "short sale cancelled");

    // LC3: LOCATE ranks ahead of WASH_RETRY, so the order marks no slot and sends no cancel
    locate(21, 512, 50, 5'b0, "locate of 50");
    place(buy(22, 512, 100), SUR_RSN_NONE, "resting buy at 10.00", rest_buy);
    answer(report(SUR_EV_ACK, rest_buy, 100));
    cancels = gate_cancels();
    expect_order(short_sale(21, 512, 100), SUR_RSN_LOCATE, "short sale past its locate that crosses the buy");
    expect_order(sell(23, 512, 100), SUR_RSN_LONG_SALE, "long sale with nothing held that crosses the buy");
    expect_gates(cancels, "no gate cancel from LOCATE or LONG_SALE");
    expect_order(short_sale(21, 512, 50), SUR_RSN_WASH_RETRY, "short sale within its locate crossing the buy");
    expect_gates(cancels + 1, "the slot was left unmarked");
    foreach (egress_log[i])
      if (egress_log[i].data[SUR_G_MSG +: 8] == SUR_EGR_GATE_CANCEL &&
          egress_log[i].data[SUR_G_TOKEN +: 32] == rest_buy.token && egress_log[i].data[SUR_G_SIDE +: 8] != SUR_SIDE_BUY)
        error($sformatf("gate cancel of the buy gives side %0d", egress_log[i].data[SUR_G_SIDE +: 8]));
    locate_is(21, 512, 50, 0, "no short sale taken");

    finish_books();
  endtask

  task expect_gates(int count, string what);
    env.wait_quiet();
    env.wait_cycles(40);
    if (gate_cancels() != count)
      error($sformatf("%s: %0d gate cancels on egress, expected %0d", what, gate_cancels(), count));
  endtask
endclass

// Requests that meet on a pair: LC2 with a fill and with a LOCATE just ahead of a new short sale,
// a replace of a short sale on top of the original's open short with a fill next to it, and a
// locate lowered below the open short while short sales are in flight
class sur_test_locate_slots extends sur_locate_test;
  int gaps;

  function new(sur_env env);
    super.new(env);
    gaps = 12;
    void'($value$plusargs("gaps=%d", gaps));
  endfunction

  // The verdict that the stamp asks for, against the port log
  task judge(sur_order_fields fields, bit counted, int when_counted, int otherwise, string what);
    int seen = verdict_of(fields);
    int want = counted ? when_counted : otherwise;
    if (seen != want)
      error($sformatf("%s: %s, expected %s with the %s %s", what, seen < 0 ? "no verdict" : sur_reason_name(seen),
                      sur_reason_name(want), counted ? "operation ahead" : "operation behind", "in its stamp"));
  endtask

  // The last data word of a command is written a few cycles before its TBL_ADDR and TBL_CMD writes
  task wait_last_data_word();
    do
      @(posedge env.vif.clk);
    while (!(env.vif.s_axil_awvalid === 1'b1 && env.vif.s_axil_awready === 1'b1 &&
             env.vif.s_axil_awaddr == SUR_REG_TBL_DATA + 16'(4 * (SUR_TBL_DATA_WORDS - 1))));
  endtask

  task body();
    sur_evt_order    first;
    sur_evt_order    replacement;
    sur_evt_order    working[$];
    sur_order_fields next;
    sur_order_fields late[$];
    bit [31:0]       stamp;
    bit [31:0]       seen;
    bit              counted;
    int              ahead;
    int              symbol;
    sur_cmd          cmd;

    env.reset();
    env.wait_init();
    locate_setup(128);

    // LC2: the fill that closes S1 just ahead of S2
    ahead = 0;
    for (int gap = 0; gap < gaps; gap++) begin
      symbol = 500 + gap;
      locate(11, symbol, 150, 5'b0, "locate of 150");
      place(short_sale(11, symbol, 100), SUR_RSN_NONE, "S1 of 100", first);
      answer(report(SUR_EV_ACK, first, 100));
      read_stamp(stamp);
      env.send_event(fill(first, 100, 0));
      env.wait_cycles(gap);
      next = short_sale(11, symbol, 100);
      expect_order(next, -1, $sformatf("S2 of 100, %0d cycles after the fill", gap));
      events_taken();
      env.wait_quiet();
      seen    = stamp_of(next);
      counted = 16'(seen[15:0] - stamp[15:0]) > 0;
      ahead  += counted;
      // behind the fill S2 meets 0 + 100 > 50, ahead of it 100 + 100 > 150
      judge(next, counted, SUR_RSN_LOCATE, SUR_RSN_LOCATE, $sformatf("S2 %0d cycles after the fill", gap));
      locate_is(11, symbol, 50, 0, "after the fill");
    end
    $display("[%0d] LC2: %0d of %0d S2 launched behind the fill", env.vif.cycle, ahead, gaps);
    if (ahead == 0)
      error("no S2 launched behind the fill of S1");

    // the same with a LOCATE of -100 just ahead of S2, on a locate of 150 and no open short
    ahead = 0;
    for (int gap = 0; gap < gaps; gap++) begin
      symbol = 520 + gap;
      locate(11, symbol, 150, 5'b0, "locate of 150");
      read_stamp(stamp);
      fork
        env.locate(11, symbol, -100, cmd);
      join_none
      wait_last_data_word();
      env.wait_cycles(gap);
      next = short_sale(11, symbol, 100);
      expect_order(next, -1, $sformatf("S2 of 100, %0d cycles after the LOCATE data", gap));
      env.wait_quiet();
      env.wait_cycles(300);
      env.wait_quiet();
      seen    = stamp_of(next);
      counted = 16'(seen[31:16] - stamp[31:16]) > 0;
      ahead  += counted;
      judge(next, counted, SUR_RSN_LOCATE, SUR_RSN_NONE, $sformatf("S2 %0d cycles after the LOCATE data", gap));
      locate_is(11, symbol, 50, counted ? 0 : 100, "after the LOCATE of -100");
    end
    $display("[%0d] case 29: %0d of %0d S2 launched behind the LOCATE", env.vif.cycle, ahead, gaps);
    if (ahead == 0)
      error("no S2 launched behind the LOCATE");

    // a replace of a short sale is checked on top of the original's open short
    locate(12, 540, 300, 5'b0, "locate of 300");
    place(short_sale(12, 540, 200), SUR_RSN_NONE, "short sale of 200", first);
    answer(report(SUR_EV_ACK, first, 200));
    expect_order(env.replace_of(first.fields, 150, 10_000_000), SUR_RSN_LOCATE, "replace to 150: 200 + 150 > 300");
    place(env.replace_of(first.fields, 100, 10_000_000), SUR_RSN_NONE, "replace to 100: 200 + 100 = 300",
          replacement);
    locate_is(12, 540, 300, 300, "original and replacement both held");
    answer(replace_ack(first, replacement, 100));
    locate_is(12, 540, 300, 100, "replace ack releases the original");

    // a fill of the original in the slots around its replace (case 34)
    for (int gap = 0; gap < gaps; gap++) begin
      symbol = 550 + gap;
      locate(12, symbol, 300, 5'b0, "locate of 300");
      place(short_sale(12, symbol, 200), SUR_RSN_NONE, "short sale of 200", first);
      answer(report(SUR_EV_ACK, first, 200));
      env.send_event(fill(first, 50, 150));
      env.wait_cycles(gap);
      next = env.replace_of(first.fields, gap % 2 == 0 ? 100 : 101, 10_000_000);
      expect_order(next, gap % 2 == 0 ? SUR_RSN_NONE : SUR_RSN_LOCATE,
                   $sformatf("replace to %0d, %0d cycles after a fill of 50", gap % 2 == 0 ? 100 : 101, gap));
      events_taken();
      env.wait_quiet();
      if (gap % 2 == 0) begin
        replacement = new();
        replacement.fields = next;
        replacement.token  = env.model.token_of(env.model.index_map[env.model.index_key(next.session, next.clordid)]);
        answer(replace_ack(first, replacement, 50));
        locate_is(12, symbol, 250, 50, "replace acked with 50 left after the fill");
      end else begin
        locate_is(12, symbol, 250, 150, "replace refused, the original keeps 150");
      end
    end

    // a locate lowered below the open short while short sales are in flight (case 33). The
    // short sales go out once the command's data is written, so that it launches among them.
    locate(21, 580, 1000, 5'b0, "locate of 1000");
    read_stamp(stamp);
    fork
      env.locate(21, 580, -700, cmd);
    join_none
    wait_last_data_word();
    for (int i = 0; i < 12; i++) begin
      next = short_sale(21, 580, 100, 10_000_000 + 1000 * i);
      late.push_back(next);
      expect_order(next, -1, $sformatf("short sale %0d of 100 beside a cut to 300", i));
    end
    env.wait_quiet();
    env.wait_cycles(300);
    env.wait_quiet();
    begin
      longint open_short = 0;
      int     behind     = 0;
      foreach (late[i]) begin
        int want;
        seen    = stamp_of(late[i]);
        counted = 16'(seen[31:16] - stamp[31:16]) > 0;
        behind += counted;
        want    = open_short + 100 > (counted ? 300 : 1000) ? SUR_RSN_LOCATE : SUR_RSN_NONE;
        judge(late[i], counted, want, want, $sformatf("short sale %0d", i));
        if (verdict_of(late[i]) == 0) begin
          sur_evt_order order = new();
          order.fields = late[i];
          order.token  = env.model.token_of(env.model.index_map[env.model.index_key(late[i].session,
                                                                                    late[i].clordid)]);
          working.push_back(order);
          open_short += 100;
        end
      end
      $display("[%0d] case 33: the cut landed ahead of %0d of %0d short sales, %0d of them working", env.vif.cycle,
               behind, late.size(), working.size());
      if (behind == 0 || behind == late.size())
        error($sformatf("the cut landed behind %0d of %0d short sales, not among them", behind, late.size()));
      locate_is(21, 580, 300, open_short, "working short sales untouched by the cut");
      while (working.size() > 0 && open_short + 100 > 300) begin
        expect_order(short_sale(21, 580, 100, 9_000_000), SUR_RSN_LOCATE, "short sale while the open short is above");
        answer(report(SUR_EV_UNSOL_CANCEL, working.pop_front(), 0));
        open_short -= 100;
      end
      expect_order(short_sale(21, 580, 100, 9_000_000), SUR_RSN_NONE, "short sale once the open short is back under");
    end

    finish_books();
  endtask
endclass

// LOCATE outcomes, LC4, LC5, saturation and a refused read, at reduced position sets so that a
// pair can find both sets full
class sur_test_locate_cmd extends sur_locate_test;
  localparam longint LOCATE_MAX = 64'sh0000_7FFF_FFFF_FFFF;
  localparam longint LOCATE_MIN = -64'sh0000_8000_0000_0000;

  function new(sur_env env);
    super.new(env);
  endfunction

  // Nine pairs whose keys share both candidate sets
  function void crowded(output int accounts[$], output int symbols[$]);
    int        sets[2];
    bit [27:0] key;
    accounts.delete();
    symbols.delete();
    key     = env.model.pos_key(100, 600);
    sets[0] = env.model.pos_set(key, 0);
    sets[1] = env.model.pos_set(key, 1);
    // The search goes on past symbol 615 at small account counts, such as those of the coverage build.
    for (int symbol = 600; symbol < env.cfg.symbols && accounts.size() < 9; symbol++)
      for (int account = 100; account < env.cfg.accounts && accounts.size() < 9; account++) begin
        key = env.model.pos_key(account, symbol);
        if (env.model.pos_set(key, 0) == sets[0] && env.model.pos_set(key, 1) == sets[1]) begin
          accounts.push_back(account);
          symbols.push_back(symbol);
        end
      end
  endfunction

  task flip(bit [15:0] address, int bit_a, int bit_b);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_mem(SUR_TID_POSITION, address, bit_a, bit_b, ok, bits);
    if (!ok)
      error("no RAM path for POSITION");
    env.model.inject(SUR_TID_POSITION, address, 2);
  endtask

  task body();
    sur_evt_order    order;
    sur_cmd          cmd;
    bit [511:0]      data;
    int              accounts[$];
    int              symbols[$];
    bit [27:0]       key;
    bit [15:0]       word;

    env.reset();
    env.wait_init();
    locate_setup();

    // both sets full first, while no other entry is placed
    crowded(accounts, symbols);
    if (accounts.size() < 9) begin
      error($sformatf("only %0d pairs share both position sets", accounts.size()));
      return;
    end
    env.axil.max_delay = 0;
    for (int symbol = 600; symbol < 616; symbol++)
      env.simple_symbol(symbol, 0, 0, 10_000_000, 1000);
    foreach (accounts[i])
      if (!env.accounts.exists(accounts[i]))
        env.simple_account(accounts[i], 1, 1);
    env.axil.max_delay = 3;
    for (int i = 0; i < 8; i++)
      locate(accounts[i], symbols[i], 100 + i, 5'b0, $sformatf("pair %0d of the two sets", i));
    locate(accounts[8], symbols[8], 100, 5'b01000, "both sets full");
    no_entry(accounts[8], symbols[8], "NOT_FOUND writes nothing");
    expect_order(short_sale(accounts[8], symbols[8], 100), SUR_RSN_LOCATE,
                 "short sale where no entry fits ranks LOCATE");
    expect_order(buy(accounts[8], symbols[8], 100), SUR_RSN_POSITION_FULL, "buy where no entry fits");
    place(short_sale(accounts[3], symbols[3], 103), SUR_RSN_NONE, "short sale up to a locate in a full set", order);
    locate_is(accounts[3], symbols[3], 103, 103, "short sale in a full set");

    // found and created
    locate(11, 500, 40, 5'b0, "created");
    locate_is(11, 500, 40, 0, "new entry holds the delta");
    locate(11, 500, -15, 5'b0, "found");
    locate_is(11, 500, 25, 0, "delta added");
    place(buy(11, 500, 100), SUR_RSN_NONE, "buy on the pair", order);
    answer(fill(order, 100, 0));
    locate(11, 500, 5, 5'b0, "found beside a net position");
    env.wait_quiet();
    env.table_read(SUR_TID_POSITION, 11, cmd, 500);
    if (longint'($signed(cmd.read_obs[SUR_POS_NET +: 64])) != 100 || cmd.read_obs[SUR_POS_LOCATE +: 48] != 30)
      error("LOCATE changed a field other than the locate");

    // LC4: an overfill leaves the locate negative, and +50 brings it to 0 only
    locate(12, 510, 100, 5'b0, "locate of 100");
    place(short_sale(12, 510, 100), SUR_RSN_NONE, "short sale of 100", order);
    answer(report(SUR_EV_ACK, order, 100));
    answer(fill(order, 150, 0));
    locate_is(12, 510, -50, 0, "overfill of 150");
    locate(12, 510, 50, 5'b0, "+50 on a locate of -50");
    locate_is(12, 510, 0, 0, "deficit covered");
    expect_order(short_sale(12, 510, 1), SUR_RSN_LOCATE, "no share funded by covering the deficit");
    locate(12, 510, 1, 5'b0, "+1");
    expect_order(short_sale(12, 510, 1), SUR_RSN_NONE, "one share funded");

    // saturation at 2^47-1 and -2^47, by command and by fill
    locate(12, 511, LOCATE_MAX, 5'b0, "locate of 2^47-1");
    locate(12, 511, 1, 5'b0, "one past the top");
    locate_is(12, 511, LOCATE_MAX, 0, "saturated at 2^47-1");
    locate(12, 511, LOCATE_MIN, 5'b0, "-2^47 on 2^47-1");
    locate_is(12, 511, -1, 0, "2^47-1 - 2^47");
    locate(12, 511, LOCATE_MIN, 5'b0, "-2^47 on -1");
    locate_is(12, 511, LOCATE_MIN, 0, "saturated at -2^47");
    locate(12, 512, 1000, 5'b0, "locate of 1000");
    place(short_sale(12, 512, 1000), SUR_RSN_NONE, "short sale of 1000", order);
    locate(12, 512, LOCATE_MIN, 5'b0, "-2^47 with a short sale working");
    locate(12, 512, -1000, 5'b0, "to the floor");
    answer(fill(order, 400, 600));
    locate_is(12, 512, LOCATE_MIN, 600, "a fill at the floor stays there");

    // a POSITION write sets the locate and open short, and a read returns them
    data = '0;
    data[SUR_POS_LOCATE +: 48]     = 48'(-12345);
    data[SUR_POS_OPEN_SHORT +: 48] = 48'd777;
    data[SUR_PW_SYMBOL +: 16]      = 16'd513;
    env.table_write(SUR_TID_POSITION, 12, data, 16);
    locate_is(12, 513, -12345, 777, "POSITION write");
    locate(12, 513, 345, 5'b0, "found after a POSITION write");
    locate_is(12, 513, -12000, 777, "LOCATE leaves the open short");
    // no short sale of the pair is live, so the open short goes back to zero for the end-of-run check
    data[SUR_POS_LOCATE +: 48]     = 48'(-12000);
    data[SUR_POS_OPEN_SHORT +: 48] = '0;
    env.table_write(SUR_TID_POSITION, 12, data, 16);

    // a read of LOCATE and an address past the accounts are refused
    data = '0;
    data[SUR_PW_SYMBOL +: 16] = 16'd500;
    env.axil.table_cmd(SUR_TID_LOCATE, 1'b0, 16'd11, data, 16, 16, cmd);
    if (!cmd.status_obs[SUR_TBL_ST_BAD_CMD])
      error($sformatf("LOCATE read ends with TBL_STATUS 0x%02h, BAD_CMD expected", cmd.status_obs));
    env.axil.table_cmd(SUR_TID_LOCATE, 1'b1, 16'(SUR_ACCOUNTS), data, 16, 0, cmd);
    if (!cmd.status_obs[SUR_TBL_ST_BAD_CMD])
      error($sformatf("LOCATE past the accounts ends with TBL_STATUS 0x%02h, BAD_CMD expected", cmd.status_obs));
    if (env.cfg.accounts < SUR_ACCOUNTS) begin
      env.axil.table_cmd(SUR_TID_LOCATE, 1'b1, 16'(env.cfg.accounts), data, 16, 0, cmd);
      if (!cmd.status_obs[SUR_TBL_ST_BAD_CMD])
        error($sformatf("LOCATE past the configured accounts ends with TBL_STATUS 0x%02h, BAD_CMD expected",
                        cmd.status_obs));
    end
    locate_is(11, 500, 30, 0, "refused commands change nothing");


    // LC5: a pair not found while a candidate set reads with a double-bit error
    key  = env.model.pos_key(12, 520);
    word = 16'(env.model.pos_set(key, 0));
    flip(word, 10, 11);
    locate(12, 520, 500, 5'b00010, "pair not found beside a double-bit error");
    expect_order(short_sale(12, 520, 100), SUR_RSN_ECC, "short sale on the pair of the damaged set");
    flip(word, 10, 11);
    env.clear_lock(12);
    no_entry(12, 520, "nothing written");

    // a pair found in a good set beside a double-bit error in the other
    key  = env.model.pos_key(11, 500);
    word = 16'((1 - env.model.pos[key].sub) << 15 | env.model.pos_set(key, 1 - env.model.pos[key].sub));
    flip(word, 20, 21);
    locate(11, 500, 5, 5'b00010, "pair found beside a double-bit error");
    flip(word, 20, 21);
    locate_is(11, 500, 35, 0, "added beside the damaged set");

    // a pair held only in a damaged set counts as not found
    word = 16'(env.model.pos[key].sub << 15 | env.model.pos[key].set);
    flip(word, 30, 31);
    locate(11, 500, 5, 5'b00010, "pair in the damaged set");
    flip(word, 30, 31);
    locate_is(11, 500, 35, 0, "nothing added to a pair it could not read");

    finish_books();
  endtask
endclass

// Memory errors in the locate and open short of the position word: single-bit errors corrected,
// double-bit errors detected. The stored word holds the ways one after another, each a valid bit,
// the 28-bit key and the record, so the new fields of way w start at bit
// w * (29 + SUR_POS_W) + 29 + SUR_POS_LOCATE.
class sur_test_locate_ecc extends sur_locate_test;
  int all_bits;

  function new(sur_env env);
    super.new(env);
    all_bits = $test$plusargs("all_bits");
  endfunction

  task flip(bit [15:0] address, int bit_a, int bit_b);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_mem(SUR_TID_POSITION, address, bit_a, bit_b, ok, bits);
    if (!ok)
      error("no RAM path for POSITION");
    env.model.inject(SUR_TID_POSITION, address, bit_b < 0 ? 1 : 2);
  endtask

  task body();
    sur_evt_order order;
    sur_cmd       cmd;
    bit [27:0]    key;
    bit [15:0]    word;
    int           bits;
    int           way_bits;
    int           first;
    int           field_bits[$];
    int           sent;
    bit           ok;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    locate_setup();

    sent = 0;
    locate(11, 500, 5000, 5'b0, "locate of 5000");
    place(short_sale(11, 500, 700), SUR_RSN_NONE, "short sale of 700", order);
    env.wait_quiet();
    key  = env.model.pos_key(11, 500);
    word = 16'(env.model.pos[key].sub << 15 | env.model.pos[key].set);

    env.mem_bits(SUR_TID_POSITION, bits);
    if (bits == 0) begin
      error("sur_mem_paths.svh names no POSITION RAM");
      return;
    end
    way_bits = 1 + 28 + SUR_POS_W;
    first    = env.model.pos[key].way * way_bits + 1 + 28 + SUR_POS_LOCATE;
    for (int i = 0; i < 96; i++)
      if (all_bits || i % 16 == 0 || i == 47 || i == 95)
        field_bits.push_back(first + i);
    $display("[%0d] %0d stored bits, way %0d: locate and open short from bit %0d, %0d bits tried",
             env.vif.cycle, bits, env.model.pos[key].way, first, field_bits.size());

    // single-bit errors: read back corrected, and an order on the pair passes
    // An accepted order writes the word back with fresh check bits, so its error is not flipped back.
    // Eight orders at most, so that the sell side of the wash entry keeps room.
    foreach (field_bits[i]) begin
      flip(word, field_bits[i], -1);
      env.table_read(SUR_TID_POSITION, 11, cmd, 500);
      if (!cmd.status_obs[SUR_TBL_ST_SINGLE])
        error($sformatf("single-bit error at bit %0d not reported", field_bits[i]));
      if (i % 4 == 0 && sent < 8) begin
        sent++;
        expect_order(short_sale(11, 500, 10), SUR_RSN_NONE, $sformatf("short sale over a single-bit error at %0d",
                                                                         field_bits[i]));
        env.wait_quiet();
      end else begin
        flip(word, field_bits[i], -1);
      end
    end
    locate_is(11, 500, 5000, 700 + 10 * sent, "after the single-bit errors");

    // Double-bit errors go into an even bit and the odd one above it, so that both lie in one lane
    // of check bits. The read reports DOUBLE and a short sale on the pair fails ECC.
    foreach (field_bits[i]) begin
      int pair = field_bits[i] & ~1;
      if (pair < first)
        pair += 2;
      if (!all_bits && i % 2 == 1)
        continue;
      flip(word, pair, pair + 1);
      env.table_read(SUR_TID_POSITION, 11, cmd, 500);
      if (!cmd.status_obs[SUR_TBL_ST_DOUBLE])
        error($sformatf("double-bit error at bits %0d and %0d not reported", pair, pair + 1));
      if (i == 0) begin
        expect_order(short_sale(11, 500, 10), SUR_RSN_ECC, "short sale over a double-bit error");
        env.wait_quiet();
        env.clear_lock(11);
      end
      flip(word, pair, pair + 1);
    end
    locate_is(11, 500, 5000, 700 + 10 * sent, "after the double-bit errors");
    finish_books();
  endtask
endclass

function automatic sur_test sur_make_locate_test(string name, sur_env env);
  case (name)
    "locate_limits": begin
      sur_test_locate_limits test = new(env);
      return test;
    end
    "locate_wash": begin
      sur_test_locate_wash test = new(env);
      return test;
    end
    "locate_slots": begin
      sur_test_locate_slots test = new(env);
      return test;
    end
    "locate_cmd": begin
      sur_test_locate_cmd test = new(env);
      return test;
    end
    "locate_ecc": begin
      sur_test_locate_ecc test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
