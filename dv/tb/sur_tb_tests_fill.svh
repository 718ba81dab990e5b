// Top-level tests of the hashed tables filled with dense keys, and of the read of a FREE order
`ifndef SUR_TB_TESTS_FILL_SVH
`define SUR_TB_TESTS_FILL_SVH

// Verdict counts of one stream of orders that must all be accepted
class sur_fill_tally;
  sur_env env;
  int     base[256];

  function new(sur_env env);
    this.env = env;
    start();
  endfunction

  function void start();
    foreach (base[r])
      base[r] = env.sb.reason_seen[r];
  endfunction

  function int seen(int reason);
    return env.sb.reason_seen[reason] - base[reason];
  endfunction

  // Prints every reason seen since start, the full-table reasons also when zero, and fails unless
  // all orders were accepted
  function void check(string what, int orders);
    int others;
    $display("[%0d] %s: %0d orders, reasons seen:", env.vif.cycle, what, orders);
    for (int r = 0; r < 256; r++)
      if (seen(r) > 0 || r inside {SUR_RSN_INDEX_FULL, SUR_RSN_POSITION_FULL, SUR_RSN_WASH_SET_FULL})
        $display("  %s %0d", sur_reason_name(r), seen(r));
    others = 0;
    for (int r = 1; r < 256; r++)
      others += seen(r);
    if (seen(SUR_RSN_INDEX_FULL) > 0 || seen(SUR_RSN_POSITION_FULL) > 0 || seen(SUR_RSN_WASH_SET_FULL) > 0)
      env.error($sformatf("%s: %0d INDEX_FULL, %0d POSITION_FULL and %0d WASH_SET_FULL", what,
                          seen(SUR_RSN_INDEX_FULL), seen(SUR_RSN_POSITION_FULL), seen(SUR_RSN_WASH_SET_FULL)));
    if (seen(SUR_RSN_NONE) != orders || others != 0)
      env.error($sformatf("%s: %0d of %0d orders accepted, %0d refused", what, seen(SUR_RSN_NONE), orders, others));
  endfunction
endclass

// Limits that no order of these tests can reach
function automatic sur_limit_info sur_fill_open_limit(int id);
  sur_limit_info limit = new();
  limit.id           = id;
  limit.max_qty      = '1;
  limit.max_notional = '1;
  limit.max_buy      = '1;
  limit.max_sell     = '1;
  limit.credit       = '1;
  limit.max_position = 64'h7FFF_FFFF_FFFF_FFFF;
  limit.max_working  = '1;
  return limit;
endfunction

// Index: every session numbers its orders 1, 2, 3 and so on, sent back to back on one account with
// the sessions in turn. Each symbol takes 16 buys at 99.00 and 16 sells at 101.00, so nothing
// crosses and no wash side fills. +orders=N, 2,048 by default.
class sur_test_fill_index extends sur_test;
  int orders;

  function new(sur_env env);
    super.new(env);
    orders = 2048;
    void'($value$plusargs("orders=%d", orders));
  endfunction

  task body();
    sur_symbol_info  symbols[$];
    sur_account_info account;
    sur_order_fields fields;
    sur_fill_tally   tally;
    int              symbol_count;
    longint          started;

    symbol_count = (orders + 31) / 32;
    if (orders > env.cfg.orders || symbol_count >= env.cfg.symbols) begin
      error($sformatf("%0d orders on %0d symbols do not fit ORDERS %0d and SYMBOLS %0d", orders, symbol_count,
                      env.cfg.orders, env.cfg.symbols));
      return;
    end

    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_limit(sur_fill_open_limit(1));
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    account       = new();
    account.id    = 1;
    account.group = 1;
    account.limit = 1;
    account.valid = 1'b1;
    env.put_account(account);
    for (int s = 1; s <= symbol_count; s++) begin
      sur_symbol_info info = new();
      info.id        = s;
      info.lot       = 0;
      info.tick      = 2;
      info.collar    = 5000;
      info.ref_price = 100_000_000;
      symbols.push_back(info);
    end
    env.put_symbols(symbols);
    env.wait_quiet();
    $display("[%0d] account 1 in group 1, symbols 1 to %0d written", env.vif.cycle, symbol_count);

    // the stream
    tally = new(env);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);
    for (int i = 0; i < orders; i++) begin
      bit sell = (i / 16) % 2;
      while (env.drv.queued > 16)
        @(posedge env.vif.clk);
      fields = env.order(i % 16, 1, 1 + i / 32, sell, 1, sell ? 101_000_000 : 99_000_000);
      fields.clordid = i / 16 + 1;
      expect_order(fields, SUR_RSN_NONE, $sformatf("packet %0d, session %0d, ID %0d", i, i % 16, i / 16 + 1));
    end
    env.wait_quiet();
    $display("[%0d] %0d orders in %0d cycles, %0d cycles with a beat offered, %0d stalled", env.vif.cycle,
             orders, longint'(env.vif.cycle) - started, env.mon.offered, env.mon.stalled);
    tally.check("dense index keys", orders);
    $display("%0d live orders, %0d handles free", env.model.index_map.size(), env.model.free_list.size());

    env.check_exposures();
    read_position(1, 1);
    read_position(1, symbol_count);
    env.check_registers();
  endtask
endclass

// Positions and wash keys: account a in group a-1, one order of 1 share at 100.00 for every
// account and symbol, random client order IDs and the sessions in turn. Every group and symbol
// holds one order, so nothing crosses. +accounts=N and +symbols=M.
class sur_test_fill_pairs extends sur_test;
  int account_count;
  int symbol_count;

  function new(sur_env env, int account_count, int symbol_count);
    super.new(env);
    this.account_count = account_count;
    this.symbol_count  = symbol_count;
    void'($value$plusargs("accounts=%d", this.account_count));
    void'($value$plusargs("symbols=%d", this.symbol_count));
  endfunction

  task body();
    sur_account_info accounts[$];
    sur_symbol_info  symbols[$];
    bit [15:0]       group_ids[$];
    bit [511:0]      group_records[$];
    bit              used[bit [67:0]];
    sur_order_fields fields;
    sur_fill_tally   tally;
    int              orders;
    longint          started;

    orders = account_count * symbol_count;
    if (account_count > env.cfg.groups || account_count >= env.cfg.accounts || symbol_count >= env.cfg.symbols ||
        orders > env.cfg.orders) begin
      error($sformatf("%0d accounts and %0d symbols do not fit GROUPS %0d, ACCOUNTS %0d, SYMBOLS %0d and ORDERS %0d",
                      account_count, symbol_count, env.cfg.groups, env.cfg.accounts, env.cfg.symbols,
                      env.cfg.orders));
      return;
    end

    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.axil.poll_gap  = 0;
    env.put_limit(sur_fill_open_limit(1));
    for (int g = 0; g < account_count; g++) begin
      bit [511:0] record = '0;
      record[1:0] = SUR_POLICY_REJECT_NEW;
      env.groups[g] = SUR_POLICY_REJECT_NEW;
      group_ids.push_back(16'(g));
      group_records.push_back(record);
    end
    env.axil.table_write_burst(SUR_TID_GROUP, group_ids, group_records, 1);
    for (int a = 1; a <= account_count; a++) begin
      sur_account_info info = new();
      info.id    = a;
      info.group = a - 1;
      info.limit = 1;
      info.valid = 1'b1;
      accounts.push_back(info);
    end
    env.put_accounts(accounts);
    for (int s = 1; s <= symbol_count; s++) begin
      sur_symbol_info info = new();
      info.id        = s;
      info.ref_price = 100_000_000;
      symbols.push_back(info);
    end
    env.put_symbols(symbols);
    env.axil.poll_gap = 2;
    env.wait_quiet();
    $display("[%0d] accounts 1 to %0d in groups 0 to %0d, symbols 1 to %0d written", env.vif.cycle,
             account_count, account_count - 1, symbol_count);

    // the stream
    tally = new(env);
    started = longint'(env.vif.cycle);
    for (int i = 0; i < orders; i++) begin
      int        session = i % 16;
      bit [63:0] id;
      do
        id = {$urandom, $urandom};
      while (used.exists(env.model.index_key(4'(session), id)));
      used[env.model.index_key(4'(session), id)] = 1'b1;
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      fields = env.order(session, 1 + i / symbol_count, 1 + i % symbol_count, i % 2, 1, 100_000_000);
      fields.clordid = id;
      expect_order(fields, SUR_RSN_NONE, $sformatf("account %0d, symbol %0d", 1 + i / symbol_count,
                                                   1 + i % symbol_count));
    end
    env.wait_quiet();
    $display("[%0d] %0d orders in %0d cycles", env.vif.cycle, orders, longint'(env.vif.cycle) - started);
    tally.check($sformatf("%0d accounts by %0d symbols", account_count, symbol_count), orders);
    $display("%0d positions and %0d wash entries held", env.model.pos.size(), env.model.wash.size());

    // every position entry read back against the model, on the smaller runs
    if (orders <= 4096)
      env.check_positions();
    env.check_registers();
  endtask
endclass

// ORDER reads of a handle closed by a CANCEL_ACK, by a fill, by a retire, and of handles never
// used. A FREE record reads as its state and generation with every other bit zero.
class sur_test_order_read_free extends sur_recov_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  function sur_order_fields buy_of(bit [63:0] clordid);
    sur_order_fields fields = env.order(2, 1, 1, 1'b0, 100, 100_000_000);
    fields.clordid = clordid;
    return fields;
  endfunction

  task place_as(bit [63:0] clordid, bit [31:0] token, output sur_evt_order order);
    place(buy_of(clordid), SUR_RSN_NONE, $sformatf("buy 0x%08h", clordid), order);
    if (order.token != token)
      error($sformatf("buy 0x%08h took token 0x%08h, expected 0x%08h", clordid, order.token, token));
  endtask

  // Every bit of the 12 words of an ORDER read, against a FREE record of the given generation
  task free_read(int handle, bit [16:0] generation, string what);
    sur_cmd     cmd;
    bit [511:0] want = '0;
    bit [511:0] got;
    want[SUR_ORD_STATE +: 3] = SUR_ST_FREE;
    want[SUR_ORD_GEN +: 17]  = generation;
    env.wait_quiet();
    env.table_read(SUR_TID_ORDER, 16'(handle), cmd);
    got = cmd.read_obs;
    if (cmd.status_obs & 5'b11110)
      error($sformatf("%s: ORDER read of handle %0d ends with TBL_STATUS 0x%02h", what, handle, cmd.status_obs));
    if (got[SUR_ORD_W-1:0] != want[SUR_ORD_W-1:0])
      error($sformatf("%s: ORDER read of handle %0d\n  got   %h\n  want  %h\n  diff  %h", what, handle,
                      got[SUR_ORD_W-1:0], want[SUR_ORD_W-1:0], got[SUR_ORD_W-1:0] ^ want[SUR_ORD_W-1:0]));
    else
      $display("[%0d] %s: handle %0d reads word 0 0x%08h and zero above", env.vif.cycle, what, handle, got[31:0]);
  endtask

  task body();
    sur_evt_order  cancelled;
    sur_evt_order  filled;
    sur_evt_order  retired;
    sur_cmd        cmd;
    sur_fill_tally tally;

    env.reset();
    env.wait_init();
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    env.simple_account(1, 1, 1);
    env.simple_symbol(1, 0, 2, 100_000_000, 5000);
    env.wait_quiet();
    start_log();
    tally = new(env);
    next_exec = 32'd1;

    // closed by a CANCEL_ACK
    place_as(64'hC000_0001, 32'd0, cancelled);
    env.table_read(SUR_TID_ORDER, 16'(cancelled.handle()), cmd);
    if (cmd.read_obs[SUR_ORD_STATE +: 3] != SUR_ST_SENT)
      error($sformatf("handle 0 reads state %0d before the CANCEL_ACK, expected SENT", cmd.read_obs[2:0]));
    deliver(report(SUR_EV_CANCEL_ACK, cancelled, 0));
    expect_none("CANCEL_ACK of handle 0");
    free_read(0, 17'd1, "after a CANCEL_ACK");

    // closed by a fill to zero leaves
    place_as(64'hC000_0002, 32'd1, filled);
    deliver(fill(filled, 100, 0));
    expect_none("fill of handle 1");
    free_read(1, 17'd1, "after a fill to zero leaves");

    // retired by an ORDER write
    place_as(64'hC000_0003, 32'd2, retired);
    retire(retired, cmd);
    status_is(cmd, 5'b00000, "retire of handle 2");
    free_read(2, 17'd1, "after a retire");

    // never used
    free_read(3, 17'd0, "never used");
    free_read(env.cfg.orders - 1, 17'd0, "never used, last handle");

    // The retire leaves the exposure and position of its order for software to correct, so these
    // are read against the model and not against the live orders.
    tally.check("orders of the FREE reads", 3);
    read_tables();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_fill_test(string name, sur_env env);
  case (name)
    "fill_index": begin
      sur_test_fill_index test = new(env);
      return test;
    end
    "fill_positions": begin
      sur_test_fill_pairs test = new(env, 256, 8);
      return test;
    end
    "fill_wash": begin
      sur_test_fill_pairs test = new(env, 64, 32);
      return test;
    end
    "order_read_free": begin
      sur_test_order_read_free test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
