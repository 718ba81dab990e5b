// Top-level tests of the write buffers of the banked tables
`ifndef SUR_TB_TESTS_WBUF_SVH
`define SUR_TB_TESTS_WBUF_SVH

// Stall requests of single tables, as runs of cycles: how often each rose and fell, and its
// longest run
class sur_wbuf_watch;
  sur_env env;
  string  tables[$];
  int     seen[string];
  bit     high[string];
  int     rises[string];
  int     falls[string];
  int     run[string];
  int     longest[string];
  bit     active;

  function new(sur_env env);
    this.env = env;
    tables   = '{"EXPOSURE", "POSITION", "INDEX", "ORDER", "PENDING", "EXECID", "WASH_LOC", "BUCKET"};
    foreach (tables[i]) begin
      seen[tables[i]]    = env.table_stalls(tables[i]);
      high[tables[i]]    = 1'b0;
      rises[tables[i]]   = 0;
      falls[tables[i]]   = 0;
      run[tables[i]]     = 0;
      longest[tables[i]] = 0;
    end
    active = 1'b0;
  endfunction

  task start();
    active = 1'b1;
    fork
      watch();
    join_none
  endtask

  // tb_top counts at the rising edge, so the counts are read at the falling one
  task watch();
    while (active) begin
      @(negedge env.vif.clk);
      foreach (tables[i])
        sample(tables[i]);
    end
  endtask

  function void sample(string name);
    int count = env.table_stalls(name);
    bit now   = count != seen[name];
    seen[name] = count;
    if (now && !high[name])
      rises[name]++;
    if (!now && high[name]) begin
      falls[name]++;
      if (run[name] > longest[name])
        longest[name] = run[name];
      run[name] = 0;
    end
    if (now)
      run[name]++;
    high[name] = now;
  endfunction

  function int total_rises();
    total_rises = 0;
    foreach (tables[i])
      total_rises += rises[tables[i]];
  endfunction

  function bit any_high();
    foreach (tables[i])
      if (high[tables[i]])
        return 1'b1;
    return 1'b0;
  endfunction

  function void report(string label);
    foreach (tables[i])
      if (rises[tables[i]] > 0)
        $display("[%0d] %s: %s stall request rose %0d times and fell %0d times, longest run %0d cycles",
                 env.vif.cycle, label, tables[i], rises[tables[i]], falls[tables[i]], longest[tables[i]]);
  endfunction
endclass

// Shared parts: bank choice, the table-command stream that runs beside the traffic, and the
// checks at the end of a run
virtual class sur_wbuf_test extends sur_evt_test;
  sur_wbuf_watch stalls;
  bit            streaming;
  bit            ready;
  int            commands;

  function new(sur_env env);
    super.new(env);
    commands = 0;
    ready    = 1'b0;
  endfunction

  // the XOR of the 2-bit chunks of a word address
  function int bank_of(int address);
    int bank = 0;
    for (int chunk = 0; chunk < 8; chunk++)
      bank ^= (address >> (2 * chunk)) & 3;
    return bank;
  endfunction

  function sur_evt_order live_order(sur_order_fields fields);
    bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
    if (!env.model.index_map.exists(key))
      return null;
    live_order        = new();
    live_order.fields = fields;
    live_order.token  = env.model.token_of(env.model.index_map[key]);
  endfunction

  // one table command of the stream beside the traffic
  pure virtual task command(int turn);

  // Traffic already queued, with table commands launching beside it until every event is taken
  task with_commands(string label);
    int    marks[string];
    string line = "";
    foreach (stalls.tables[i])
      marks[stalls.tables[i]] = stalls.rises[stalls.tables[i]];
    streaming = 1'b1;
    fork
      begin
        settle();
        streaming = 1'b0;
      end
      begin
        int turn = 0;
        while (streaming) begin
          command(turn);
          turn++;
          commands++;
        end
      end
    join
    env.wait_quiet();
    expect_none(label);
    foreach (stalls.tables[i])
      if (stalls.rises[stalls.tables[i]] != marks[stalls.tables[i]])
        line = {line, $sformatf(" %s %0d", stalls.tables[i], stalls.rises[stalls.tables[i]] - marks[stalls.tables[i]])};
    $display("[%0d] %s: stall requests raised:%s", env.vif.cycle, label, line == "" ? " none" : line);
    if (stalls.any_high())
      error($sformatf("%s: a stall request is still raised with the gate quiet", label));
  endtask

  // every event beat taken once and every verdict at c24
  function void check_ports(string label);
    if (evt_cycles.size() != events_sent.size())
      error($sformatf("%s: %0d event beats taken at the port, %0d sent", label, evt_cycles.size(),
                      events_sent.size()));
    if (env.sb.latency_count == 0 || env.sb.latency_min != SUR_VERDICT_CYCLE ||
        env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("%s: verdict latency from %0d to %0d cycles over %0d verdicts, expected %0d for each",
                      label, env.sb.latency_min, env.sb.latency_max, env.sb.latency_count, SUR_VERDICT_CYCLE));
    $display("[%0d] %s: %0d event beats, %0d table commands beside the traffic", env.vif.cycle, label,
             events_sent.size(), commands);
  endfunction

  function void require_stall(string name, string label);
    if (stalls.rises[name] == 0)
      error($sformatf("%s: the %s write buffer never reached its mark", label, name));
    else if (stalls.falls[name] != stalls.rises[name])
      error($sformatf("%s: the %s stall request rose %0d times and fell %0d times", label, name, stalls.rises[name],
                      stalls.falls[name]));
  endfunction

  // Every order record the model holds, read back from the memory. A cancel or replace sets its
  // target's pending word and leaves the state and link of the record as they were, so those two
  // fields of its targets are left out here. Every cancelled target and every eighth replaced one
  // is read through the control port as well, which merges the pending word.
  task peek_orders(string label);
    bit [511:0] data;
    bit         ok;
    int         differences = 0;
    int         merged[$];
    int         replaced = 0;
    sur_cmd     cmd;
    env.wait_quiet();
    foreach (env.model.ord[handle]) begin
      sur_order_rec       want = env.model.ord[handle];
      bit [SUR_ORD_W-1:0] mask = '1;
      bit                 same;
      env.peek_mem(SUR_TID_ORDER, handle, data, ok);
      if (!ok) begin
        error("no read-back path for ORDER");
        return;
      end
      if (want.state == SUR_ST_CANCEL_SENT)
        merged.push_back(handle);
      if (want.state == SUR_ST_REPLACE_SENT && replaced++ % 8 == 0)
        merged.push_back(handle);
      if (want.state == SUR_ST_CANCEL_SENT || want.state == SUR_ST_REPLACE_SENT) begin
        mask[SUR_ORD_STATE +: 3] = '0;
        mask[SUR_ORD_LINK +: 16] = '0;
      end
      if (want.state == SUR_ST_FREE)
        same = data[SUR_ORD_STATE +: 3] == SUR_ST_FREE && data[SUR_ORD_GEN +: 17] == want.gen;
      else
        same = (data[SUR_ORD_W-1:0] & mask) == (want.pack() & mask);
      if (!same) begin
        differences++;
        if (differences <= 10)
          error($sformatf("%s: ORDER record of handle %0d reads %h, model %h", label, handle, data[SUR_ORD_W-1:0],
                          want.pack()));
      end
    end
    foreach (merged[i])
      env.table_read(SUR_TID_ORDER, 16'(merged[i]), cmd);
    env.wait_quiet();
    $display("[%0d] %s: %0d order records read back from the memory, %0d differences, %0d of them also through the control port",
             env.vif.cycle, label, env.model.ord.size(), differences, merged.size());
  endtask

  // Exposures and positions go through the control port only in the shorter test, because the
  // memory read-back compares every one of them at no cost in cycles.
  task read_back(string label, bit control_reads);
    stalls.active = 1'b0;
    stalls.report(label);
    check_ports(label);
    if (control_reads) begin
      env.check_exposures();
      env.check_positions();
    end
    peek_orders(label);
    sur_book_check::compare(env, label);
    env.check_registers();
  endtask
endclass

// Orders and fills in every slot on accounts whose EXPOSURE words, position sets and index sets
// all lie in bank 0, so that every write finds its bank read in its cycle and parks. One hot
// account and pair take a write every d slots for d from 1 to 12, which coalesces in one entry and
// is read back from the buffer once d reaches the distance of the read ahead of the write. The
// hot account sits on its open buy limit, so each of its one-share buys passes only if every
// fill ahead of it was applied. A quiet account takes only orders, coalescing at its own
// distance, and table reads of its words and LOCATE commands launch beside the traffic, around
// the stalls.
class sur_test_wbuf_coalesce extends sur_wbuf_test;
  localparam int     STREAMERS = 48;
  localparam int     ROUNDS    = 24;
  localparam int     ORDERS    = 28;
  localparam int     HOT_OPS   = 10;
  localparam int     RESTING   = 4;
  localparam int     HOT_GROUP = 4;
  localparam int     HOT_LIMIT = 2;
  localparam int     QUIET_GROUP = 6;
  localparam int     QUIET_PAIRS = 8;
  localparam longint PRICE     = 10_000_000;

  int              streamers[$];
  int              streamer_symbol[$];
  sur_evt_order    streamer_rest[$];
  int              streamer_left[$];
  int              hot;
  int              hot_symbol;
  sur_evt_order    hot_rest[$];
  int              hot_left[$];
  int              hot_turn;
  sur_evt_order    hot_open[$];
  sur_order_fields hot_sent[$];
  int              hot_passed;
  int              hot_refused;
  int              locate_sign;
  int              quiet;
  int              quiet_symbols[$];
  int              quiet_turn;

  function new(sur_env env);
    super.new(env);
    hot_symbol  = -1;
    quiet       = -1;
    quiet_turn  = 0;
    hot_turn    = 0;
    hot_passed  = 0;
    hot_refused = 0;
    locate_sign = 1;
  endfunction

  function bit aligned_index(bit [67:0] key);
    return bank_of(env.model.index_set(key, 0)) == 0 && bank_of(env.model.index_set(key, 1)) == 0;
  endfunction

  // a symbol whose two position sets with the account lie in bank 0 and are not yet taken
  function int aligned_symbol(int account, ref bit taken[2][int], ref bit used[int]);
    for (int symbol = 400; symbol < env.cfg.symbols; symbol++) begin
      bit [27:0] key  = env.model.pos_key(account, symbol);
      int        set0 = env.model.pos_set(key, 0);
      int        set1 = env.model.pos_set(key, 1);
      if (!used.exists(symbol) && bank_of(set0) == 0 && bank_of(set1) == 0 && !taken[0].exists(set0) &&
          !taken[1].exists(set1)) begin
        taken[0][set0] = 1'b1;
        taken[1][set1] = 1'b1;
        used[symbol]   = 1'b1;
        return symbol;
      end
    end
    return -1;
  endfunction

  function sur_order_fields streamer_order(int index);
    int              i      = index % STREAMERS;
    sur_order_fields fields = buy(streamers[i], streamer_symbol[i]);
    while (!aligned_index(env.model.index_key(fields.session, fields.clordid)))
      fields.clordid = env.sessions[fields.session].fresh_id();
    return fields;
  endfunction

  // A hot fill closes an accepted one-share buy when there is one, else takes a share of a
  // resting order, and frees one share of the limit either way.
  function bit [255:0] hot_fill();
    if (hot_open.size() > 0)
      return fill(hot_open.pop_front(), 1, 0);
    hot_turn = (hot_turn + 1) % RESTING;
    hot_left[hot_turn]--;
    return fill(hot_rest[hot_turn], 1, hot_left[hot_turn]);
  endfunction

  // Reads go to the quiet account, which only packets change, because the place of a command
  // among the events between two packets is not resolved by the stamps. A LOCATE on a pair that
  // buy fills also write commutes with them.
  task command(int turn);
    sur_cmd cmd;
    int     i = (turn / 4) % STREAMERS;
    case (turn % 4)
      0: env.table_read(SUR_TID_EXPOSURE, 16'(quiet), cmd);
      1: env.table_read(SUR_TID_POSITION, 16'(quiet), cmd, 16'(quiet_symbols[(turn / 4) % QUIET_PAIRS]));
      2: begin
        env.locate(hot, hot_symbol, locate_sign, cmd);
        locate_sign = -locate_sign;
      end
      default: env.locate(streamers[i], streamer_symbol[i], 7, cmd);
    endcase
  endtask

  function sur_order_fields quiet_order();
    quiet_turn++;
    return buy(quiet, quiet_symbols[quiet_turn % QUIET_PAIRS]);
  endfunction

  task setup();
    bit            taken[2][int];
    bit            used[int];
    sur_evt_order  resting_of[int];
    sur_limit_info limit = new();
    for (int account = 100; account < env.cfg.accounts && streamers.size() <= STREAMERS; account++)
      if (bank_of(account) == 0) begin
        int symbol = aligned_symbol(account, taken, used);
        if (symbol < 0)
          continue;
        if (streamers.size() < STREAMERS) begin
          streamers.push_back(account);
          streamer_symbol.push_back(symbol);
        end else begin
          hot        = account;
          hot_symbol = symbol;
          break;
        end
      end
    for (int account = hot + 1; account < env.cfg.accounts && quiet < 0; account++)
      if (bank_of(account) == 0) begin
        bit taken_now[2][int] = taken;
        bit used_now[int]     = used;
        int found[$];
        for (int k = 0; k < QUIET_PAIRS; k++) begin
          int symbol = aligned_symbol(account, taken_now, used_now);
          if (symbol >= 0)
            found.push_back(symbol);
        end
        if (found.size() == QUIET_PAIRS) begin
          quiet         = account;
          quiet_symbols = found;
          taken         = taken_now;
          used          = used_now;
        end
      end
    if (streamers.size() < STREAMERS || hot_symbol < 0 || quiet < 0) begin
      error($sformatf("pairs with both position sets in bank 0 found for %0d streaming accounts of %0d, %0s hot account and %0s quiet account",
                      streamers.size(), STREAMERS, hot_symbol < 0 ? "no" : "the", quiet < 0 ? "no" : "the"));
      return;
    end

    env.axil.max_delay = 0;
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.put_group(HOT_GROUP, SUR_POLICY_REJECT_NEW);
    foreach (streamers[i]) begin
      env.simple_account(streamers[i], 3, 1);
      env.simple_symbol(streamer_symbol[i], 0, 0, PRICE, 1000);
    end
    limit.max_buy = RESTING * 1000 * PRICE;
    env.simple_account(hot, HOT_GROUP, HOT_LIMIT, limit);
    env.simple_symbol(hot_symbol, 0, 0, PRICE, 1000);
    env.put_group(QUIET_GROUP, SUR_POLICY_REJECT_NEW);
    env.simple_account(quiet, QUIET_GROUP, 1);
    foreach (quiet_symbols[k])
      env.simple_symbol(quiet_symbols[k], 0, 0, PRICE, 1000);
    env.wait_quiet();
    start_log();

    // the resting orders that the fills take shares of
    foreach (streamers[i])
      expect_order(buy(streamers[i], streamer_symbol[i], 1000), SUR_RSN_NONE, "resting order of a streaming account");
    for (int i = 0; i < RESTING; i++)
      expect_order(buy(hot, hot_symbol, 1000), SUR_RSN_NONE, "resting order of the hot account");
    env.wait_quiet();
    foreach (env.sessions[s])
      foreach (env.sessions[s].sent[i]) begin
        sur_evt_order order = live_order(env.sessions[s].sent[i]);
        if (order == null)
          continue;
        if (order.fields.account == hot)
          hot_rest.push_back(order);
        else
          resting_of[order.fields.account] = order;
      end
    foreach (streamers[i])
      if (resting_of.exists(streamers[i]))
        streamer_rest.push_back(resting_of[streamers[i]]);
    if (streamer_rest.size() != STREAMERS || hot_rest.size() != RESTING) begin
      error($sformatf("%0d streaming and %0d hot resting orders live, expected %0d and %0d", streamer_rest.size(),
                      hot_rest.size(), STREAMERS, RESTING));
      return;
    end
    foreach (streamer_rest[i])
      streamer_left.push_back(1000);
    foreach (hot_rest[i])
      hot_left.push_back(1000);
    ready = 1'b1;
  endtask

  // Slot s of a round is an order when even and a fill when odd. The hot account takes slots
  // start, start + d, ..., so an odd d alternates its orders and fills and an even one keeps to
  // one kind. The quiet account takes every e-th order slot, with e running through 1 to 12 in
  // another order.
  task round(int number);
    int distance = 1 + number % 12;
    int start    = 6 + number / 12;
    int spacing  = 1 + (5 * number) % 12;
    int orders   = 0;
    int fills    = 0;
    hot_sent.delete();
    for (int slot = 0; slot < 2 * ORDERS; slot++) begin
      bit is_hot   = slot >= start && (slot - start) % distance == 0 && (slot - start) / distance < HOT_OPS;
      bit is_quiet = slot % 2 == 0 && slot >= 2 && (slot / 2 - 1) % spacing == 0 && (slot / 2 - 1) / spacing < 5;
      if (slot % 2 == 0) begin
        if (is_hot) begin
          hot_sent.push_back(buy(hot, hot_symbol, 1, PRICE));
          expect_order(hot_sent[$], -1, "one-share buy of the hot account");
        end else if (is_quiet)
          expect_order(quiet_order(), SUR_RSN_NONE, "buy of the quiet account");
        else
          expect_order(streamer_order(ORDERS * number + orders), -1, "buy of a streaming account");
        orders++;
      end else begin
        if (is_hot)
          post(hot_fill());
        else begin
          int i = (ORDERS * number + fills + STREAMERS / 2) % STREAMERS;
          streamer_left[i]--;
          post(fill(streamer_rest[i], 1, streamer_left[i]));
        end
        fills++;
      end
    end
    with_commands($sformatf("round %0d, hot distance %0d", number, distance));

    foreach (hot_sent[i]) begin
      sur_evt_order order = live_order(hot_sent[i]);
      if (order == null)
        hot_refused++;
      else begin
        hot_passed++;
        hot_open.push_back(order);
      end
    end
  endtask

  task body();
    env.reset();
    env.wait_init();
    setup();
    if (!ready)
      return;
    stalls = new(env);
    stalls.start();
    env.mon.offered = 0;
    env.mon.stalled = 0;
    for (int number = 0; number < ROUNDS; number++)
      round(number);
    env.report_throughput("coalescing rounds");
    $display("[%0d] hot account: %0d one-share buys accepted, %0d refused", env.vif.cycle, hot_passed, hot_refused);
    if (hot_passed == 0 || hot_refused == 0)
      error("the hot account never met both sides of its open buy limit");
    require_stall("EXPOSURE", "coalescing rounds");
    require_stall("POSITION", "coalescing rounds");
    read_back("coalescing rounds", 1'b1);
  endtask
endclass

// Fills alone, one operation a cycle, on orders picked by the bank of their handle. A long run in
// one bank parks ORDER writes until the stall, a hot handle filled every d fills coalesces, runs
// that move from bank to bank and patterns of period 11 leave entries of several banks that drain
// together, and closing fills on wash entries whose payload words lie in one bank do the same for
// the wash payload. Last, replaces on bank-0 index keys park the index inserts while cancels and
// duplicates read them. LOCATE commands on the pairs being filled launch beside the traffic.
class sur_test_wbuf_banks extends sur_wbuf_test;
  localparam int     ACCOUNTS  = 64;
  localparam int     SYMBOLS   = 20;
  localparam int     RESTING   = 320;
  localparam int     ENTRIES   = 24;
  localparam int     WASH_GROUP = 5;
  localparam int     REPLACES  = 32;
  localparam int     INDEX_SYMBOLS = 40;
  localparam longint PRICE     = 10_000_000;

  sur_evt_order by_bank[4][$];
  int           next_of_bank[4];
  int           left[int];
  sur_evt_order hot;
  sur_evt_order watched;
  int           wash_symbols[$];
  sur_evt_order wash_orders[3][$];

  function new(sur_env env);
    super.new(env);
  endfunction

  function int account_of(int index);
    return 200 + index % ACCOUNTS;
  endfunction

  function sur_evt_order next_in(int bank);
    sur_evt_order order = by_bank[bank][next_of_bank[bank]];
    next_of_bank[bank] = (next_of_bank[bank] + 1) % by_bank[bank].size();
    return order;
  endfunction

  function void fill_one(sur_evt_order order);
    left[order.handle()]--;
    watched = order;
  endfunction

  task share(sur_evt_order order);
    fill_one(order);
    post(fill(order, 1, left[order.handle()]));
  endtask

  // Only LOCATE commands run beside the fills, because the place of a command among events with
  // no packet around them is not resolved, and a LOCATE commutes with buy fills.
  task command(int turn);
    sur_cmd cmd;
    env.locate(watched.fields.account, watched.fields.symbol, 1 + turn % 5, cmd);
  endtask

  // the hot record and the last one filled, read once the run has settled
  task read_run();
    sur_cmd cmd;
    env.table_read(SUR_TID_ORDER, 16'(hot.handle()), cmd);
    env.table_read(SUR_TID_ORDER, 16'(watched.handle()), cmd);
  endtask

  task run_done(string label);
    with_commands(label);
    read_run();
  endtask

  task setup();
    bit taken[2][int];
    env.axil.max_delay = 0;
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.put_group(WASH_GROUP, SUR_POLICY_REJECT_NEW);
    for (int i = 0; i < ACCOUNTS; i++)
      env.simple_account(account_of(i), 3, 1);
    for (int i = 0; i < 16; i++)
      env.simple_account(300 + i, WASH_GROUP, 1);
    for (int s = 0; s < SYMBOLS; s++)
      env.simple_symbol(400 + s, 0, 0, PRICE, 1000);

    // Wash entries that go to way 0 of sub-table 0 at a set whose payload word lies in bank 0. The
    // sets of the resting orders' entries are kept clear of them.
    for (int s = 0; s < SYMBOLS; s++) begin
      bit [25:0] key = env.model.wash_key(3, 400 + s);
      taken[0][env.model.wash_set(key, 0)] = 1'b1;
      taken[1][env.model.wash_set(key, 1)] = 1'b1;
    end
    for (int symbol = 500; symbol < env.cfg.symbols && wash_symbols.size() < ENTRIES; symbol++) begin
      bit [25:0] key  = env.model.wash_key(WASH_GROUP, symbol);
      int        set0 = env.model.wash_set(key, 0);
      int        set1 = env.model.wash_set(key, 1);
      if (!taken[0].exists(set0) && !taken[1].exists(set1) && bank_of(set0 * SUR_WASH_WAYS) == 0) begin
        env.simple_symbol(symbol, 0, 0, PRICE, 1000);
        wash_symbols.push_back(symbol);
        taken[0][set0] = 1'b1;
        taken[1][set1] = 1'b1;
      end
    end
    if (wash_symbols.size() < ENTRIES)
      error($sformatf("only %0d wash entries fit in bank 0 of sub-table 0, expected %0d", wash_symbols.size(),
                      ENTRIES));
    env.wait_quiet();
    start_log();

    for (int i = 0; i < RESTING; i++)
      expect_order(buy(account_of(i), 400 + i % SYMBOLS, 1000), SUR_RSN_NONE, "resting order");
    env.wait_quiet();
    foreach (env.sessions[s])
      foreach (env.sessions[s].sent[i]) begin
        sur_evt_order order = live_order(env.sessions[s].sent[i]);
        if (order != null) begin
          by_bank[bank_of(order.handle())].push_back(order);
          left[order.handle()] = 1000;
        end
      end
    foreach (by_bank[bank]) begin
      $display("[%0d] %0d resting orders with their handle in bank %0d", env.vif.cycle, by_bank[bank].size(), bank);
      if (by_bank[bank].size() < 40) begin
        error($sformatf("only %0d resting orders with their handle in bank %0d", by_bank[bank].size(), bank));
        return;
      end
      next_of_bank[bank] = 1;
    end
    if (wash_symbols.size() < ENTRIES)
      return;
    hot     = by_bank[0][0];
    watched = hot;

    for (int k = 0; k < 3; k++)
      foreach (wash_symbols[j]) begin
        sur_evt_order order;
        place(buy(300 + (3 * j + k) % 16, wash_symbols[j]), SUR_RSN_NONE, "resting buy of a wash entry", order);
        wash_orders[k].push_back(order);
        left[order.handle()] = 100;
      end
    foreach (wash_symbols[j]) begin
      sur_wash_entry entry = env.model.wash[env.model.wash_key(WASH_GROUP, wash_symbols[j])];
      if (entry.sub != 0 || bank_of(entry.set * SUR_WASH_WAYS + entry.way) != 0)
        error($sformatf("the entry of symbol %0d took sub-table %0d, set 0x%03h, way %0d, outside bank 0 of sub-table 0",
                        wash_symbols[j], entry.sub, entry.set, entry.way));
    end
    ready = 1'b1;
  endtask

  // Events read their record at launch and write it 11 slots later, so a run of n fills in one
  // bank parks n - 11 writes, and 36 distinct handles take the buffer past its mark. The hot
  // handle follows every d of them, and from d = 11 on its fill reads the entry its last fill
  // left in the buffer.
  task hot_runs();
    for (int distance = 1; distance <= 16; distance++) begin
      for (int j = 0; j < 36; j++) begin
        sur_evt_order order = next_in(0);
        if (order == hot)
          order = next_in(0);
        share(order);
        if ((j + 1) % distance == 0)
          share(hot);
      end
      run_done($sformatf("bank-0 run with the hot handle every %0d fills", distance));
    end
  endtask

  // runs of n fills in one bank, moving over the four banks twice, up and then down
  task bank_runs();
    int lengths[$] = '{2, 3, 5, 8, 12, 17, 24, 32, 40};
    foreach (lengths[l]) begin
      for (int run = 0; run < 8; run++) begin
        int bank = run < 4 ? run : 7 - run;
        for (int j = 0; j < lengths[l]; j++)
          share(next_in(bank));
      end
      run_done($sformatf("runs of %0d fills per bank", lengths[l]));
    end

    // the same with a gap of a few idle cycles after every four runs
    for (int gap = 0; gap <= 8; gap += 2) begin
      for (int run = 0; run < 8; run++) begin
        for (int j = 0; j < 12; j++)
          share(next_in(run % 4));
        if (run % 4 == 3) begin
          events_taken();
          env.wait_cycles(gap);
        end
      end
      run_done($sformatf("runs of 12 fills per bank with gaps of %0d cycles", gap));
    end
  endtask

  // Banks of period 11 put every fill's record write in the cycle in which the fill 11 slots
  // later reads the same bank, so every write parks. The entries of the banks not read in a
  // cycle drain in it, several banks at once, and the heavier patterns also reach the mark. The
  // first pattern spreads the fills evenly over the banks, which must never be held.
  task period_runs();
    int patterns[4][11] = '{'{0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2}, '{0, 0, 0, 0, 0, 0, 0, 0, 1, 2, 3},
                            '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 3}, '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1}};
    foreach (patterns[p]) begin
      int raised = stalls.total_rises();
      for (int slot = 0; slot < 88; slot++)
        share(next_in(patterns[p][slot % 11]));
      run_done($sformatf("banks of period 11, pattern %0d", p));
      if (p == 0 && stalls.total_rises() != raised)
        error("fills spread evenly over the four banks were held by a write-buffer stall");
    end
  endtask

  // Closing fills, first one per entry over 24 payload words of one bank, then the other two of
  // each entry d fills apart for d from 1 to 12. The second of these frees the entry's last slot,
  // which removes the entry.
  task wash_runs();
    sur_evt_order slots[int];
    sur_evt_order first[$]  = wash_orders[0];
    sur_evt_order second[$] = wash_orders[1];
    sur_evt_order last[$]   = wash_orders[2];
    int           next = 0;
    foreach (first[j]) begin
      fill_one(first[j]);
      post(fill(first[j], 100, 0));
    end
    run_done("closing fills on 24 payload words of one bank");

    foreach (second[j]) begin
      int at;
      while (slots.exists(next))
        next++;
      slots[next] = second[j];
      at = next + 1 + j % 12;
      while (slots.exists(at))
        at++;
      slots[at] = last[j];
    end
    foreach (slots[i]) begin
      fill_one(slots[i]);
      post(fill(slots[i], 100, 0));
    end
    run_done("closing fills of two orders of one entry at distances 1 to 12");
  endtask

  function bit aligned_index(bit [67:0] key);
    for (int sub = 0; sub < 2; sub++) begin
      int set = env.model.index_set(key, sub);
      if (bank_of(set) != 0 || env.model.index_ways_of(sub, set) == 4'hF)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function void align(sur_order_fields fields);
    while (!aligned_index(env.model.index_key(fields.session, fields.clordid)))
      fields.clordid = env.sessions[fields.session].fresh_id();
  endfunction

  // Replaces back to back whose old and new keys have both index sets in bank 0, so that bank 0 of
  // every way is read in every cycle and the inserts park. A new order on such a key goes in d
  // order slots ahead of its cancel and of a second new order with its ID, which find its insert
  // in flight for small d and already written, parked or not, from d = 6 on.
  task index_runs();
    int              distances[$] = '{1, 2, 3, 4, 5, 6, 8, 12};
    sur_order_fields placed[$];
    sur_evt_order    targets[$];
    int              next = 0;
    for (int s = 0; s < INDEX_SYMBOLS; s++)
      env.simple_symbol(440 + s, 0, 0, PRICE, 1000);
    env.wait_quiet();
    for (int i = 0; i < REPLACES * distances.size(); i++) begin
      sur_order_fields fields = buy(account_of(i), 440 + i % INDEX_SYMBOLS);
      align(fields);
      placed.push_back(fields);
      expect_order(fields, -1, "resting order on a bank-0 index key");
    end
    env.wait_quiet();
    foreach (placed[i]) begin
      sur_evt_order order = live_order(placed[i]);
      if (order != null)
        targets.push_back(order);
    end
    if (targets.size() < REPLACES * distances.size()) begin
      error($sformatf("%0d of %0d orders on bank-0 index keys accepted", targets.size(), placed.size()));
      return;
    end

    foreach (distances[r]) begin
      sur_order_fields probe = buy(account_of(r), 440 + r);
      align(probe);
      for (int slot = 0; slot < REPLACES + 3; slot++) begin
        if (slot == 2)
          expect_order(probe, SUR_RSN_NONE, "new order on a bank-0 index key");
        else if (slot == 2 + distances[r]) begin
          sur_order_fields cancel = env.cancel_of(probe);
          align(cancel);
          expect_order(cancel, SUR_RSN_NONE, $sformatf("cancel %0d order slots after its target", distances[r]));
        end else if (slot == 3 + distances[r])
          expect_order(probe.copy(), SUR_RSN_DUPLICATE_ID, "second new order with the target's ID");
        else begin
          sur_order_fields fields = env.replace_of(targets[next].fields, 100, 9_990_000);
          align(fields);
          expect_order(fields, -1, "replace with a bank-0 index key");
          next++;
        end
      end
      run_done($sformatf("replaces on bank-0 index keys, cancel %0d slots after its target", distances[r]));
    end
  endtask

  task read_wash();
    sur_cmd cmd;
    foreach (wash_symbols[j]) begin
      bit [25:0] key  = env.model.wash_key(WASH_GROUP, wash_symbols[j]);
      int        set0 = env.model.wash_set(key, 0);
      env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd0);
    end
    env.wait_quiet();
  endtask

  task body();
    int    marks[6];
    string wsh = {"cg_stall.cp_unit.", env.sb.cov.unit_bin(4)};
    env.reset();
    env.wait_init();
    setup();
    if (!ready)
      return;
    stalls = new(env);
    stalls.start();
    foreach (marks[unit])
      marks[unit] = env.sb.cov.hits[{"cg_stall.cp_unit.", env.sb.cov.unit_bin(unit)}];
    hot_runs();
    require_stall("ORDER", "bank-0 runs");
    bank_runs();
    period_runs();

    // the wash store asks for its stall through its unit, which tb_top does not split by table
    marks[4] = env.sb.cov.hits[wsh];
    wash_runs();
    $display("[%0d] closing fills on one payload bank: %0d cycles with the stall of %s raised", env.vif.cycle,
             env.sb.cov.hits[wsh] - marks[4], env.sb.cov.unit_bin(4));
    if (env.sb.cov.hits[wsh] == marks[4])
      error("closing fills on one payload bank, but sur_wsh never asked for a stall");

    index_runs();
    foreach (marks[unit])
      if (unit != 4)
        $display("[%0d] cycles with the stall of %s raised: %0d", env.vif.cycle, env.sb.cov.unit_bin(unit),
                 env.sb.cov.hits[{"cg_stall.cp_unit.", env.sb.cov.unit_bin(unit)}] - marks[unit]);
    read_wash();
    read_back("bank runs", 1'b0);
  endtask
endclass

function automatic sur_test sur_make_wbuf_test(string name, sur_env env);
  case (name)
    "wbuf_coalesce": begin
      sur_test_wbuf_coalesce test = new(env);
      return test;
    end
    "wbuf_banks": begin
      sur_test_wbuf_banks test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
