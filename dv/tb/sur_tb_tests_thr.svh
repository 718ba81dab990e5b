// Top-level tests of the token buckets, the repeat window and the kill switches

// A refill interval of about four seconds of time_ns, so that no token comes back within a test
localparam bit [31:0] SUR_THR_FROZEN = 32'hFFFF_FFFF;

virtual class sur_thr_test extends sur_test;
  int rotation;

  function new(sur_env env);
    super.new(env);
    rotation = 0;
  endfunction

  // accounts 1 to 4 in groups 1 to 4, symbols 100 to 131
  task setup();
    env.reset();
    env.wait_init();
    for (int group = 1; group <= 4; group++)
      env.put_group(group, SUR_POLICY_REJECT_NEW);
    for (int account = 1; account <= 4; account++)
      env.simple_account(account, account, 1);
    for (int symbol = 100; symbol < 132; symbol++)
      env.simple_symbol(symbol);
  endtask

  // A good buy. The symbols rotate so that no wash side fills up, and every order is a buy
  // so that none crosses another.
  function sur_order_fields fresh(int session, int account, int qty = 100);
    rotation++;
    return env.order(session, account, 100 + rotation % 32, 1'b0, qty, 100_000_000);
  endfunction

  function sur_order_fields same_as(sur_order_fields fields, int session);
    return env.order(session, fields.account, fields.symbol, fields.side == SUR_SIDE_SELL, fields.qty,
                     fields.price, fields.otype == SUR_ORD_MARKET);
  endfunction

  task burst(int session, int account, int tokens, int reason, string note);
    for (int i = 0; i < tokens; i++)
      expect_order(fresh(session, account), SUR_RSN_NONE, $sformatf("%s, token %0d", note, i));
    expect_order(fresh(session, account), reason, $sformatf("%s, empty", note));
  endtask

  // random orders on sessions and accounts below the given counts, checked by the model alone
  task flow(int count, int sessions, int accounts);
    sur_order_fields working[$];
    for (int i = 0; i < count; i++) begin
      sur_order_fields fields;
      int roll = $urandom_range(99);
      if (roll < 10 && working.size() > 0)
        fields = env.cancel_of(working[$urandom_range(working.size() - 1)]);
      else if (roll < 20 && working.size() > 0) begin
        sur_order_fields target = working[$urandom_range(working.size() - 1)];
        fields = env.replace_of(target, target.qty + 100, target.price);
      end else begin
        fields = fresh($urandom_range(sessions - 1), $urandom_range(accounts, 1), 100 * $urandom_range(1, 3));
        if (roll > 95)
          fields.price = 200_000_000;
        if (working.size() < 64)
          working.push_back(fields);
      end
      env.send(fields, -1, "", $urandom_range(3) == 0 ? $urandom_range(40) : 0);
    end
    env.wait_quiet();
  endtask

  task finish_thr(int min_throttled, int min_repeats);
    env.wait_quiet();
    env.model.thr.report();
    if (env.model.thr.error_count != 0)
      error($sformatf("%0d throttle model errors", env.model.thr.error_count));
    if (env.model.thr.throttled < min_throttled)
      error($sformatf("%0d orders throttled, the test needs %0d", env.model.thr.throttled, min_throttled));
    if (env.model.thr.repeats < min_repeats)
      error($sformatf("%0d orders repeated, the test needs %0d", env.model.thr.repeats, min_repeats));
    env.check_registers();
  endtask
endclass

// Session buckets: exhaustion, tokens kept by later rejects, refill, and off
class sur_test_thr_session extends sur_thr_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields first;
    sur_order_fields fields;

    setup();
    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    env.write_reg(SUR_REG_THR_SESS, 32'd3);

    first = fresh(0, 1);
    expect_order(first, SUR_RSN_NONE, "session 0, token 0");
    expect_order(fresh(0, 2), SUR_RSN_NONE, "session 0, token 1, another account");
    expect_order(fresh(0, 3), SUR_RSN_NONE, "session 0, token 2");
    expect_order(fresh(0, 1), SUR_RSN_THROTTLE_SESS, "session 0 empty");
    expect_order(fresh(0, 4), SUR_RSN_THROTTLE_SESS, "session 0 empty, another account");
    expect_order(env.cancel_of(first), SUR_RSN_NONE, "cancel with the session bucket empty");
    burst(1, 1, 3, SUR_RSN_THROTTLE_SESS, "session 1 has its own bucket");

    // a token taken stays taken when a later check rejects the order
    fields = fresh(2, 1);
    fields.price = 200_000_000;
    expect_order(fields, SUR_RSN_COLLAR, "collar reject takes a token");
    burst(2, 1, 2, SUR_RSN_THROTTLE_SESS, "session 2 after the collar reject");

    // a lower reason takes none
    for (int i = 0; i < 4; i++)
      expect_order(env.order(3, 1, 999), SUR_RSN_SYMBOL_UNKNOWN, "unknown symbol takes no token");
    expect_order(env.order(3, 9, 100), SUR_RSN_ACCOUNT_UNKNOWN, "unknown account takes no token");
    burst(3, 2, 3, SUR_RSN_THROTTLE_SESS, "session 3 after lower rejects");

    // four refills of 1 us fill the buckets again
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd1000);
    env.wait_cycles(1500);
    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    burst(0, 1, 3, SUR_RSN_THROTTLE_SESS, "session 0 refilled");
    burst(2, 3, 3, SUR_RSN_THROTTLE_SESS, "session 2 refilled");

    // a steady flow against a 200 ns refill
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd200);
    flow(400, 4, 4);
    env.write_reg(SUR_REG_THR_SESS, 32'd1);
    flow(200, 2, 4);

    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    env.write_reg(SUR_REG_THR_SESS, 32'd0);
    for (int i = 0; i < 6; i++)
      expect_order(fresh(0, 1), SUR_RSN_NONE, "session bucket off");
    finish_thr(20, 0);
  endtask
endclass

// Account buckets, alone and behind the session bucket
class sur_test_thr_account extends sur_thr_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields first;
    sur_order_fields fields;

    setup();
    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    env.write_reg(SUR_REG_THR_ACCT, 32'd2);

    first = fresh(0, 1);
    expect_order(first, SUR_RSN_NONE, "account 1, token 0");
    expect_order(fresh(5, 1), SUR_RSN_NONE, "account 1, token 1, another session");
    expect_order(fresh(9, 1), SUR_RSN_THROTTLE_ACCT, "account 1 empty");
    expect_order(env.cancel_of(first), SUR_RSN_NONE, "cancel with the account bucket empty");
    expect_order(env.replace_of(fresh(0, 1), 200, 100_000_000), SUR_RSN_UNKNOWN_ORDER,
                 "replace of an unknown order takes no token");
    burst(0, 2, 2, SUR_RSN_THROTTLE_ACCT, "account 2 has its own bucket");
    fields = fresh(0, 3);
    fields.price = 200_000_000;
    expect_order(fields, SUR_RSN_COLLAR, "collar reject takes an account token");
    burst(1, 3, 1, SUR_RSN_THROTTLE_ACCT, "account 3 after the collar reject");

    // both kinds: the session bucket is checked first, and keeps its token when the account is empty
    env.write_reg(SUR_REG_THR_SESS, 32'd3);
    expect_order(fresh(6, 4), SUR_RSN_NONE, "session 6 token 0, account 4 token 0");
    expect_order(fresh(6, 4), SUR_RSN_NONE, "session 6 token 1, account 4 token 1");
    expect_order(fresh(6, 4), SUR_RSN_THROTTLE_ACCT, "account 4 empty, session 6 token 2 taken");
    expect_order(fresh(6, 4), SUR_RSN_THROTTLE_SESS, "session 6 empty before account 4");

    // refill
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd1000);
    env.wait_cycles(1500);
    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    burst(7, 1, 2, SUR_RSN_THROTTLE_ACCT, "account 1 refilled");
    burst(8, 4, 2, SUR_RSN_THROTTLE_ACCT, "account 4 refilled");

    env.write_reg(SUR_REG_THR_INTERVAL, 32'd150);
    flow(400, 16, 4);
    env.write_reg(SUR_REG_THR_SESS, 32'd0);
    env.write_reg(SUR_REG_THR_ACCT, 32'd1);
    flow(300, 16, 2);

    env.write_reg(SUR_REG_THR_INTERVAL, SUR_THR_FROZEN);
    env.write_reg(SUR_REG_THR_ACCT, 32'd0);
    for (int i = 0; i < 6; i++)
      expect_order(fresh(0, 2), SUR_RSN_NONE, "account bucket off");
    finish_thr(20, 0);
  endtask
endclass

// A repeated order inside and outside REPEAT_NS
class sur_test_thr_repeat extends sur_thr_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields last;
    sur_order_fields fields;
    sur_order_fields market;
    sur_order_fields previous[int];

    setup();
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd20_000);

    last = fresh(0, 1, 300);
    expect_order(last, SUR_RSN_NONE, "first order");
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "same order again");
    expect_order(same_as(last, 7), SUR_RSN_REPEAT, "same order on another session");
    fields = same_as(last, 0);
    fields.account = 2;
    expect_order(fields, SUR_RSN_NONE, "same order on another account");
    fields = same_as(last, 0);
    fields.qty = 400;
    expect_order(fields, SUR_RSN_NONE, "another quantity");
    expect_order(same_as(last, 0), SUR_RSN_NONE, "first order after another one was accepted");
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "and once more");
    fields = same_as(last, 0);
    fields.price = 101_000_000;
    expect_order(fields, SUR_RSN_NONE, "another price");
    last = fields;
    fields = same_as(last, 0);
    fields.symbol = last.symbol == 131 ? 100 : last.symbol + 1;
    expect_order(fields, SUR_RSN_NONE, "another symbol");
    last = fields;

    // a rejected order leaves the fingerprint alone
    fields = same_as(last, 0);
    fields.qty   = 500;
    fields.price = 200_000_000;
    expect_order(fields, SUR_RSN_COLLAR, "collar reject");
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "last accepted order again");

    // replaces are checked and leave their fingerprint
    expect_order(env.replace_of(last, last.qty, last.price), SUR_RSN_REPEAT, "replace with the same fields");
    fields = env.replace_of(last, 700, last.price);
    expect_order(fields, SUR_RSN_NONE, "replace with another quantity");
    fields = same_as(fields, 3);
    expect_order(fields, SUR_RSN_REPEAT, "new order repeating the replacement");

    // market orders carry price 0
    market = env.order(0, 3, 110, 1'b0, 100, 0, 1'b1);
    expect_order(market, SUR_RSN_NONE, "market order");
    expect_order(same_as(market, 1), SUR_RSN_REPEAT, "market order again");

    // after the window
    env.wait_cycles(6700);
    expect_order(same_as(market, 1), SUR_RSN_NONE, "market order after 20 us");
    last = fresh(0, 1, 300);
    expect_order(last, SUR_RSN_NONE, "order before a short window");
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd1_000);
    env.wait_cycles(400);
    expect_order(same_as(last, 0), SUR_RSN_NONE, "repeat after 1 us");
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "repeat at once");

    // a window above 2^32 ns
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd0);
    env.write_reg(SUR_REG_REPEAT_NS_HI, 32'd1);
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "inside a 2^32 ns window");
    env.wait_cycles(2000);
    expect_order(same_as(last, 0), SUR_RSN_REPEAT, "still inside a 2^32 ns window");

    env.write_reg(SUR_REG_REPEAT_NS_HI, 32'd0);
    for (int i = 0; i < 3; i++)
      expect_order(same_as(last, 0), SUR_RSN_NONE, "REPEAT_NS 0");

    // repeats mixed with the buckets, checked by the model
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd3_000);
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd300);
    env.write_reg(SUR_REG_THR_SESS, 32'd4);
    env.write_reg(SUR_REG_THR_ACCT, 32'd3);
    for (int i = 0; i < 300; i++) begin
      int account = $urandom_range(4, 1);
      int session = $urandom_range(3);
      if (previous.exists(account) && $urandom_range(1) == 0)
        fields = same_as(previous[account], session);
      else
        fields = fresh(session, account, 100 * $urandom_range(1, 2));
      previous[account] = fields;
      env.send(fields, -1, "", $urandom_range(3) == 0 ? $urandom_range(300) : 0);
    end
    finish_thr(1, 20);
  endtask
endclass

// Each kill switch set and cleared between orders, cancels passing all three
class sur_test_thr_kill extends sur_thr_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task set_account_kill(int account, bit kill);
    sur_account_info info = env.accounts[account];
    info.kill = kill;
    env.put_account(info);
  endtask

  task body();
    sur_order_fields working[4];
    sur_order_fields fields;

    setup();
    for (int i = 0; i < 4; i++) begin
      working[i] = fresh(i, i + 1);
      expect_order(working[i], SUR_RSN_NONE, "working order");
    end

    env.write_reg(SUR_REG_CTRL, 32'd1 << SUR_CTRL_GLOBAL_KILL);
    expect_order(fresh(0, 1), SUR_RSN_KILL_GLOBAL, "global kill");
    expect_order(env.replace_of(working[0], 200, 100_000_000), SUR_RSN_KILL_GLOBAL, "replace under global kill");
    expect_order(env.cancel_of(working[0]), SUR_RSN_NONE, "cancel under global kill");
    env.write_reg(SUR_REG_CTRL, 32'd0);
    expect_order(fresh(0, 1), SUR_RSN_NONE, "global kill cleared");
    expect_order(env.replace_of(working[1], 200, 100_000_000), SUR_RSN_NONE,
                 "the kill left the working order alone");

    env.write_reg(SUR_REG_SESSION_KILL, 32'd1 << 2);
    expect_order(fresh(2, 1), SUR_RSN_KILL_SESSION, "session 2 killed");
    expect_order(fresh(3, 1), SUR_RSN_NONE, "session 3 not killed");
    expect_order(env.replace_of(working[2], 200, 100_000_000), SUR_RSN_KILL_SESSION,
                 "replace under session kill");
    expect_order(env.cancel_of(working[2]), SUR_RSN_NONE, "cancel under session kill");
    env.write_reg(SUR_REG_SESSION_KILL, 32'd0);
    expect_order(fresh(2, 1), SUR_RSN_NONE, "session kill cleared");

    set_account_kill(4, 1'b1);
    expect_order(fresh(3, 4), SUR_RSN_KILL_ACCOUNT, "account 4 killed");
    expect_order(fresh(3, 3), SUR_RSN_NONE, "account 3 not killed");
    expect_order(env.replace_of(working[3], 200, 100_000_000), SUR_RSN_KILL_ACCOUNT,
                 "replace under account kill");
    expect_order(env.cancel_of(working[3]), SUR_RSN_NONE, "cancel under account kill");
    set_account_kill(4, 1'b0);
    expect_order(fresh(3, 4), SUR_RSN_NONE, "account kill cleared");

    // priority among the three
    set_account_kill(1, 1'b1);
    env.write_reg(SUR_REG_SESSION_KILL, 32'd1);
    env.write_reg(SUR_REG_CTRL, 32'd1 << SUR_CTRL_GLOBAL_KILL);
    expect_order(fresh(0, 1), SUR_RSN_KILL_GLOBAL, "all three set");
    env.write_reg(SUR_REG_CTRL, 32'd0);
    expect_order(fresh(0, 1), SUR_RSN_KILL_SESSION, "session and account set");
    env.write_reg(SUR_REG_SESSION_KILL, 32'd0);
    expect_order(fresh(0, 1), SUR_RSN_KILL_ACCOUNT, "account set");
    set_account_kill(1, 1'b0);

    // random switches between short bursts
    for (int round = 0; round < 24; round++) begin
      env.write_reg(SUR_REG_CTRL, $urandom_range(3) == 0 ? 32'd1 << SUR_CTRL_GLOBAL_KILL : 32'd0);
      env.write_reg(SUR_REG_SESSION_KILL, $urandom_range(3) == 0 ? 32'($urandom_range(15)) : 32'd0);
      set_account_kill($urandom_range(4, 1), $urandom_range(1));
      flow(12, 4, 4);
    end
    env.write_reg(SUR_REG_CTRL, 32'd0);
    env.write_reg(SUR_REG_SESSION_KILL, 32'd0);
    finish_thr(0, 0);
  endtask
endclass

// THR_INTERVAL written between bursts of random traffic, with both buckets and the window on
class sur_test_thr_interval extends sur_thr_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_traffic traffic = new(env, this);
    bit [31:0]  intervals[$] = '{32'd100, 32'd0, 32'd37, 32'd1000, 32'd3, 32'd5, 32'd250, 32'd100, 32'd64, 32'd0,
                                 32'd500, 32'd20};
    env.reset();
    env.wait_init();
    traffic.setup(16, 8, 8, 64);
    traffic.cancel_pct  = 15;
    traffic.replace_pct = 15;
    env.write_reg(SUR_REG_THR_SESS, 32'd4);
    env.write_reg(SUR_REG_THR_ACCT, 32'd3);
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd2_000);
    foreach (intervals[i]) begin
      env.write_reg(SUR_REG_THR_INTERVAL, intervals[i]);
      traffic.run(250);
      env.wait_quiet();
    end
    traffic.report();
    env.check_exposures();
    finish_thr(20, 0);
  endtask
endclass

// Buckets left idle past 2^31 refills, past the rewrite of old marks and past the wrap of R, with
// the scrub on and off. R is deposited from the testbench, so no real time needs to pass.
class sur_test_thr_wrap extends sur_thr_test;
  localparam int SESS_DEPTH = 8;
  localparam int ACCT_DEPTH = 4;
  localparam int WALK_SLACK = 256;

  // A session and two accounts emptied together, with a full session that checks the accounts
  // and two full accounts that check the session
  typedef struct {
    int session;
    int accounts[2];
    int check_session;
    int check_accounts[2];
  } bucket_set_t;

  int next_session;
  int spread[$];

  function new(sur_env env);
    super.new(env);
  endfunction

  // R itself, between two clock edges
  task refills_access(bit deposit, bit [31:0] value, output bit [31:0] seen, output longint cycle);
    sur_mem_req req = new();
    req.refills_read    = !deposit;
    req.refills_deposit = deposit;
    req.refills         = value;
    @(posedge env.vif.clk);
    #1;
    cycle = longint'(env.vif.cycle);
    env.mem_box.put(req);
    wait (req.done);
    if (!req.ok)
      error("this build has no path to the refill counter");
    seen = req.refills;
  endtask

  task read_refills(output bit [31:0] value);
    longint cycle;
    env.wait_quiet();
    refills_access(1'b0, '0, value, cycle);
    if (!env.model.thr.refills_agree(cycle, value))
      error($sformatf("R reads 0x%08h at %0d, which no refill history of the model has", value, cycle));
  endtask

  task deposit(bit [31:0] value, string note);
    bit [31:0] seen;
    longint    cycle;
    env.wait_quiet();
    refills_access(1'b1, value, seen, cycle);
    env.model.thr.refills_deposited(cycle, value, 4 * env.cfg.accounts);
    $display("[%0d] R deposited as 0x%08h, %s", cycle, value, note);
    env.wait_cycles(2);
    read_refills(seen);
  endtask

  function bucket_set_t take_set();
    bucket_set_t set;
    set.session       = next_session++;
    set.check_session = next_session++;
    foreach (set.accounts[i])
      set.accounts[i] = spread.pop_front();
    foreach (set.check_accounts[i])
      set.check_accounts[i] = spread.pop_front();
    return set;
  endfunction

  task empty(bucket_set_t set, string note);
    for (int i = 0; i < SESS_DEPTH; i++)
      expect_order(fresh(set.session, set.accounts[i % 2]), SUR_RSN_NONE, $sformatf("%s, emptied, token %0d", note, i));
  endtask

  task expect_full(bucket_set_t set, string note);
    for (int i = 0; i < SESS_DEPTH; i++)
      expect_order(fresh(set.session, set.check_accounts[i % 2]), SUR_RSN_NONE,
                   $sformatf("%s, session %0d token %0d", note, set.session, i));
    foreach (set.accounts[k])
      for (int i = 0; i < ACCT_DEPTH; i++)
        expect_order(fresh(set.check_session, set.accounts[k]), SUR_RSN_NONE,
                     $sformatf("%s, account %0d token %0d", note, set.accounts[k], i));
    env.wait_quiet();
  endtask

  // Fewer tokens than the depth. The refills since the set was emptied stay below it.
  task expect_deficit(bucket_set_t set, string note);
    int earlier;
    env.wait_quiet();
    earlier = env.sb.reason_seen[SUR_RSN_THROTTLE_SESS];
    for (int i = 0; i < SESS_DEPTH; i++)
      env.send(fresh(set.session, set.check_accounts[i % 2]), -1, $sformatf("%s, session %0d", note, set.session));
    env.wait_quiet();
    if (env.sb.reason_seen[SUR_RSN_THROTTLE_SESS] == earlier)
      error($sformatf("%s: session %0d gave %0d tokens, a full bucket", note, set.session, SESS_DEPTH));
    foreach (set.accounts[k]) begin
      earlier = env.sb.reason_seen[SUR_RSN_THROTTLE_ACCT];
      for (int i = 0; i < ACCT_DEPTH; i++)
        env.send(fresh(set.check_session, set.accounts[k]), -1, $sformatf("%s, account %0d", note, set.accounts[k]));
      env.wait_quiet();
      if (env.sb.reason_seen[SUR_RSN_THROTTLE_ACCT] == earlier)
        error($sformatf("%s: account %0d gave %0d tokens, a full bucket", note, set.accounts[k], ACCT_DEPTH));
    end
  endtask

  task round(bit scrub);
    bucket_set_t wrapped;
    bucket_set_t aged;
    bucket_set_t walked;
    bucket_set_t recent;
    bit [31:0]   first;
    bit [31:0]   last;
    string       label = scrub ? "SCRUB_EN set" : "SCRUB_EN clear";

    // the ends of the table and accounts spread over its banks
    setup();
    spread = '{0, env.cfg.accounts - 1};
    for (int k = 1; k < 31; k++)
      spread.push_back((k * 331) % env.cfg.accounts);
    foreach (spread[i])
      env.simple_account(spread[i], 1 + i % 4, 1);
    next_session = 0;
    wrapped = take_set();
    aged    = take_set();
    walked  = take_set();
    recent  = take_set();
    env.set_scrub(scrub);
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd10_000);
    env.write_reg(SUR_REG_THR_SESS, SESS_DEPTH);
    env.write_reg(SUR_REG_THR_ACCT, ACCT_DEPTH);
    env.wait_cycles(7000);

    // every mark of the three sets lies between first and last
    read_refills(first);
    empty(aged, $sformatf("%s, aged", label));
    empty(walked, $sformatf("%s, walked", label));
    empty(wrapped, $sformatf("%s, wrapped", label));
    read_refills(last);
    $display("[%0d] %s: sets emptied at R 0x%08h to 0x%08h", env.vif.cycle, label, first, last);

    deposit(last + 32'h8000_0000, "2^31 refills past the marks");
    expect_full(aged, $sformatf("%s, 2^31 refills old", label));

    // Old from here. The walk of BUCKET has 4 x ACCOUNTS cycles at rest to rewrite the accounts.
    deposit(last + 32'hC000_0000, "3 x 2^30 refills past the marks");
    empty(recent, $sformatf("%s, recent", label));
    env.wait_quiet();
    env.wait_cycles(4 * env.cfg.accounts + WALK_SLACK);
    expect_deficit(recent, $sformatf("%s, recent after the walk", label));
    expect_full(walked, $sformatf("%s, 3 x 2^30 refills old after the walk", label));

    deposit(last + 32'd1, "2^32 + 1 refills past the newest mark");
    expect_full(wrapped, $sformatf("%s, 2^32 refills old", label));
  endtask

  task body();
    round(1'b0);
    round(1'b1);
    env.wait_quiet();
    env.set_scrub(1'b0);
    finish_thr(6, 0);
  endtask
endclass

function automatic sur_test sur_make_thr_test(string name, sur_env env);
  case (name)
    "thr_session": begin
      sur_test_thr_session test = new(env);
      return test;
    end
    "thr_account": begin
      sur_test_thr_account test = new(env);
      return test;
    end
    "thr_repeat": begin
      sur_test_thr_repeat test = new(env);
      return test;
    end
    "thr_kill": begin
      sur_test_thr_kill test = new(env);
      return test;
    end
    "thr_interval": begin
      sur_test_thr_interval test = new(env);
      return test;
    end
    "thr_wrap": begin
      sur_test_thr_wrap test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

// The event tests follow the others in the package.
`include "sur_tb_tests_evt.svh"
