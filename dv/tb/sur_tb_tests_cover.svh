// Top-level tests of cases that the other tests leave out
`ifndef SUR_TB_TESTS_COVER_SVH
`define SUR_TB_TESTS_COVER_SVH

// A double-bit error in way 0 of an INDEX bucket, rewritten by the close of the order in that way,
// and a request that reads the bucket 1 to 12 slots after the close. Inside the forwarding
// window the request still reads the bad way and is rejected with ECC, and after it the request
// reads the rewritten way.
class sur_test_index_overtaken extends sur_test_close_reuse;
  localparam int PROBES = 3;
  localparam int WINDOW = 11;
  localparam int CANCEL_PROBE  = 0;
  localparam int REPLACE_PROBE = 1;
  localparam int NEW_PROBE     = 2;

  string     probe_name[PROBES] = '{"cancel", "replace", "new order"};
  int        seen_ecc[PROBES];
  int        seen_clean[PROBES];
  bit [63:0] next_id;

  function new(sur_env env);
    super.new(env);
    next_id = 64'h1D0C_0000_0000_0001;
    foreach (seen_ecc[p]) begin
      seen_ecc[p]   = 0;
      seen_clean[p] = 0;
    end
  endfunction

  function bit [67:0] key_of(bit [63:0] id);
    return env.model.index_key(SESSION, id);
  endfunction

  function bit bucket_empty(int sub, int set);
    return env.model.index_ways_of(sub, set) == 0;
  endfunction

  // The next unused ID whose key has the given set in sub-table 0 (-1: any empty one), with an
  // empty bucket in sub-table 1
  function bit [63:0] find_id(int set0);
    for (int tries = 0; tries < 100000; tries++) begin
      bit [63:0] id  = next_id;
      bit [67:0] key = key_of(id);
      next_id++;
      if (set0 >= 0 && env.model.index_set(key, 0) != set0)
        continue;
      if (set0 < 0 && !bucket_empty(0, env.model.index_set(key, 0)))
        continue;
      if (!bucket_empty(1, env.model.index_set(key, 1)))
        continue;
      return id;
    end
    error("no client order ID meets the index sets asked for");
    return next_id;
  endfunction

  // Flips two stored bits of way 0 of the bucket and tells the model
  task plant_double(bit [15:0] address);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_mem(SUR_TID_INDEX, address, 4, 5, ok, bits);
    if (!ok || bits == 0) begin
      error("no RAM path for the INDEX table");
      return;
    end
    env.model.inject(SUR_TID_INDEX, address, 2);
  endtask

  task close_out(sur_evt_order order);
    if (order != null)
      post(report(SUR_EV_UNSOL_CANCEL, order, 0));
  endtask

  task one_try(int probe, int distance);
    sur_evt_order    target;
    sur_evt_order    victim;
    sur_order_fields request;
    sur_order_fields target_fields;
    sur_order_fields victim_fields;
    sur_order_rec    rec;
    sur_reuse_try    attempt;
    bit [63:0]       target_id;
    int              set0;
    int              reason;
    int              seen;
    string           what;

    // the target in way 0 of sub-table 0, and a victim whose key also has that set
    target_id     = find_id(-1);
    set0          = env.model.index_set(key_of(target_id), 0);
    target_fields = next_buy(target_id);
    expect_order(target_fields, SUR_RSN_NONE, "order in way 0 of the bucket");
    if (probe != NEW_PROBE) begin
      victim_fields = next_buy(find_id(set0));
      expect_order(victim_fields, SUR_RSN_NONE, "order whose key shares the bucket");
    end
    verdicts();
    env.wait_quiet();
    target = tracked(target_fields, "target");
    if (target == null)
      return;
    rec = env.model.ord[target.handle()];
    if (rec.index_sub != 0 || rec.index_way != 0) begin
      error($sformatf("the target took sub-table %0d, way %0d, not way 0 of sub-table 0", rec.index_sub,
                      rec.index_way));
      return;
    end
    if (probe != NEW_PROBE) begin
      victim = tracked(victim_fields, "victim");
      if (victim == null)
        return;
    end

    case (probe)
      CANCEL_PROBE:  request = env.cancel_of(victim.fields);
      REPLACE_PROBE: begin
        do
          request = env.replace_of(victim.fields, 100, 10_010_000);
        while (env.model.index_set(env.model.index_key(request.session, request.clordid), 0) == set0);
      end
      default: request = next_buy(find_id(set0));
    endcase

    what   = $sformatf("%s %0d slots after the close of way 0", probe_name[probe], distance);
    reason = distance <= WINDOW ? SUR_RSN_ECC : SUR_RSN_NONE;
    plant_double(16'(set0));
    alarm_log.delete();
    attempt          = new();
    attempt.distance = distance;
    attempt.next     = request;
    attempt.what     = what;
    attempt.close_op = env.sb.evt_ops_accepted;
    attempt.evt_mark = evt_cycles.size();
    attempt.ord_mark = tlast_cycles.size();
    pair_up(report(SUR_EV_EXCH_REJECT, target, 0), request, distance + event_latency - 2, reason, what);
    verdicts();
    settle();
    if (evt_cycles.size() <= attempt.evt_mark || tlast_cycles.size() <= attempt.ord_mark) begin
      error($sformatf("%s: close beat or request not seen at the ports", what));
    end else begin
      seen = int'(tlast_cycles[attempt.ord_mark] + 2 - evt_cycles[attempt.evt_mark] - event_latency);
      if (seen != distance)
        error($sformatf("%s: the request launched %0d slots after the close", what, seen));
    end
    if (reason == SUR_RSN_ECC) begin
      expect_one({what, ": the alarm names the bucket"}, SUR_RSN_ECC_DOUBLE, {12'd0, SUR_TID_INDEX, 16'(set0)});
      seen_ecc[probe]++;
    end else begin
      expect_none({what, ": the way was rewritten"});
      seen_clean[probe]++;
    end
    if (env.model.fault_at(SUR_TID_INDEX, 16'(set0)) != 0)
      error($sformatf("%s: the model still holds the error after the close", what));

    // the lock the ECC reject set, read back and cleared; the orders closed
    read_lock();
    env.clear_lock(ACCOUNT);
    if (probe == REPLACE_PROBE && reason == SUR_RSN_NONE) begin
      sur_evt_order replacement = tracked(request, "replacement");
      if (replacement != null) begin
        post(replace_ack(victim, replacement, 100));
        close_out(replacement);
      end
    end else if (probe == NEW_PROBE && reason == SUR_RSN_NONE) begin
      close_out(tracked(request, "new order"));
    end
    if (!(probe == REPLACE_PROBE && reason == SUR_RSN_NONE))
      close_out(victim);
    launched();
    settle();
    expect_none({what, ": orders closed"});
  endtask

  task read_lock();
    sur_cmd cmd;
    env.wait_quiet();
    env.table_read(SUR_TID_LOCK, ACCOUNT, cmd);
  endtask

  task body();
    env.reset();
    env.wait_init();
    evt_setup(16);
    env.axil.max_delay = 0;
    fork
      watch_tlast();
    join_none
    calibrate();
    for (int probe = 0; probe < PROBES; probe++)
      for (int distance = 1; distance <= WINDOW + 1; distance++)
        one_try(probe, distance);
    foreach (seen_ecc[p]) begin
      $display("[%0d] %s: %0d rejected with ECC inside the window, %0d checked as usual after it", env.vif.cycle,
               probe_name[p], seen_ecc[p], seen_clean[p]);
      if (seen_ecc[p] != WINDOW || seen_clean[p] != 1)
        error($sformatf("%s: not every distance was tried", probe_name[p]));
    end
    read_books();
    env.check_registers();
  endtask
endclass

// Every wash outcome under every policy value and on both sides: the 17th price on a full side,
// WASH_PENDING after the group's policy changed under a marked slot, and WASH_SET_FULL with the
// key orders of top_wash_set_full on groups of every policy
class sur_test_cover_wash extends sur_test_wash_set_full;
  function new(sur_env env);
    super.new(env);
  endfunction

  // groups 1 to 4 of wash_setup hold the four policy values
  task side_full();
    for (int g = 1; g <= 4; g++) begin
      int account = 10 * g + 1;
      for (int i = 0; i < 16; i++)
        expect_order(limit_order(account, 300 + 2 * g, 1'b0, -i), SUR_RSN_NONE, "working buy");
      expect_order(limit_order(account, 300 + 2 * g, 1'b0, -20), SUR_RSN_WASH_SIDE_FULL,
                   $sformatf("17th buy price, group %0d", g));
      for (int i = 0; i < 16; i++)
        expect_order(limit_order(account, 301 + 2 * g, 1'b1, i), SUR_RSN_NONE, "working sell");
      expect_order(limit_order(account, 301 + 2 * g, 1'b1, 20), SUR_RSN_WASH_SIDE_FULL,
                   $sformatf("17th sell price, group %0d", g));
    end
    expect_gates(0, "full sides");
  endtask

  // A slot marked under CANCEL_OLD stays marked when the policy changes, so a crossing order gets
  // WASH_PENDING under each value
  task pending();
    int policies[4] = '{SUR_POLICY_REJECT_NEW, 3, SUR_POLICY_BOTH, SUR_POLICY_CANCEL_OLD};
    expect_order(limit_order(21, 320, 1'b0, 0), SUR_RSN_NONE, "resting buy");
    expect_order(limit_order(22, 320, 1'b1, 0), SUR_RSN_WASH_RETRY, "crossing sell marks it");
    expect_gates(1, "the marking sell");
    foreach (policies[i]) begin
      env.put_group(2, policies[i]);
      env.wait_quiet();
      expect_order(limit_order(22, 320, 1'b1, -1 - i), SUR_RSN_WASH_PENDING,
                   $sformatf("crossing sell under policy value %0d", policies[i]));
    end
    expect_gates(0, "crossing orders of a marked slot");
  endtask

  // The keys of top_wash_set_full, each on an account of its own. The keys that find both
  // sets full take the four policy values in turn, the first four as buys and the others as sells.
  // Several keys share a group, so the policy is written just ahead of each such order, once the
  // orders before it have their verdicts.
  task set_full();
    int            sets0[SETS0];
    int            sets1[SETS1];
    bit [25:0]     pair_keys[SETS0 * SETS1][$];
    bit [25:0]     order_keys[$];
    int            taken0[SETS0];
    int            taken1[SETS1];
    int            reasons[$];
    int            full_count;
    bit            have_symbol[int];
    string         policies[4] = '{"reject_new", "cancel_old", "both", "value_3"};
    string         sides[2] = '{"buy", "sell"};

    if (!choose_sets(6, env.cfg.groups, sets0, sets1, pair_keys))
      return;
    for (int i = 0; i < PAIR_KEYS; i++)
      foreach (pair_keys[p])
        order_keys.push_back(pair_keys[p][i]);
    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < (sub ? SETS1 : SETS0); set++)
        if (env.model.wash_ways_of(sub, sub ? sets1[set] : sets0[set]) != 0)
          error($sformatf("wash set 0x%03h of sub-table %0d is taken before the keys are sent",
                          sub ? sets1[set] : sets0[set], sub));

    full_count = 0;
    foreach (order_keys[i]) begin
      int a = i % (SETS0 * SETS1) / SETS1;
      int b = i % SETS1;
      if (taken0[a] == 8 && taken1[b] == 8) begin
        reasons.push_back(SUR_RSN_WASH_SET_FULL);
        full_count++;
      end else begin
        reasons.push_back(SUR_RSN_NONE);
        if (taken1[b] < taken0[a])
          taken1[b]++;
        else
          taken0[a]++;
      end
    end

    env.axil.max_delay = 0;
    full_count = 0;
    foreach (order_keys[i]) begin
      sur_account_info info = new();
      int              group = order_keys[i][25:14];
      int              symbol = order_keys[i][13:0];
      if (group <= 5)
        error($sformatf("key 0x%07h names group %0d of the other cases", order_keys[i], group));
      info.id    = 2000 + i;
      info.group = group;
      info.limit = 1;
      info.valid = 1'b1;
      info.kill  = 1'b0;
      env.put_account(info);
      if (!have_symbol.exists(symbol)) begin
        env.simple_symbol(symbol, 0, 0, 100_000_000, 1000);
        have_symbol[symbol] = 1'b1;
      end
    end
    env.axil.max_delay = 3;
    env.wait_quiet();

    full_count = 0;
    foreach (order_keys[i]) begin
      bit sell = 1'b0;
      if (reasons[i] == SUR_RSN_WASH_SET_FULL) begin
        sell = full_count >= 4;
        env.wait_quiet();
        env.put_group(order_keys[i][25:14], full_count % 4);
        env.wait_quiet();
        full_count++;
      end
      expect_order(env.order(i % 16, 2000 + i, order_keys[i][13:0], sell, 100, 100_000_000), reasons[i],
                   $sformatf("key 0x%07h", order_keys[i]));
    end
    if (full_count != 8)
      error($sformatf("%0d keys find both sets full, expected 8", full_count));
    expect_gates(0, "keys that find both sets full");

    // both sides under every policy value, counted by this run alone
    foreach (policies[p])
      if (env.sb.cov.hits[{"cg_wash.x_policy_outcome.", policies[p], ".set_full"}] == 0)
        error($sformatf("no WASH_SET_FULL verdict under %s", policies[p]));
    foreach (sides[s])
      if (env.sb.cov.hits[{"cg_wash.x_outcome_side.set_full.", sides[s]}] == 0)
        error($sformatf("no WASH_SET_FULL verdict of a %s", sides[s]));
  endtask

  task body();
    env.reset();
    env.wait_init();
    wash_setup();
    side_full();
    pending();
    set_full();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Orders and fills on accounts whose EXPOSURE words all lie in one bank, in every slot: each
// operation reads and writes that bank, so its write buffer fills to the mark and the table asks
// for a stall. Then the same with cancels and fills on one bank of ORDER, and with buys and
// closing fills on one bank of the wash payload. No memory error is planted and no WASH write
// made, so every stall seen is a write-buffer stall.
class sur_test_cover_stall extends sur_evt_test;
  localparam int ACCOUNTS = 64;
  localparam int SYMBOLS  = 32;
  localparam int ROUNDS   = 2;

  int           accounts[$];
  sur_evt_order resting[$];
  int           leaves[$];

  function new(sur_env env);
    super.new(env);
  endfunction

  // the bank of a banked table's word: the XOR of the 2-bit slices of its address
  function int bank_of(int address);
    int bank = 0;
    for (int slice = 0; slice < 8; slice++)
      bank ^= (address >> (2 * slice)) & 3;
    return bank;
  endfunction

  function sur_order_fields next_order(int index);
    return buy(accounts[index % ACCOUNTS], 400 + index % SYMBOLS, 100, 10_000_000 - 10_000 * (index / SYMBOLS));
  endfunction

  // stall cycles of each unit so far, as the cover point counted them
  function void stall_marks(output int marks[6]);
    foreach (marks[unit])
      marks[unit] = env.sb.cov.hits[{"cg_stall.cp_unit.", env.sb.cov.unit_bin(unit)}];
  endfunction

  function void stalls_since(int marks[6], string label, output int stalls[6]);
    stall_marks(stalls);
    foreach (stalls[unit]) begin
      stalls[unit] -= marks[unit];
      $display("[%0d] %s: cycles with the stall of %s raised: %0d", env.vif.cycle, label,
               env.sb.cov.unit_bin(unit), stalls[unit]);
    end
  endfunction

  function sur_evt_order live_order(sur_order_fields fields);
    bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
    if (!env.model.index_map.exists(key))
      return null;
    live_order        = new();
    live_order.fields = fields;
    live_order.token  = env.model.token_of(env.model.index_map[key]);
  endfunction

  // Wash entries whose payload words ({set, way}) lie in one bank of sub-table 0, two resting
  // buys in each. Then per entry a new buy, which reads and writes the payload, and a fill that
  // closes one resting buy, which does the same, so the bank is read in every cycle.
  task wash_payload();
    localparam int ENTRIES = 24;
    sur_evt_order    first[$];
    sur_evt_order    order;
    int              symbols[$];
    int              marks[6];
    int              stalls[6];
    bit              taken[2][int];
    env.axil.max_delay = 0;
    for (int symbol = 0; symbol < 400 && symbols.size() < ENTRIES; symbol++) begin
      bit [25:0] key = env.model.wash_key(3, symbol);
      int        set0 = env.model.wash_set(key, 0);
      int        set1 = env.model.wash_set(key, 1);
      if (env.model.wash_ways_of(0, set0) == 0 && env.model.wash_ways_of(1, set1) == 0 && !taken[0].exists(set0) &&
          !taken[1].exists(set1) && bank_of(set0 * 8) == 0) begin
        env.simple_symbol(symbol, 0, 0, 10_000_000, 1000);
        symbols.push_back(symbol);
        taken[0][set0] = 1'b1;
        taken[1][set1] = 1'b1;
      end
    end
    if (symbols.size() < ENTRIES)
      error($sformatf("only %0d wash entries fit in bank 0 of sub-table 0 at %0d sets, expected %0d", symbols.size(),
                      env.cfg.wash_sets, ENTRIES));
    env.wait_quiet();
    foreach (symbols[i]) begin
      place(buy(accounts[i % ACCOUNTS], symbols[i]), SUR_RSN_NONE, "first resting buy of an entry", order);
      first.push_back(order);
      expect_order(buy(accounts[(i + 1) % ACCOUNTS], symbols[i]), SUR_RSN_NONE, "second resting buy of an entry");
    end
    env.wait_quiet();
    foreach (symbols[i]) begin
      sur_wash_entry entry = env.model.wash[env.model.wash_key(3, symbols[i])];
      if (entry.sub != 0 || bank_of(entry.set * 8 + entry.way) != 0)
        error($sformatf("the entry of symbol %0d took sub-table %0d, set 0x%03h, way %0d, outside bank 0 of sub-table 0",
                        symbols[i], entry.sub, entry.set, entry.way));
    end

    stall_marks(marks);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    foreach (symbols[i]) begin
      expect_order(buy(accounts[(i + 2) % ACCOUNTS], symbols[i]), SUR_RSN_NONE, "buy on an aligned wash entry");
      post(fill(first[i], 100, 0));
    end
    settle();
    expect_none("fills that close a resting buy of each entry");
    stalls_since(marks, "buys and closing fills on one payload bank", stalls);
    if (stalls[4] == 0)
      error("the payload bank took a read in every cycle, but sur_wsh never asked for a stall");
    env.report_throughput("buys on one payload bank");
  endtask

  task body();
    sur_order_fields streamed[$];
    sur_evt_order    aligned[$];
    int              aligned_leaves[$];
    int              marks[6];
    int              stalls[6];
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    for (int account = 100; accounts.size() < ACCOUNTS; account++)
      if (bank_of(account) == 0) begin
        env.simple_account(account, 3, 1);
        accounts.push_back(account);
      end
    for (int symbol = 0; symbol < SYMBOLS; symbol++)
      env.simple_symbol(400 + symbol, 0, 0, 10_000_000, 1000);
    env.wait_quiet();
    start_log();

    // one resting order per account
    for (int i = 0; i < ACCOUNTS; i++) begin
      sur_evt_order order;
      place(next_order(i), SUR_RSN_NONE, "resting order", order);
      resting.push_back(order);
      leaves.push_back(100);
    end

    // new orders back to back and a fill of a resting order in every free slot
    stall_marks(marks);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    for (int i = 0; i < ROUNDS * ACCOUNTS; i++) begin
      streamed.push_back(next_order(ACCOUNTS + i));
      expect_order(streamed[$], SUR_RSN_NONE, "order in the aligned EXPOSURE bank");
      leaves[i % ACCOUNTS]--;
      post(fill(resting[i % ACCOUNTS], 1, leaves[i % ACCOUNTS]));
    end
    settle();
    expect_none("fills of the resting orders");
    stalls_since(marks, "orders and fills on one EXPOSURE bank", stalls);
    if (stalls[3] == 0)
      error("the EXPOSURE bank took an operation in every cycle, but sur_exp never asked for a stall");
    env.report_throughput("orders on one EXPOSURE bank");

    // Cancels back to back and fills in the free slots, all on orders whose ORDER words share one
    // bank. The cancels read the record in the even cycles and the fills in the odd ones, so the
    // fills' record writes find the bank busy and wait in the buffer.
    foreach (resting[i])
      if (bank_of(resting[i].handle()) == 0) begin
        aligned.push_back(resting[i]);
        aligned_leaves.push_back(leaves[i]);
      end
    foreach (streamed[i]) begin
      sur_evt_order order = live_order(streamed[i]);
      if (order != null && bank_of(order.handle()) == 0) begin
        aligned.push_back(order);
        aligned_leaves.push_back(100);
      end
    end
    $display("[%0d] %0d live orders with their ORDER word in bank 0", env.vif.cycle, aligned.size());
    stall_marks(marks);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    foreach (aligned[i]) begin
      expect_order(env.cancel_of(aligned[i].fields), SUR_RSN_NONE, "cancel in the aligned ORDER bank");
      post(fill(aligned[i], 1, aligned_leaves[i] - 1));
    end
    settle();
    expect_none("fills of the cancelled orders");
    stalls_since(marks, "cancels and fills on one ORDER bank", stalls);
    if (stalls[2] == 0)
      error("the ORDER bank took a read in every cycle, but sur_wot never asked for a stall");
    env.report_throughput("cancels on one ORDER bank");

    wash_payload();

    read_books();
    env.check_registers();
  endtask
endclass

// A double-bit error in a word of every table, found by one scrub pass with no traffic. The free list
// needs stored entries for its walk, so orders filled in full put their handles there first.
class sur_test_cover_ecc extends sur_scrub_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] passes;
    bit        reached;
    bit        ok;
    int        bits;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.simple_account(12, 3, 5);
    env.simple_symbol(21, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    // handle 0 has token 0, which the exchange agent cannot tell from none, so it stays working
    expect_order(env.order(1, 12, 21, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "order on handle 0");
    env.wait_quiet();
    for (int i = 0; i < 8; i++) begin
      sur_order_fields filled = env.order(2, 12, 21, 1'b0, 50, 100_000_000);
      bit [31:0]       token;
      expect_order(filled, SUR_RSN_NONE, "order to be filled");
      env.exch.wait_token(2, filled.clordid, token);
      if (token == '0)
        error("no token for an order to be filled");
      else
        env.exch.fill(token, 50, 100_000_000);
    end
    env.wait_quiet();

    plant(SUR_TID_ACCOUNT, 16'd7, 1'b1);
    plant(SUR_TID_LIMIT, 16'd9, 1'b1);
    plant(SUR_TID_GROUP, 16'd11, 1'b1);
    plant(SUR_TID_SYMBOL, 16'd13, 1'b1);
    plant(SUR_TID_LOCK, 16'd1, 1'b1);
    plant(SUR_TID_EXPOSURE, 16'd15, 1'b1);
    plant(SUR_TID_POSITION, 16'h8005, 1'b1);
    plant(SUR_TID_ORDER, 16'd17, 1'b1);
    plant(SUR_TID_INDEX, 16'h8004, 1'b1);
    plant(SUR_TID_WASH, 16'h0006, 1'b1);
    plant(SUR_TID_BUCKET, 16'd19, 1'b1);
    plant(SUR_TID_EXECID, 16'd21, 1'b1);
    plant(SUR_TID_WASH_LOC, 16'd23, 1'b1);
    env.mem_bits(SUR_TID_FREE, bits);
    if (bits > 0)
      plant(SUR_TID_FREE, 16'd2, 1'b1);
    else
      error("no RAM path for the free list, so its scrub is not checked");

    // The walks have not moved since the reset, so one pass reads every word.
    env.set_scrub(1'b1);
    env.wait_scrub_passes(1, 150_000, reached);
    env.set_scrub(1'b0);
    if (!reached)
      error("the scrub did not end a pass");
    settle_scrub(reached ? 1 : 0);
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats that the model does not expect", env.sb.unmatched_memory_beats()));
    for (int t = SUR_TID_ACCOUNT; t <= SUR_TID_WASH_LOC; t++)
      if (env.sb.cov.hits[{"cg_report.x_finding_table.double.", env.sb.cov.table_bin(t)}] == 0)
        error($sformatf("no double-bit finding reported for table %0d", t));
    check_counters();
    env.check_registers();
  endtask
endclass

// The open sell limit of an account lowered below its open sell exposure while its sells stream
// in back to back (meeting case 11 on the sell side)
class sur_test_cover_limits extends sur_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_limit_info limit;
    int            orders;
    orders = 200;
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    limit = new();
    env.simple_account(1, 1, 1, limit);
    for (int s = 0; s < 16; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    fork
      for (int i = 0; i < orders; i++) begin
        while (env.drv.queued > 8)
          @(posedge env.vif.clk);
        env.send(env.order(i % 16, 1, 100 + i % 16, 1'b1, 100, 100_000_000));
      end
      begin
        // each sell reserves 1e10, so 60 sells hold 6e11
        while (env.sb.packets_seen < 60)
          @(posedge env.vif.clk);
        limit.max_sell = 64'd100_000_000_000;
        env.put_limit(limit);
        $display("[%0d] open sell limit lowered to 1e11 with %0d orders seen", env.vif.cycle, env.sb.packets_seen);
      end
    join
    env.wait_quiet();
    if (env.sb.reason_seen[SUR_RSN_OPEN_SELL] == 0)
      error("the lowered open sell limit rejected no order");
    if (env.sb.cov.hits["cg_case.cp_case.sell_limit_below_exposure"] == 0)
      error("the LIMIT write did not meet an open sell above the new limit with orders in flight");
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Single-bit errors in the record and in the reference word of SYMBOL, met by orders back to back
// and by table reads between them, first with one part of each word bad and then with both. A
// word with both parts bad is one word with corrected lanes, so it counts one finding. The stall
// cycles of the report queue of sur_arith are printed for both streams.
class sur_test_cover_arith extends sur_scrub_test;
  localparam int ACCOUNTS = 64;
  localparam int SYMBOLS  = 8;
  localparam int ORDERS   = 512;

  function new(sur_env env);
    super.new(env);
  endfunction

  task plant_symbol(int symbol, bit record, bit reference);
    bit ok;
    int bits;
    if (record) begin
      env.inject_mem(SUR_TID_SYMBOL, 16'(symbol), 1 + symbol % 7, -1, ok, bits);
      if (!ok || bits == 0)
        error("no RAM path for the SYMBOL record");
    end
    if (reference) begin
      env.inject_reference(16'(symbol), 2 + symbol % 9, -1, ok, bits);
      if (!ok || bits == 0)
        error("no RAM path for the SYMBOL reference word");
    end
    env.model.inject(SUR_TID_SYMBOL, 16'(symbol), 1);
  endtask

  // orders on the symbols from first, each account on a new symbol every round, and table reads
  // of those symbols in the slots between orders
  task stream(int first, string label, output int stalls);
    bit [31:0] counted;
    string arith_bin = {"cg_stall.cp_unit.", env.sb.cov.unit_bin(1)};
    int    singles   = env.model.ecc_singles;
    bit    streaming = 1'b1;
    stalls = env.sb.cov.hits[arith_bin];
    env.mon.offered = 0;
    env.mon.stalled = 0;
    fork
      begin
        for (int i = 0; i < ORDERS; i++)
          env.send(env.order(i % 16, i % ACCOUNTS, first + (i / ACCOUNTS) % SYMBOLS, 1'b0, 100, 100_000_000));
        env.wait_quiet();
        streaming = 1'b0;
      end
      for (int k = 0; streaming; k++) begin
        sur_cmd cmd;
        env.table_read(SUR_TID_SYMBOL, 16'(first + k % SYMBOLS), cmd);
      end
    join
    env.wait_quiet();
    env.report_throughput(label);
    stalls = env.sb.cov.hits[arith_bin] - stalls;
    env.axil.read_ok(SUR_REG_ECC_SINGLES, counted);
    $display("[%0d] %s: %0d findings expected by the model, ECC_SINGLES %0d against the model's %0d, %0d cycles with the stall of sur_arith",
             env.vif.cycle, label, env.model.ecc_singles - singles, counted, env.model.ecc_singles, stalls);
  endtask

  // Notices of a burst may be dropped, and each must then be counted in NOTICE_DROPS
  task count_drops();
    bit [31:0] drops;
    int        missing = 0;
    env.wait_cycles(500);
    env.sb.drain();
    env.axil.read_ok(SUR_REG_NOTICE_DROPS, drops);
    for (int i = env.sb.notices_exp.size() - 1; i >= 0; i--)
      if (env.sb.notices_exp[i].beat[SUR_R_REASON +: 8] == SUR_RSN_ECC_SINGLE) begin
        missing++;
        env.sb.notices_exp.delete(i);
      end
    $display("[%0d] %0d notices missing, NOTICE_DROPS %0d", env.vif.cycle, missing, drops);
    if (drops != missing)
      error($sformatf("NOTICE_DROPS reads %0d, but %0d notices never came", drops, missing));
    if (drops != 0) begin
      env.model.irq_status[SUR_IRQ_NOTICE_DROP] = 1'b1;
      env.write_reg(SUR_REG_NOTICE_DROPS, 0);
    end
    check_counters();
  endtask

  task body();
    int stalls;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.axil.max_delay = 0;
    for (int a = 0; a < ACCOUNTS; a++) begin
      env.put_group(a, SUR_POLICY_REJECT_NEW);
      env.simple_account(a, a, 1);
    end
    for (int s = 0; s < 2 * SYMBOLS; s++)
      env.simple_symbol(200 + s, 0, 0, 100_000_000, 1000);
    env.axil.max_delay = 3;
    env.wait_quiet();
    env.check_registers();

    // the record of symbols 200, 202, ... and the reference word of 201, 203, ...
    for (int s = 0; s < SYMBOLS; s++)
      plant_symbol(200 + s, s % 2 == 0, s % 2 == 1);
    stream(200, "one part of each word bad", stalls);
    count_drops();

    // Both parts of symbols 208 to 215. Only here the queue was seen at its mark, and only because
    // each read of such a word was reported twice.
    for (int s = SYMBOLS; s < 2 * SYMBOLS; s++)
      plant_symbol(200 + s, 1'b1, 1'b1);
    stream(200 + SYMBOLS, "both parts of each word bad", stalls);
    if (stalls == 0)
      $display("[%0d] sur_arith did not ask for a stall", env.vif.cycle);
    count_drops();

    env.check_registers();
    env.check_exposures();
  endtask
endclass

// Write buffers of POSITION, INDEX, the pending word, EXECID and BUCKET driven to their mark, one
// table at a time. Each phase reads one bank of its table in every cycle and writes distinct
// words of that bank, while the other tables of the unit see one word or a spread of banks, so
// only the aimed table's buffer fills. tb_top counts the stall request of each table.
class sur_test_cover_wbuf extends sur_test_cover_stall;
  localparam int STREAM   = 32;
  localparam int POS_ACCT = 20;
  localparam int IDX_ACCT = 21;
  localparam int XID_ACCT = 22;
  localparam int PND_ACCT = 23;

  int           symbols[$];
  string        names[$];
  int           stall_marks_of[string];

  function new(sur_env env);
    super.new(env);
    names = '{"EXPOSURE", "POSITION", "INDEX", "ORDER", "PENDING", "EXECID", "WASH_LOC", "BUCKET"};
  endfunction

  function void mark_tables();
    foreach (names[i])
      stall_marks_of[names[i]] = env.table_stalls(names[i]);
  endfunction

  // stall cycles of every table since mark_tables(), and an error unless the aimed one stalled
  function void tables_since(string label, string aimed);
    string line = "";
    foreach (names[i])
      line = {line, $sformatf(" %s %0d", names[i], env.table_stalls(names[i]) - stall_marks_of[names[i]])};
    $display("[%0d] %s: stall cycles by table:%s", env.vif.cycle, label, line);
    if (env.table_stalls(aimed) == stall_marks_of[aimed])
      error($sformatf("%s: the %s write buffer never reached its mark", label, aimed));
  endfunction

  function bit aligned_key(bit [67:0] key, bit taken[2][int]);
    for (int sub = 0; sub < 2; sub++) begin
      int set = env.model.index_set(key, sub);
      if (bank_of(set) != 0 || taken[sub].exists(set))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function void take_key(bit [67:0] key, ref bit taken[2][int]);
    for (int sub = 0; sub < 2; sub++)
      taken[sub][env.model.index_set(key, sub)] = 1'b1;
  endfunction

  // POSITION: one account, so that its EXPOSURE word takes one buffer entry, on symbols whose two
  // position sets lie in bank 0. Resting buys are filled in the free slots while new buys stream.
  task position_phase();
    sur_evt_order resting[$];
    int           left[$];
    bit           taken[2][int];
    int           pairs = 2 * STREAM;
    for (int symbol = 0; symbol < env.cfg.symbols && symbols.size() < pairs; symbol++) begin
      bit [27:0] key  = env.model.pos_key(POS_ACCT, symbol);
      int        set0 = env.model.pos_set(key, 0);
      int        set1 = env.model.pos_set(key, 1);
      if (bank_of(set0) == 0 && bank_of(set1) == 0 && !taken[0].exists(set0) && !taken[1].exists(set1)) begin
        taken[0][set0] = 1'b1;
        taken[1][set1] = 1'b1;
        symbols.push_back(symbol);
      end
    end
    if (symbols.size() < pairs)
      error($sformatf("only %0d symbols have both position sets in bank 0, expected %0d", symbols.size(), pairs));
    env.axil.max_delay = 0;
    foreach (symbols[i])
      env.simple_symbol(symbols[i], 0, 0, 10_000_000, 1000);
    env.axil.max_delay = 3;
    env.wait_quiet();

    for (int i = 0; i < symbols.size() / 2; i++) begin
      sur_evt_order order;
      place(buy(POS_ACCT, symbols[i], 1000), SUR_RSN_NONE, "resting buy on an aligned position", order);
      resting.push_back(order);
      left.push_back(1000);
    end
    mark_tables();
    for (int i = symbols.size() / 2; i < symbols.size(); i++) begin
      int r = i % resting.size();
      expect_order(buy(POS_ACCT, symbols[i]), SUR_RSN_NONE, "buy on an aligned position");
      left[r]--;
      post(fill(resting[r], 1, left[r]));
    end
    settle();
    expect_none("fills of the aligned positions");
    tables_since("buys and fills on one POSITION bank", "POSITION");
  endtask

  // INDEX: resting orders whose keys have both index sets in bank 0, then replaces back to back
  // whose new keys do too. Each replace reads key A and key B in consecutive cycles, so bank 0 of
  // every way is read in every cycle and the inserts of the new keys wait in the buffers.
  task index_phase();
    sur_evt_order resting[$];
    bit           taken[2][int];
    for (int i = 0; i < STREAM; i++) begin
      sur_order_fields fields;
      sur_evt_order    order;
      do
        fields = buy(IDX_ACCT, symbols[i % symbols.size()]);
      while (!aligned_key(env.model.index_key(fields.session, fields.clordid), taken));
      take_key(env.model.index_key(fields.session, fields.clordid), taken);
      place(fields, SUR_RSN_NONE, "resting buy with an aligned index key", order);
      resting.push_back(order);
    end
    mark_tables();
    foreach (resting[i]) begin
      sur_order_fields fields = env.replace_of(resting[i].fields, 100, 9_990_000);
      while (!aligned_key(env.model.index_key(fields.session, fields.clordid), taken))
        fields.clordid = env.sessions[fields.session].fresh_id();
      take_key(env.model.index_key(fields.session, fields.clordid), taken);
      expect_order(fields, SUR_RSN_NONE, "replace with an aligned index key");
    end
    env.wait_quiet();
    tables_since("replaces on one INDEX bank", "INDEX");
  endtask

  // The pending word: cancels of distinct orders whose handles lie in bank 0, and in the free
  // slots partial fills of one more such order. The fills read that handle's pending word and
  // write only its record, which takes one buffer entry.
  task pending_phase();
    sur_order_fields placed[$];
    sur_evt_order    targets[$];
    sur_evt_order    filled;
    int              left;
    for (int i = 0; i < 8 * STREAM; i++) begin
      placed.push_back(buy(PND_ACCT, symbols[i % symbols.size()], 1000));
      expect_order(placed[$], SUR_RSN_NONE, "order for the pending phase");
    end
    env.wait_quiet();
    foreach (placed[i]) begin
      sur_evt_order order = live_order(placed[i]);
      if (order != null && bank_of(order.handle()) == 0) begin
        if (filled == null)
          filled = order;
        else if (targets.size() < STREAM)
          targets.push_back(order);
      end
    end
    if (filled == null || targets.size() < STREAM) begin
      error($sformatf("only %0d orders with their handle in bank 0", targets.size() + (filled != null)));
      return;
    end
    left = 1000;
    mark_tables();
    foreach (targets[i]) begin
      expect_order(env.cancel_of(targets[i].fields), SUR_RSN_NONE, "cancel of a bank-0 handle");
      left--;
      post(fill(filled, 1, left));
    end
    settle();
    expect_none("fills of one bank-0 handle");
    tables_since("cancels on one pending-word bank", "PENDING");
  endtask

  // EXECID: partial fills of one order back to back, with execution IDs whose sets lie in bank 0
  task execid_phase();
    sur_evt_order order;
    bit           taken[int];
    bit [31:0]    exec_id = 32'h0200_0000;
    int           left = 1000;
    place(buy(XID_ACCT, symbols[0], 1000), SUR_RSN_NONE, "order for the EXECID phase", order);
    mark_tables();
    for (int i = 0; i < 2 * STREAM; i++) begin
      int set;
      do begin
        exec_id++;
        set = sur_fold(exec_id, 32, 11);
      end while (bank_of(set) != 0 || taken.exists(set));
      taken[set] = 1'b1;
      next_exec = exec_id;
      left--;
      post(fill(order, 1, left));
    end
    settle();
    expect_none("fills with aligned execution IDs");
    tables_since("fills on one EXECID bank", "EXECID");
  endtask

  // BUCKET: orders back to back on accounts of bank 0, which read BUCKET at P5 and write it at P11
  // in the same cycle, while BUCKET clears of other accounts of that bank take the cycles between
  task bucket_phase();
    int clear_accounts[$];
    int stream_accounts[$];
    bit streaming;
    for (int account = 64; account < env.cfg.accounts && clear_accounts.size() < STREAM; account++)
      if (bank_of(account) == 0) begin
        if (stream_accounts.size() < STREAM)
          stream_accounts.push_back(account);
        else
          clear_accounts.push_back(account);
      end
    if (clear_accounts.size() < STREAM)
      error($sformatf("only %0d accounts of bank 0 for the BUCKET phase", stream_accounts.size() + clear_accounts.size()));
    env.axil.max_delay = 0;
    foreach (stream_accounts[i]) begin
      env.put_group(16 + i, SUR_POLICY_REJECT_NEW);
      env.simple_account(stream_accounts[i], 16 + i, 1);
    end
    env.axil.max_delay = 3;
    env.wait_quiet();
    mark_tables();
    streaming = 1'b1;
    fork
      begin
        for (int i = 0; i < 8 * STREAM; i++)
          expect_order(buy(stream_accounts[i % stream_accounts.size()], symbols[(i / stream_accounts.size()) %
                                                                                 symbols.size()]), -1,
                       "order on a bank-0 BUCKET word");
        env.wait_quiet();
        streaming = 1'b0;
      end
      begin
        int next = 0;
        while (streaming) begin
          env.table_write(SUR_TID_BUCKET, 16'(clear_accounts[next]), '0, 0);
          next = (next + 1) % clear_accounts.size();
        end
      end
    join
    env.wait_quiet();
    tables_since("orders and BUCKET clears on one bank", "BUCKET");
  endtask

  task body();
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.simple_account(POS_ACCT, 3, 1);
    env.simple_account(IDX_ACCT, 3, 1);
    env.simple_account(XID_ACCT, 3, 1);
    env.simple_account(PND_ACCT, 3, 1);
    env.axil.max_delay = 3;
    env.wait_quiet();
    start_log();

    position_phase();
    index_phase();
    pending_phase();
    execid_phase();
    bucket_phase();

    read_books();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_cover_test(string name, sur_env env);
  case (name)
    "index_overtaken": begin
      sur_test_index_overtaken test = new(env);
      return test;
    end
    "cover_wash": begin
      sur_test_cover_wash test = new(env);
      return test;
    end
    "cover_stall": begin
      sur_test_cover_stall test = new(env);
      return test;
    end
    "cover_ecc": begin
      sur_test_cover_ecc test = new(env);
      return test;
    end
    "cover_limits": begin
      sur_test_cover_limits test = new(env);
      return test;
    end
    "cover_arith": begin
      sur_test_cover_arith test = new(env);
      return test;
    end
    "cover_wbuf": begin
      sur_test_cover_wbuf test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
