// Top-level tests of wash matching

// Groups of every policy with two accounts each, and plain symbols around 100.00
virtual class sur_wash_test extends sur_test;
  int        gates_mark;
  bit [31:0] next_exec;

  function new(sur_env env);
    super.new(env);
    gates_mark = 0;
    next_exec  = 32'd1000;
  endfunction

  // group 1 REJECT_NEW, 2 CANCEL_OLD, 3 BOTH, 4 policy value 3, 5 REJECT_NEW
  task wash_setup(int symbols = 32);
    int policy[6] = '{0, SUR_POLICY_REJECT_NEW, SUR_POLICY_CANCEL_OLD, SUR_POLICY_BOTH, 3, SUR_POLICY_REJECT_NEW};
    env.axil.max_delay = 0;
    for (int g = 1; g <= 5; g++) begin
      env.put_group(g, policy[g]);
      env.simple_account(10 * g + 1, g, 1);
      env.simple_account(10 * g + 2, g, 1);
    end
    for (int s = 0; s < symbols; s++)
      env.simple_symbol(300 + s, 0, 0, 100_000_000, 1000);
    env.axil.max_delay = 3;
    env.wait_quiet();
    gates_mark = env.sb.gate_seen;
  endtask

  // 100.00 plus a number of cents
  function longint price(int cents);
    return 64'd100_000_000 + longint'(cents) * 10_000;
  endfunction

  // each account sends on its own session
  function sur_order_fields limit_order(int account, int symbol, bit sell, int cents);
    return env.order(account % 16, account, symbol, sell, 100, price(cents));
  endfunction

  function sur_order_fields market_order(int account, int symbol, bit sell);
    return env.order(account % 16, account, symbol, sell, 100, 0, 1'b1);
  endfunction

  // the same order again under a fresh ID
  function sur_order_fields resend(sur_order_fields fields);
    sur_order_fields again = fields.copy();
    again.clordid = env.sessions[fields.session].fresh_id();
    return again;
  endfunction

  // Gate cancels seen on egress since the last call, against the count the rules give
  task expect_gates(int count, string what);
    int waited = 0;
    env.wait_quiet();
    // cancels trail the verdicts by up to one egress cycle each
    while (waited < 64 || (env.sb.cancels_exp.size() > 0 && waited < 4000)) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (env.sb.gate_seen - gates_mark != count)
      error($sformatf("%s: %0d gate cancels on egress, expected %0d", what, env.sb.gate_seen - gates_mark, count));
    gates_mark = env.sb.gate_seen;
  endtask

  function bit [11:0] group_of(int account);
    return env.accounts.exists(account) ? 12'(env.accounts[account].group) : 12'd0;
  endfunction

  // token of an order the gate has taken
  function bit [31:0] token(sur_order_fields fields);
    bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
    if (!env.model.index_map.exists(key)) begin
      error($sformatf("no live order has session %0d and ID 0x%0h", fields.session, fields.clordid));
      return '0;
    end
    return env.model.token_of(env.model.index_map[key]);
  endfunction

  // WASH reads of the key word and every slot of both sides of an entry
  task read_entry(int group, int symbol, output sur_cmd slots[32]);
    bit [25:0]     key;
    sur_wash_entry went;
    sur_cmd        cmd;
    key = env.model.wash_key(group, symbol);
    if (!env.model.wash.exists(key)) begin
      error($sformatf("no wash entry for group %0d and symbol %0d", group, symbol));
      return;
    end
    went = env.model.wash[key];
    for (int index = 0; index < 32; index++) begin
      bit [7:0] select;
      select = '0;
      select[SUR_WR_SEL_WAY +: 3]  = went.way;
      select[SUR_WR_SEL_SIDE]      = index >= 16;
      select[SUR_WR_SEL_SLOT +: 4] = index % 16;
      env.table_read(SUR_TID_WASH, 16'(went.sub << 15 | went.set), cmd, select);
      slots[index] = cmd;
    end
  endtask

  // The slot that holds a token, from the read-back, or -1
  function int slot_of(sur_cmd slots[32], bit [31:0] token);
    foreach (slots[i])
      if (slots[i] != null && slots[i].read_obs[SUR_WR_SLOT + SUR_WS_VALID] &&
          slots[i].read_obs[SUR_WR_SLOT + SUR_WS_TOKEN +: 32] == token)
        return i;
    return -1;
  endfunction

  // execution report on an order, with a fresh execution ID
  function bit [255:0] report(bit [7:0] kind, sur_order_fields fields, int leaves, bit gate = 1'b0);
    bit [255:0] data = '0;
    data[SUR_E_TYPE +: 8]        = kind;
    data[SUR_E_SESSION +: 8]     = fields.session;
    data[SUR_E_TOKEN +: 32]      = token(fields);
    data[SUR_E_CLORDID_LO +: 32] = fields.clordid[31:0];
    data[SUR_E_LEAVES +: 32]     = leaves;
    data[SUR_E_EXEC_ID +: 32]    = next_exec;
    data[SUR_E_SYMBOL]           = gate;
    next_exec++;
    return data;
  endfunction

  // Sends an event and waits for the port to take it. A port that never does ends the test.
  task deliver(bit [255:0] data, output bit taken);
    env.send_event(data);
    events_taken(taken);
  endtask

  task events_taken(output bit taken, input int limit = 2000);
    int waited = 0;
    while (env.edrv.queued > 0 && waited < limit) begin
      @(posedge env.vif.clk);
      waited++;
    end
    taken = env.edrv.queued == 0;
    if (!taken)
      error($sformatf("%0d event beats not taken within %0d cycles: s_evt_tready stayed low", env.edrv.queued, limit));
  endtask
endclass

// WASH_SIDE_FULL: the 17th working price on a side, pending slots counted as taken
class sur_test_wash_side extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields first;
    sur_order_fields fields;
    sur_cmd          slots[32];
    env.reset();
    env.wait_init();
    wash_setup();

    // sixteen buys of two accounts, then one more on either account
    for (int i = 0; i < 16; i++) begin
      fields = limit_order(i < 8 ? 11 : 12, 300, 1'b0, -i);
      if (i == 0)
        first = fields;
      expect_order(fields, SUR_RSN_NONE, $sformatf("working buy %0d", i + 1));
    end
    expect_order(limit_order(12, 300, 1'b0, -20), SUR_RSN_WASH_SIDE_FULL, "17th working buy price");
    expect_order(limit_order(11, 300, 1'b0, -16), SUR_RSN_WASH_SIDE_FULL, "17th working buy, own account");
    expect_order(market_order(11, 300, 1'b0), SUR_RSN_WASH_SIDE_FULL, "17th buy, market");
    expect_order(env.replace_of(first, 200, price(-1)), SUR_RSN_WASH_SIDE_FULL, "replacement on a full side");
    for (int i = 0; i < 16; i++)
      expect_order(limit_order(12, 300, 1'b1, 1 + i), SUR_RSN_NONE, $sformatf("working sell %0d", i + 1));
    expect_order(limit_order(11, 300, 1'b1, 30), SUR_RSN_WASH_SIDE_FULL, "17th working sell price");
    expect_order(limit_order(11, 300, 1'b1, -5), SUR_RSN_WASH_SIDE_FULL, "17th sell that would cross");
    expect_order(limit_order(51, 300, 1'b0, 0), SUR_RSN_NONE, "another group on the same symbol");
    expect_order(limit_order(11, 301, 1'b0, 0), SUR_RSN_NONE, "the same group on another symbol");
    expect_gates(0, "REJECT_NEW sides");

    // a full side under CANCEL_OLD sends no cancel
    for (int i = 0; i < 16; i++)
      expect_order(limit_order(21, 302, 1'b1, 1 + i), SUR_RSN_NONE, "working sell");
    expect_order(limit_order(22, 302, 1'b0, -1), SUR_RSN_NONE, "working buy");
    expect_order(limit_order(21, 302, 1'b1, -1), SUR_RSN_WASH_SIDE_FULL, "crossing sell on a full side");
    expect_gates(0, "crossing order on a full side");

    // a cancel-pending slot still takes its place
    expect_order(limit_order(21, 303, 1'b1, 0), SUR_RSN_NONE, "sell to be marked");
    expect_order(limit_order(22, 303, 1'b0, 0), SUR_RSN_WASH_RETRY, "buy that marks it");
    for (int i = 0; i < 15; i++)
      expect_order(limit_order(21, 303, 1'b1, 1 + i), SUR_RSN_NONE, "working sell");
    expect_order(limit_order(22, 303, 1'b1, 40), SUR_RSN_WASH_SIDE_FULL, "17th sell with one slot pending");
    expect_gates(1, "marked slot");

    read_entry(1, 300, slots);
    read_entry(2, 303, slots);
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// WASH_SET_FULL: four sets of sub-table 0 and five of sub-table 1 filled by keys that have one
// candidate in each, then more keys of the same sets
class sur_test_wash_set_full extends sur_wash_test;
  localparam int SETS0     = 4;
  localparam int SETS1     = 5;
  localparam int PAIR_KEYS = 4;

  // hashes of the group and symbol halves of a key, by sub-table
  int          first_group;
  int unsigned group_hash[2][$];
  int unsigned symbol_hash[2][$];
  int          symbols_of[int][$];

  function new(sur_env env);
    super.new(env);
  endfunction

  // Both hashes are linear over GF(2), so the sets of {group, symbol} are the XOR of those of
  // {group, 0} and {0, symbol}. The halves are hashed once and symbols indexed by their set in
  // sub-table 0.
  function void hash_halves(int first, int group_limit);
    int width = env.cfg.wash_w;
    first_group = first;
    for (int sub = 0; sub < 2; sub++) begin
      group_hash[sub].delete();
      symbol_hash[sub].delete();
      for (int group = first; group < group_limit; group++)
        group_hash[sub].push_back(sur_hash({12'(group), 14'd0}, 26, width, sub));
      for (int symbol = 0; symbol < env.cfg.symbols; symbol++)
        symbol_hash[sub].push_back(sur_hash({12'd0, 14'(symbol)}, 26, width, sub));
    end
    symbols_of.delete();
    for (int symbol = 0; symbol < env.cfg.symbols; symbol++)
      symbols_of[symbol_hash[0][symbol]].push_back(symbol);
  endfunction

  // keys of the configured groups and symbols whose set in sub-table 0 is set0, by their set in sub-table 1
  function void keys_of(int set0, ref bit [25:0] keys[int][$]);
    keys.delete();
    for (int g = 0; g < group_hash[0].size(); g++) begin
      int unsigned wanted = set0 ^ group_hash[0][g];
      if (!symbols_of.exists(wanted))
        continue;
      for (int i = 0; i < symbols_of[wanted].size(); i++) begin
        int        symbol = symbols_of[wanted][i];
        bit [25:0] key    = {12'(first_group + g), 14'(symbol)};
        if (env.model.wash_set(key, 0) != set0)
          error($sformatf("key 0x%07h was built for set 0x%03h of sub-table 0", key, set0));
        keys[group_hash[1][g] ^ symbol_hash[1][symbol]].push_back(key);
      end
    end
  endfunction

  // Empty sets of sub-table 0 and 1 such that every pair has PAIR_KEYS keys. At full size a set of
  // sub-table 0 shares keys with half the sets of sub-table 1, so sets of sub-table 0 that reach
  // too few of the sets already common are passed over.
  function bit choose_sets(int first, int group_limit, output int sets0[SETS0], output int sets1[SETS1],
                           output bit [25:0] pair_keys[SETS0 * SETS1][$]);
    bit [25:0] keys[SETS0][int][$];
    int        common[$];
    int        found;

    hash_halves(first, group_limit);
    found = 0;
    for (int set = 0; set < env.cfg.wash_sets && found < SETS0; set++) begin
      bit [25:0] candidates[int][$];
      int        still[$];
      if (env.model.wash_ways_of(0, set) != 0)
        continue;
      keys_of(set, candidates);
      if (found == 0) begin
        foreach (candidates[other])
          if (env.model.wash_ways_of(1, other) == 0 && candidates[other].size() >= PAIR_KEYS)
            still.push_back(other);
      end else begin
        foreach (common[i])
          if (candidates.exists(common[i]) && candidates[common[i]].size() >= PAIR_KEYS)
            still.push_back(common[i]);
      end
      if (still.size() < SETS1)
        continue;
      keys[found]  = candidates;
      sets0[found] = set;
      common       = still;
      found++;
    end
    if (found < SETS0) begin
      error($sformatf("only %0d sets of sub-table 0 share %0d keys with each of %0d sets of sub-table 1", found,
                      PAIR_KEYS, SETS1));
      return 1'b0;
    end
    for (int b = 0; b < SETS1; b++)
      sets1[b] = common[b];
    for (int a = 0; a < SETS0; a++)
      for (int b = 0; b < SETS1; b++)
        for (int i = 0; i < PAIR_KEYS; i++)
          pair_keys[a * SETS1 + b].push_back(keys[a][sets1[b]][i]);
    return 1'b1;
  endfunction

  task body();
    int              sets0[SETS0];
    int              sets1[SETS1];
    bit [25:0]       pair_keys[SETS0 * SETS1][$];
    bit [25:0]       order_keys[$];
    int              taken0[SETS0];
    int              taken1[SETS1];
    int              expect_full;
    int              accepted_key;
    bit              have_group[int];
    bit              have_symbol[int];
    sur_limit_info   limit;
    sur_cmd          slots[32];

    // the examples of the specification
    if (sur_hash({12'd9, 14'd7}, 26, 12, 0) != 'h5A5 || sur_hash({12'd9, 14'd7}, 26, 12, 1) != 'h8F4)
      error("the wash key of group 9 and symbol 7 does not hash to sets 0x5A5 and 0x8F4 at W = 12");
    if (sur_hash({12'd9, 14'd7}, 26, 8, 0) != 'hA5 || sur_hash({12'd9, 14'd7}, 26, 8, 1) != 'hF4)
      error("the wash key of group 9 and symbol 7 does not hash to sets 0xA5 and 0xF4 at W = 8");

    // each key has an account of the same number as its group
    if (!choose_sets(0, env.cfg.groups < env.cfg.accounts ? env.cfg.groups : env.cfg.accounts, sets0, sets1, pair_keys))
      return;
    for (int i = 0; i < PAIR_KEYS; i++)
      foreach (pair_keys[p])
        order_keys.push_back(pair_keys[p][i]);

    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    limit = new();
    limit.id = 1;
    env.put_limit(limit);
    foreach (order_keys[i]) begin
      int group  = order_keys[i][25:14];
      int symbol = order_keys[i][13:0];
      if (!have_group.exists(group)) begin
        sur_account_info info = new();
        info.id    = group;
        info.group = group;
        info.limit = 1;
        info.valid = 1'b1;
        info.kill  = 1'b0;
        env.put_account(info);
        have_group[group] = 1'b1;
      end
      if (!have_symbol.exists(symbol)) begin
        env.simple_symbol(symbol, 0, 0, 100_000_000, 1000);
        have_symbol[symbol] = 1'b1;
      end
    end
    env.wait_quiet();

    // Placement by the rule of the specification: the set with fewer taken ways, sub-table 0 on a tie
    expect_full = 0;
    accepted_key = -1;
    foreach (order_keys[i]) begin
      int a = i % (SETS0 * SETS1) / SETS1;
      int b = i % SETS1;
      int reason;
      if (taken0[a] == 8 && taken1[b] == 8) begin
        reason = SUR_RSN_WASH_SET_FULL;
        expect_full++;
      end else begin
        reason = SUR_RSN_NONE;
        if (taken1[b] < taken0[a])
          taken1[b]++;
        else
          taken0[a]++;
        accepted_key = i;
      end
      expect_order(env.order(i % 16, order_keys[i][25:14], order_keys[i][13:0], 1'b0, 100, 100_000_000), reason,
                   $sformatf("key 0x%07h", order_keys[i]));
    end
    if (expect_full == 0)
      error("the key order fills no candidate pair");
    $display("%0d keys on sets %p of sub-table 0 and %p of sub-table 1: %0d expected WASH_SET_FULL",
             order_keys.size(), sets0, sets1, expect_full);

    // an existing entry takes more orders however full its sets are
    expect_order(env.order(3, order_keys[accepted_key][25:14], order_keys[accepted_key][13:0], 1'b1, 100,
                           101_000_000), SUR_RSN_NONE, "sell on an existing entry");
    expect_order(env.order(4, order_keys[accepted_key][25:14], order_keys[accepted_key][13:0], 1'b0, 100,
                           99_000_000), SUR_RSN_NONE, "second buy on an existing entry");
    env.wait_quiet();
    if (env.sb.reason_seen[SUR_RSN_WASH_SET_FULL] != expect_full)
      error($sformatf("%0d WASH_SET_FULL verdicts, expected %0d", env.sb.reason_seen[SUR_RSN_WASH_SET_FULL],
                      expect_full));
    read_entry(order_keys[accepted_key][25:14], order_keys[accepted_key][13:0], slots);
    for (int way = 0; way < 8; way++)
      for (int sub = 0; sub < 2; sub++) begin
        sur_cmd cmd;
        env.table_read(SUR_TID_WASH, 16'(sub << 15 | (sub ? sets1[way % SETS1] : sets0[way % SETS0])), cmd,
                       8'(way));
      end
    env.check_registers();
  endtask
endclass

// Crossing rules and the three policies
class sur_test_wash_policy extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields fields;
    sur_cmd          slots[32];
    env.reset();
    env.wait_init();
    wash_setup();

    // REJECT_NEW, limit prices, equal prices, another account and the own account
    expect_order(limit_order(11, 300, 1'b0, 0), SUR_RSN_NONE, "buy at 100.00");
    expect_order(limit_order(12, 300, 1'b1, 0), SUR_RSN_WASH_CROSS, "sell at the same price, other account");
    expect_order(limit_order(12, 300, 1'b1, 1), SUR_RSN_NONE, "sell one tick above");
    expect_order(limit_order(11, 300, 1'b0, 1), SUR_RSN_WASH_CROSS, "buy at the sell's price");
    expect_order(limit_order(11, 300, 1'b0, 2), SUR_RSN_WASH_CROSS, "buy above the sell");
    expect_order(limit_order(11, 300, 1'b1, -1), SUR_RSN_WASH_CROSS, "sell below the own account's buy");
    expect_order(limit_order(11, 300, 1'b0, -1), SUR_RSN_NONE, "buy below every sell");
    expect_order(limit_order(51, 300, 1'b1, -50), SUR_RSN_NONE, "another group crosses nothing");
    expect_order(limit_order(51, 300, 1'b0, 50), SUR_RSN_WASH_CROSS, "that group's buy crosses its sell");
    expect_gates(0, "REJECT_NEW");

    // market orders both ways
    expect_order(limit_order(11, 301, 1'b1, 500), SUR_RSN_NONE, "sell at 105.00");
    expect_order(market_order(12, 301, 1'b0), SUR_RSN_WASH_CROSS, "market buy crosses a far sell");
    expect_order(market_order(12, 301, 1'b1), SUR_RSN_NONE, "market sell rests");
    expect_order(limit_order(11, 301, 1'b0, -900), SUR_RSN_WASH_CROSS, "low buy crossed by the resting market sell");
    expect_order(market_order(11, 302, 1'b0), SUR_RSN_NONE, "market buy rests");
    expect_order(limit_order(12, 302, 1'b1, 900), SUR_RSN_WASH_CROSS, "high sell crossed by the resting market buy");
    expect_order(market_order(12, 302, 1'b1), SUR_RSN_WASH_CROSS, "market sell against a market buy");
    expect_gates(0, "market orders under REJECT_NEW");

    // CANCEL_OLD: every crossing slot gets one cancel, then WASH_PENDING with none
    expect_order(limit_order(21, 303, 1'b1, 0), SUR_RSN_NONE, "sell at 100.00");
    expect_order(limit_order(22, 303, 1'b1, 50), SUR_RSN_NONE, "sell at 100.50");
    expect_order(limit_order(21, 303, 1'b1, 100), SUR_RSN_NONE, "sell at 101.00");
    expect_order(limit_order(22, 303, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy at 100.50 crosses two sells");
    expect_gates(2, "CANCEL_OLD, two crossing sells");
    expect_order(limit_order(22, 303, 1'b0, -100), SUR_RSN_NONE, "buy at 99.00 crosses nothing");
    expect_order(limit_order(21, 303, 1'b0, 0), SUR_RSN_WASH_PENDING, "buy crossing a marked sell");
    expect_order(limit_order(21, 303, 1'b0, 100), SUR_RSN_WASH_PENDING, "buy crossing marked and unmarked sells");
    expect_gates(0, "WASH_PENDING sends nothing");
    expect_order(limit_order(21, 303, 1'b1, -100), SUR_RSN_WASH_RETRY, "sell at 99.00 crosses the buy");
    expect_gates(1, "CANCEL_OLD, one crossing buy");
    expect_order(limit_order(21, 304, 1'b0, 0), SUR_RSN_NONE, "buy to be crossed by a market sell");
    expect_order(market_order(11, 304, 1'b1), SUR_RSN_NONE, "market sell of another group");
    expect_order(market_order(22, 304, 1'b1), SUR_RSN_WASH_RETRY, "market sell of the group");
    expect_order(market_order(22, 305, 1'b0), SUR_RSN_NONE, "market buy rests");
    expect_order(limit_order(21, 305, 1'b1, 900), SUR_RSN_WASH_RETRY, "high sell crossed by the market buy");
    expect_gates(2, "CANCEL_OLD and market orders");

    // BOTH: WASH_CROSS with the cancels
    expect_order(limit_order(31, 306, 1'b0, 0), SUR_RSN_NONE, "buy at 100.00");
    expect_order(limit_order(32, 306, 1'b0, 20), SUR_RSN_NONE, "buy at 100.20");
    expect_order(limit_order(31, 306, 1'b0, -20), SUR_RSN_NONE, "buy at 99.80");
    expect_order(limit_order(31, 306, 1'b1, 0), SUR_RSN_WASH_CROSS, "sell at 100.00 crosses two buys");
    expect_gates(2, "BOTH");
    expect_order(limit_order(32, 306, 1'b1, -50), SUR_RSN_WASH_PENDING, "sell crossing marked buys");
    expect_order(limit_order(32, 306, 1'b1, 20), SUR_RSN_WASH_PENDING, "sell at a marked buy's price");
    expect_gates(0, "BOTH, pending");

    // policy value 3 behaves as REJECT_NEW
    expect_order(limit_order(41, 307, 1'b0, 0), SUR_RSN_NONE, "buy at 100.00");
    expect_order(limit_order(42, 307, 1'b1, 0), SUR_RSN_WASH_CROSS, "sell at the same price");
    expect_order(market_order(42, 307, 1'b1), SUR_RSN_WASH_CROSS, "market sell");
    expect_order(limit_order(42, 307, 1'b0, 10), SUR_RSN_NONE, "buy on the same side");
    expect_gates(0, "policy value 3");

    // replacements are checked like new orders
    fields = limit_order(11, 308, 1'b0, -100);
    expect_order(fields, SUR_RSN_NONE, "buy at 99.00");
    expect_order(limit_order(12, 308, 1'b1, 100), SUR_RSN_NONE, "sell at 101.00");
    expect_order(env.replace_of(fields, 100, price(100)), SUR_RSN_WASH_CROSS, "replace up to the sell's price");
    expect_order(env.replace_of(fields, 100, price(50)), SUR_RSN_NONE, "replace below the sell");
    fields = limit_order(21, 309, 1'b1, 100);
    expect_order(fields, SUR_RSN_NONE, "sell at 101.00");
    expect_order(limit_order(22, 309, 1'b0, 0), SUR_RSN_NONE, "buy at 100.00");
    expect_order(env.replace_of(fields, 100, price(0)), SUR_RSN_WASH_RETRY, "replace down onto the buy");
    expect_gates(1, "replacements");

    read_entry(1, 300, slots);
    read_entry(1, 302, slots);
    read_entry(2, 303, slots);
    read_entry(3, 306, slots);
    read_entry(4, 307, slots);
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Crossing orders in consecutive slots: the later sees the earlier one's slot and marks
class sur_test_wash_pending extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_cmd slots[32];
    env.reset();
    env.wait_init();
    wash_setup();

    expect_order(limit_order(21, 300, 1'b1, 0), SUR_RSN_NONE, "resting sell");
    env.wait_quiet();
    expect_order(limit_order(22, 300, 1'b0, 0), SUR_RSN_WASH_RETRY, "buy that marks the sell");
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_PENDING, "next slot, crossing the marked sell");
    expect_order(limit_order(21, 300, 1'b0, 100), SUR_RSN_WASH_PENDING, "slot after, own account");
    expect_gates(1, "CANCEL_OLD, back to back");

    expect_order(limit_order(31, 301, 1'b1, 0), SUR_RSN_NONE, "resting sell");
    env.wait_quiet();
    expect_order(limit_order(32, 301, 1'b0, 0), SUR_RSN_WASH_CROSS, "buy that marks the sell");
    expect_order(limit_order(32, 301, 1'b0, 0), SUR_RSN_WASH_PENDING, "same buy in the next slot");
    expect_gates(1, "BOTH, back to back");

    // a new order and the order that crosses it in the next slot
    expect_order(limit_order(11, 302, 1'b0, 0), SUR_RSN_NONE, "buy");
    expect_order(limit_order(12, 302, 1'b1, 0), SUR_RSN_WASH_CROSS, "sell in the next slot");
    expect_order(limit_order(21, 303, 1'b0, 0), SUR_RSN_NONE, "buy");
    expect_order(limit_order(22, 303, 1'b1, -1), SUR_RSN_WASH_RETRY, "sell in the next slot");
    expect_order(limit_order(22, 303, 1'b1, -2), SUR_RSN_WASH_PENDING, "sell in the slot after");
    expect_order(limit_order(41, 304, 1'b0, 0), SUR_RSN_NONE, "buy");
    expect_order(limit_order(42, 304, 1'b1, 0), SUR_RSN_WASH_CROSS, "sell in the next slot");
    expect_gates(1, "new orders crossed in the next slot");

    // WASH_PENDING sends no cancel for a crossing slot that is not marked
    expect_order(limit_order(21, 305, 1'b1, 0), SUR_RSN_NONE, "sell at 100.00");
    expect_order(limit_order(22, 305, 1'b0, 0), SUR_RSN_WASH_RETRY, "buy that marks it");
    expect_order(limit_order(21, 305, 1'b1, -50), SUR_RSN_NONE, "sell at 99.50, not marked");
    expect_order(limit_order(22, 305, 1'b0, 0), SUR_RSN_WASH_PENDING, "buy crossing both");
    expect_gates(1, "no cancel for the unmarked sell");
    expect_order(limit_order(22, 305, 1'b0, -50), SUR_RSN_WASH_RETRY, "buy crossing only the unmarked sell");
    expect_gates(1, "cancel of the unmarked sell");

    read_entry(2, 300, slots);
    read_entry(2, 305, slots);
    env.check_registers();
  endtask
endclass

// S3: the resting order launched two cycles ahead of the order that cancels it leaves egress first
class sur_test_wash_s3 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields resting[$];
    env.reset();
    env.wait_init();
    wash_setup(48);

    for (int round = 0; round < 2; round++) begin
      // the second round queues egress behind a busy sink
      if (round == 1) begin
        env.egr_sink.mode      = sur_sink::RANDOM;
        env.egr_sink.ready_pct = 30;
      end
      for (int i = 0; i < 24; i++) begin
        int              symbol = 300 + 24 * round + i;
        bit              sell   = i % 2;
        sur_order_fields rest;
        rest = i % 6 == 5 ? market_order(21, symbol, sell) : limit_order(21, symbol, sell, 0);
        resting.push_back(rest);
        expect_order(rest, SUR_RSN_NONE, "resting order");
        expect_order(i % 6 == 4 ? market_order(22, symbol, !sell) : limit_order(22, symbol, !sell, 0),
                     SUR_RSN_WASH_RETRY, "crossing order in the next slot");
        // a forwarded order between pairs
        if (i % 3 == 0)
          expect_order(limit_order(11, symbol, 1'b0, 0), SUR_RSN_NONE, "another group");
      end
      env.wait_quiet();
      env.egr_sink.mode = sur_sink::ALWAYS;
      expect_gates(24, "one cancel per pair");
    end

    foreach (resting[i]) begin
      bit [31:0] target = token(resting[i]);
      if (!env.sb.token_left.exists(target) || !env.sb.cancel_left.exists(target))
        error($sformatf("resting order 0x%08h: order or gate cancel not seen on egress", target));
      else if (env.sb.token_left[target] >= env.sb.cancel_left[target])
        error($sformatf("gate cancel of 0x%08h at %0d, the order itself at %0d", target, env.sb.cancel_left[target],
                        env.sb.token_left[target]));
    end
    env.check_registers();
  endtask
endclass

// S5: 4,096 groups with one order in each of 8 symbols, at full size
class sur_test_wash_s5 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    int              groups;
    int              symbols[8] = '{7, 100, 1234, 4095, 4096, 8191, 12000, 16383};
    sur_limit_info   limit;
    sur_cmd          cmd;
    longint          started;
    bit              used[bit [67:0]];
    sur_account_info infos[$];

    env.reset();
    env.wait_init();
    groups = env.cfg.groups;
    env.axil.max_delay = 0;
    limit = new();
    limit.id = 1;
    env.put_limit(limit);
    // one account per group, loaded back to back
    env.axil.poll_gap = 0;
    for (int g = 0; g < groups; g++) begin
      sur_account_info info = new();
      info.id    = g;
      info.group = g;
      info.limit = 1;
      info.valid = 1'b1;
      info.kill  = 1'b0;
      infos.push_back(info);
    end
    env.put_accounts(infos);
    env.axil.poll_gap = 2;
    foreach (symbols[s])
      env.simple_symbol(symbols[s], 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    $display("[%0d] %0d accounts in %0d groups and 8 symbols loaded", env.vif.cycle, groups, groups);

    // random IDs, because the sessions' own ID sequences fill index buckets at this load
    started = longint'(env.vif.cycle);
    for (int g = 0; g < groups; g++)
      foreach (symbols[s]) begin
        int              index = 8 * g + s;
        sur_order_fields fields;
        while (env.drv.queued > 32)
          @(posedge env.vif.clk);
        fields = env.order(index % 16, g, symbols[s], index % 3 == 0, 100, 100_000_000);
        do
          fields.clordid = {$urandom, $urandom};
        while (used.exists(env.model.index_key(fields.session, fields.clordid)));
        used[env.model.index_key(fields.session, fields.clordid)] = 1'b1;
        expect_order(fields, SUR_RSN_NONE, "one order per group and symbol");
      end
    env.wait_quiet(400000);
    $display("[%0d] %0d orders in %0d cycles, %0d wash entries", env.vif.cycle, 8 * groups,
             longint'(env.vif.cycle) - started, env.model.wash.size());
    if (env.sb.reason_seen[SUR_RSN_NONE] != 8 * groups)
      error($sformatf("%0d of %0d orders forwarded", env.sb.reason_seen[SUR_RSN_NONE], 8 * groups));

    // the handles are used up, the wash store is not
    if (8 * groups == env.cfg.orders)
      expect_order(env.order(0, 0, symbols[0], 1'b1, 100, 100_000_000), SUR_RSN_ORDERS_FULL, "one order more");
    for (int i = 0; i < 64; i++)
      env.table_read(SUR_TID_WASH, 16'($urandom_range(1) << 15 | $urandom_range(4095)), cmd, 8'($urandom_range(7)));
    env.check_registers();
  endtask
endclass

// WASH table reads through TBL_CMD
class sur_test_wash_table extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields marked;
    sur_order_fields market;
    sur_cmd          slots[32];
    sur_cmd          cmd;
    bit [31:0]       target;
    int              slot;
    env.reset();
    env.wait_init();
    wash_setup();

    // the key of the specification's example: group 9 and symbol 7, sets 0x5A5 and 0x8F4
    env.put_group(9, SUR_POLICY_REJECT_NEW);
    env.simple_account(90, 9, 1);
    env.simple_symbol(7, 0, 0, 100_000_000, 1000);
    expect_order(env.order(9, 90, 7, 1'b1, 100, price(25)), SUR_RSN_NONE, "group 9, symbol 7");

    expect_order(limit_order(11, 300, 1'b0, 0), SUR_RSN_NONE, "buy");
    expect_order(limit_order(12, 300, 1'b0, -10), SUR_RSN_NONE, "buy");
    market = market_order(12, 300, 1'b0);
    expect_order(market, SUR_RSN_NONE, "market buy");
    expect_order(limit_order(11, 300, 1'b1, 800), SUR_RSN_WASH_CROSS, "sell crossed by the market buy");
    marked = limit_order(21, 301, 1'b1, 0);
    expect_order(marked, SUR_RSN_NONE, "sell");
    expect_order(limit_order(22, 301, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy that marks it");
    expect_order(limit_order(22, 301, 1'b0, -50), SUR_RSN_NONE, "buy below");
    env.wait_quiet();

    env.table_read(SUR_TID_WASH, 16'h05A5, cmd, 8'd0);
    env.wait_quiet();
    if (cmd.read_obs[SUR_WR_KEY +: 26] != {12'd9, 14'd7} || !cmd.read_obs[SUR_WR_VALID])
      error($sformatf("set 0x5A5 way 0 of sub-table 0 reads key 0x%07h valid %0d, expected group 9 symbol 7",
                      cmd.read_obs[SUR_WR_KEY +: 26], cmd.read_obs[SUR_WR_VALID]));
    read_entry(9, 7, slots);
    read_entry(1, 300, slots);
    env.wait_quiet();
    target = token(market);
    slot   = slot_of(slots, target);
    if (slot < 0 || slot >= 16)
      error($sformatf("market buy 0x%08h not found on the buy side", target));
    else if (!slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_MARKET] ||
             slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_PRICE +: SUR_WS_PRICE_W] != 0 ||
             slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_SESSION +: 4] != 12)
      error($sformatf("market buy slot reads %h", slots[slot].read_obs[SUR_WR_SLOT +: SUR_WS_W]));
    read_entry(2, 301, slots);
    env.wait_quiet();
    target = token(marked);
    slot   = slot_of(slots, target);
    if (slot < 16)
      error($sformatf("marked sell 0x%08h not found on the sell side", target));
    else if (!slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_PENDING] ||
             slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_PRICE +: SUR_WS_PRICE_W] != price(0) ||
             slots[slot].read_obs[SUR_WR_SLOT + SUR_WS_SESSION +: 4] != 5)
      error($sformatf("marked sell slot reads %h", slots[slot].read_obs[SUR_WR_SLOT +: SUR_WS_W]));

    // empty ways, both sub-tables, and refused commands
    for (int way = 0; way < 8; way++) begin
      env.table_read(SUR_TID_WASH, 16'h0FFF, cmd, 8'(way));
      env.table_read(SUR_TID_WASH, 16'h8000 | 16'(way), cmd, 8'(way | 8'h18));
    end
    env.table_read(SUR_TID_WASH, 16'h1000, cmd, 8'd0);
    env.table_write(SUR_TID_WASH, 16'h05A5, '0, 1);
    env.wait_quiet();
    env.check_registers();
  endtask
endclass

// Egress held for tens of thousands of cycles with crossing orders and table commands in flight
class sur_test_wash_deadlock extends sur_wash_test;
  int hold_cycles;

  function new(sur_env env);
    super.new(env);
    hold_cycles = 20000;
    void'($value$plusargs("hold=%d", hold_cycles));
  endfunction

  task body();
    bit     holding;
    int     commands;
    int     expected;
    longint released;
    env.reset();
    env.wait_init();
    wash_setup();
    env.cfg.watchdog_cycles = 4 * hold_cycles;

    // sixteen sells on four symbols and eight buys on four more
    for (int s = 0; s < 4; s++)
      for (int i = 0; i < 16; i++)
        expect_order(limit_order(21 + i % 2, 300 + s, 1'b1, i), SUR_RSN_NONE, "resting sell");
    for (int s = 4; s < 8; s++)
      for (int i = 0; i < 8; i++)
        expect_order(limit_order(21 + i % 2, 300 + s, 1'b0, -i), SUR_RSN_NONE, "resting buy");
    expect_gates(0, "resting orders");

    env.egr_sink.hold = 1'b1;
    holding = 1'b1;
    env.axil.check_busy_time = 1'b1;
    commands = 0;
    fork
      begin
        sur_cmd          cmd;
        sur_limit_info   limit;
        bit [25:0]       key;
        sur_wash_entry   went;
        while (holding) begin
          env.wait_cycles($urandom_range(200, 50));
          case (commands % 4)
            0: env.table_read(SUR_TID_EXPOSURE, 21, cmd);
            1: begin
              key  = env.model.wash_key(2, 300 + commands % 8);
              went = env.model.wash[key];
              env.table_read(SUR_TID_WASH, 16'(went.sub << 15 | went.set), cmd, 8'(went.way | (commands % 16) << 4));
            end
            2: begin
              limit = new();
              limit.id = 1;
              env.put_limit(limit);
            end
            default: env.table_read(SUR_TID_GROUP, 2, cmd);
          endcase
          commands++;
        end
      end
      begin
        expected = 0;
        for (int s = 0; s < 4; s++) begin
          expect_order(limit_order(22, 300 + s, 1'b0, 100), SUR_RSN_WASH_RETRY, "buy crossing sixteen sells");
          expected += 16;
          expect_order(limit_order(21, 300 + s, 1'b0, -100), SUR_RSN_NONE, "buy below, waits for egress");
          expect_order(limit_order(21, 300 + s, 1'b0, 0), SUR_RSN_WASH_PENDING, "buy crossing marked sells");
        end
        for (int s = 4; s < 8; s++) begin
          expect_order(limit_order(22, 300 + s, 1'b1, -20), SUR_RSN_WASH_RETRY, "sell crossing eight buys");
          expected += 8;
          expect_order(limit_order(21, 300 + s, 1'b1, 100), SUR_RSN_NONE, "sell above, waits for egress");
        end
        for (int i = 0; i < 40; i++)
          expect_order(limit_order(51, 310 + i % 8, i % 2, i % 2 ? 200 + i : -200 - i), SUR_RSN_NONE,
                       "another group, waits for egress");
        env.wait_cycles(hold_cycles);
        holding = 1'b0;
        env.egr_sink.hold = 1'b0;
        released = longint'(env.vif.cycle);
      end
    join
    if (commands < hold_cycles / 250)
      error($sformatf("only %0d table commands completed while egress was held", commands));
    $display("[%0d] egress released after %0d cycles, %0d table commands during the hold", released, hold_cycles,
             commands);
    env.axil.check_busy_time = 1'b0;
    expect_gates(expected, "gate cancels after the hold");
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// One order every two cycles on one account and symbol, with crossing orders among them
class sur_test_wash_throughput extends sur_wash_test;
  int orders;

  function new(sur_env env);
    super.new(env);
    orders = 2000;
    void'($value$plusargs("orders=%d", orders));
  endfunction

  task body();
    env.reset();
    env.wait_init();
    wash_setup(2);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    for (int i = 0; i < orders; i++) begin
      sur_order_fields fields;
      while (env.drv.queued > 16)
        @(posedge env.vif.clk);
      case (i % 8)
        1, 3, 5: fields = env.order(i % 16, 21, 300, 1'b1, 100, price(100 + i / 8 % 40));
        7: fields = env.order(i % 16, 21, 300, 1'b0, 100, price(120 + i / 8 % 40));
        default: fields = env.order(i % 16, 21, 300, 1'b0, 100, price(-i / 8 % 40));
      endcase
      env.send(fields);
    end
    env.wait_quiet();
    env.wait_cycles(64);
    $display("%0d orders on account 21 and symbol 300: %0d cycles with a beat offered, %0d stalled; %0d gate cancels",
             orders, env.mon.offered, env.mon.stalled, env.sb.gate_seen);
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.latency_min != SUR_VERDICT_CYCLE || env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    if (env.sb.reason_seen[SUR_RSN_WASH_RETRY] == 0 || env.sb.reason_seen[SUR_RSN_WASH_PENDING] == 0 ||
        env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL] == 0 || env.sb.gate_seen == 0)
      error("the stream did not reach WASH_RETRY, WASH_PENDING and WASH_SIDE_FULL with gate cancels");
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// S1: cancel-resting rejects the crossing order, and its resubmission passes once the resting order closed
class sur_test_wash_s1 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields resting;
    sur_order_fields crossing;
    sur_cmd          slots[32];
    bit              taken;
    env.reset();
    env.wait_init();
    wash_setup();

    resting = limit_order(21, 300, 1'b1, 0);
    expect_order(resting, SUR_RSN_NONE, "sell at 100.00");
    env.wait_quiet();
    deliver(report(SUR_EV_ACK, resting, 100), taken);
    if (!taken)
      return;
    crossing = limit_order(22, 300, 1'b0, 100);
    expect_order(crossing, SUR_RSN_WASH_RETRY, "buy at 101.00 while the sell rests");
    expect_gates(1, "cancel of the resting sell");
    expect_order(resend(crossing), SUR_RSN_WASH_PENDING, "resent while the cancel is pending");
    env.wait_quiet();
    deliver(report(SUR_EV_CANCEL_ACK, resting, 0), taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    expect_order(resend(crossing), SUR_RSN_NONE, "resent after the cancel ack");
    expect_gates(0, "resubmission");
    read_entry(2, 300, slots);
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// R3: a cancel ack launched one slot ahead of a crossing order frees the slot for it
class sur_test_wash_r3 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields resting;
    sur_order_fields full[$];
    bit              taken;
    int              crossed;
    env.reset();
    env.wait_init();
    wash_setup();

    crossed = env.sb.reason_seen[SUR_RSN_WASH_CROSS];
    for (int gap = 0; gap < 12; gap++) begin
      resting = limit_order(11, 300 + gap, 1'b1, 0);
      expect_order(resting, SUR_RSN_NONE, "sell at 100.00");
      env.wait_quiet();
      deliver(report(SUR_EV_ACK, resting, 100), taken);
      if (!taken)
        return;
      env.send_event(report(SUR_EV_CANCEL_ACK, resting, 0));
      env.wait_cycles(gap);
      expect_order(limit_order(12, 300 + gap, 1'b0, 0), -1, $sformatf("buy %0d cycles after the cancel ack", gap));
      events_taken(taken);
      if (!taken)
        return;
    end

    // a full side with one order closing right ahead of a new sell
    full.delete();
    for (int i = 0; i < 16; i++) begin
      full.push_back(limit_order(21, 320, 1'b1, i));
      expect_order(full[i], SUR_RSN_NONE, "working sell");
    end
    env.wait_quiet();
    for (int gap = 0; gap < 4; gap++) begin
      deliver(report(SUR_EV_ACK, full[gap], 100), taken);
      if (!taken)
        return;
      env.send_event(report(SUR_EV_CANCEL_ACK, full[gap], 0));
      env.wait_cycles(gap);
      expect_order(limit_order(22, 320, 1'b1, 50 + gap), -1, "sell right after a cancel ack on a full side");
      events_taken(taken);
      if (!taken)
        return;
      env.wait_quiet();
    end
    env.wait_quiet();
    if (env.sb.reason_seen[SUR_RSN_WASH_CROSS] - crossed >= 12)
      error("no crossing order was forwarded after the cancel ack of the order it would have crossed");
    env.check_registers();
  endtask
endclass

// R5: a stale answer for a closed order leaves the slot of the order that took its place
class sur_test_wash_r5 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields resting;
    sur_order_fields next;
    bit [255:0]      stale;
    sur_cmd          slots[32];
    bit              taken;
    env.reset();
    env.wait_init();
    wash_setup();

    resting = limit_order(21, 300, 1'b1, 0);
    expect_order(resting, SUR_RSN_NONE, "sell at 100.00");
    env.wait_quiet();
    deliver(report(SUR_EV_ACK, resting, 100), taken);
    if (!taken)
      return;
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy that sends a gate cancel");
    expect_order(env.cancel_of(resting), SUR_RSN_NONE, "client cancel of the marked sell");
    expect_gates(1, "gate cancel");
    stale = report(SUR_EV_CANCEL_ACK, resting, 0);
    deliver(report(SUR_EV_CANCEL_ACK, resting, 0), taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    next = limit_order(21, 300, 1'b1, 20);
    expect_order(next, SUR_RSN_NONE, "sell that takes the freed slot");
    env.wait_quiet();
    // the answer to the other cancel names the closed order
    deliver(stale, taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy crossing the new sell");
    expect_gates(1, "gate cancel of the new sell");
    read_entry(2, 300, slots);
    env.wait_quiet();
    if (slot_of(slots, token(next)) < 16)
      error("the new sell lost its slot");
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// L4: a rejected gate cancel clears the mark, a rejected client cancel does not
class sur_test_wash_l4 extends sur_wash_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields resting;
    bit              taken;
    env.reset();
    env.wait_init();
    wash_setup();

    resting = limit_order(21, 300, 1'b1, 0);
    expect_order(resting, SUR_RSN_NONE, "sell at 100.00");
    env.wait_quiet();
    deliver(report(SUR_EV_ACK, resting, 100), taken);
    if (!taken)
      return;
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy that sends a gate cancel");
    expect_gates(1, "first gate cancel");
    deliver(report(SUR_EV_CANCEL_REJ, resting, 100, 1'b1), taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy after the gate cancel was rejected");
    expect_gates(1, "fresh gate cancel");
    expect_order(env.cancel_of(resting), SUR_RSN_NONE, "client cancel");
    env.wait_quiet();
    deliver(report(SUR_EV_CANCEL_REJ, resting, 100, 1'b0), taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_PENDING, "buy after the client cancel was rejected");
    expect_gates(0, "mark kept");
    deliver(report(SUR_EV_CANCEL_REJ, resting, 100, 1'b1), taken);
    if (!taken)
      return;
    env.wait_cycles(8);
    expect_order(limit_order(22, 300, 1'b0, 50), SUR_RSN_WASH_RETRY, "buy after the second gate cancel reject");
    expect_gates(1, "third gate cancel");
    env.check_exposures();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_test_wash(string name, sur_env env);
  case (name)
    "wash_side": begin
      sur_test_wash_side test = new(env);
      return test;
    end
    "wash_set_full": begin
      sur_test_wash_set_full test = new(env);
      return test;
    end
    "wash_policy": begin
      sur_test_wash_policy test = new(env);
      return test;
    end
    "wash_pending": begin
      sur_test_wash_pending test = new(env);
      return test;
    end
    "wash_s3": begin
      sur_test_wash_s3 test = new(env);
      return test;
    end
    "wash_s5": begin
      sur_test_wash_s5 test = new(env);
      return test;
    end
    "wash_table": begin
      sur_test_wash_table test = new(env);
      return test;
    end
    "wash_deadlock": begin
      sur_test_wash_deadlock test = new(env);
      return test;
    end
    "wash_throughput": begin
      sur_test_wash_throughput test = new(env);
      return test;
    end
    "wash_s1": begin
      sur_test_wash_s1 test = new(env);
      return test;
    end
    "wash_r3": begin
      sur_test_wash_r3 test = new(env);
      return test;
    end
    "wash_r5": begin
      sur_test_wash_r5 test = new(env);
      return test;
    end
    "wash_l4": begin
      sur_test_wash_l4 test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
