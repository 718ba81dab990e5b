// Scrub, exact ECC counting and reset with the scrub running

// One word with an injected error
class sur_scrub_word;
  bit [3:0]  table_id;
  bit [15:0] address;
  bit        double_error;
  bit        injected;
endclass

virtual class sur_scrub_test extends sur_test;
  sur_scrub_word words[$];

  function new(sur_env env);
    super.new(env);
  endfunction

  // Flips one bit (or two) of a stored word and tells the model
  task flip(bit [3:0] table_id, bit [15:0] address, int bit_a, int bit_b, output bit ok);
    int bits;
    env.inject_mem(table_id, address, bit_a, bit_b, ok, bits);
    if (ok)
      env.model.inject(table_id, address, bit_b < 0 ? 1 : 2);
  endtask

  // An error that only the scrub will find: its beat is expected without a stamp
  task plant(bit [3:0] table_id, bit [15:0] address, bit double_error);
    sur_scrub_word word = new();
    bit            ok;
    word.table_id     = table_id;
    word.address      = address;
    word.double_error = double_error;
    flip(table_id, address, 3, double_error ? 4 : -1, ok);
    word.injected = ok;
    if (!ok) begin
      error($sformatf("no RAM path for table %0d, so the scrub of that table is not checked", table_id));
      return;
    end
    if (!double_error)
      env.sb.expect_memory_beat(env.model.memory_beat(1'b0, table_id, address, '0));
    words.push_back(word);
  endtask

  // After the scrub stopped: every single was found once and written back, and every double
  // found at least passes times
  task settle_scrub(int passes);
    env.wait_cycles(400);
    // the word reported first goes first, so that the model captures it in ERR_INFO
    if (env.sb.memory_beat_seen)
      $display("[%0d] first memory-error report: %s of table %0d at 0x%04h", env.vif.cycle,
               sur_reason_name(env.sb.first_memory_beat[SUR_R_REASON +: 8]),
               env.sb.first_memory_beat[SUR_R_DETAIL + 16 +: 4], env.sb.first_memory_beat[SUR_R_DETAIL +: 16]);
    if (env.sb.memory_beat_seen)
      foreach (words[i])
        if (env.sb.first_memory_beat[SUR_R_DETAIL +: 32] == {12'd0, words[i].table_id, words[i].address}) begin
          sur_scrub_word first = words[i];
          words.delete(i);
          words.push_front(first);
          break;
        end
    foreach (words[i]) begin
      if (!words[i].injected)
        continue;
      if (words[i].double_error) begin
        int found = env.sb.take_memory_beats(env.model.memory_beat(1'b1, words[i].table_id, words[i].address, '0));
        $display("[%0d] double-bit word of table %0d at 0x%04h found %0d times", env.vif.cycle, words[i].table_id,
                 words[i].address, found);
        if (found < passes)
          error($sformatf("double-bit word of table %0d at 0x%04h found %0d times in %0d scrub passes",
                          words[i].table_id, words[i].address, found, passes));
        repeat (found)
          env.model.scrub_finding(words[i].table_id, words[i].address, 1'b1);
      end else begin
        env.model.scrub_finding(words[i].table_id, words[i].address, 1'b0);
      end
    end
  endtask

  task check_counters();
    env.axil.check_reg(SUR_REG_NOTICE_DROPS, "NOTICE_DROPS");
    env.axil.check_reg(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_SINGLE), "REASON_COUNT[0x48]");
    env.axil.check_reg(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_DOUBLE), "REASON_COUNT[0x49]");
  endtask
endclass

// A single-bit error in a word of every table and one double-bit word, found by the scrub with
// no traffic
class sur_test_scrub_tables extends sur_scrub_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    sur_order_fields fields;
    sur_cmd          cmd;
    bit [31:0]       data;
    bit [31:0]       passes;
    bit              reached;
    bit              ok;
    int              bits;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.simple_account(10, 3, 5);
    env.simple_account(12, 3, 5);
    env.simple_symbol(20, 0, 0, 100_000_000, 1000);
    env.simple_symbol(21, 0, 0, 100_000_000, 1000);
    fields = env.order(0, 10, 20, 1'b0, 100, 100_000_000);
    expect_order(fields, SUR_RSN_NONE, "order before the scrub");
    env.wait_quiet();

    // Eight orders filled in full put their handles on the free list, so that it holds entries
    // for the walk. The first few freed handles wait ahead of the list and are not stored.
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

    // A word of every table, both sub-tables where there are two. The walks have not moved since
    // the reset, so each pass from here covers every word.
    plant(SUR_TID_ACCOUNT, 16'd7, 1'b0);
    plant(SUR_TID_LIMIT, 16'd9, 1'b0);
    plant(SUR_TID_GROUP, 16'd11, 1'b0);
    plant(SUR_TID_SYMBOL, 16'd13, 1'b0);
    plant(SUR_TID_LOCK, 16'd1, 1'b0);
    plant(SUR_TID_EXPOSURE, 16'd15, 1'b0);
    plant(SUR_TID_POSITION, 16'h0003, 1'b0);
    plant(SUR_TID_POSITION, 16'h8005, 1'b0);
    plant(SUR_TID_ORDER, 16'd17, 1'b0);
    plant(SUR_TID_INDEX, 16'h0002, 1'b0);
    plant(SUR_TID_INDEX, 16'h8004, 1'b0);
    plant(SUR_TID_WASH, 16'h0006, 1'b0);
    plant(SUR_TID_WASH, 16'h8007, 1'b0);
    plant(SUR_TID_BUCKET, 16'd19, 1'b0);
    plant(SUR_TID_EXECID, 16'd21, 1'b0);
    plant(SUR_TID_WASH_LOC, 16'd23, 1'b0);
    env.mem_bits(SUR_TID_FREE, bits);
    if (bits > 0)
      plant(SUR_TID_FREE, 16'd2, 1'b0);
    else
      error("no RAM path for the free list, so its scrub is not checked");
    plant(SUR_TID_SYMBOL, 16'd30, 1'b1);
    plant(SUR_TID_ACCOUNT, 16'd12, 1'b1);

    env.scrub_passes(passes, ok);
    if (passes != 0)
      error($sformatf("SCRUB_PASSES reads %0d before the scrub was enabled", passes));
    env.set_scrub(1'b1);
    env.wait_scrub_passes(2, 150_000, reached);
    env.set_scrub(1'b0);
    settle_scrub(reached ? 2 : 0);

    // first capture: the error of the first report
    if (!env.sb.memory_beat_seen) begin
      error("the scrub reported nothing");
    end else begin
      bit [31:0] first = env.sb.first_memory_beat[SUR_R_DETAIL +: 32];
      bit        double_error = env.sb.first_memory_beat[SUR_R_REASON +: 8] == SUR_RSN_ECC_DOUBLE;
      env.axil.read_ok(SUR_REG_ERR_INFO, data);
      if (data != {24'd0, first[19:16], 2'd0, double_error, 1'b1})
        error($sformatf("ERR_INFO reads 0x%08h, the first report was of table %0d, double %0d", data, first[19:16],
                        double_error));
      env.axil.read_ok(SUR_REG_ERR_ADDR, data);
      if (data != {16'd0, first[15:0]})
        error($sformatf("ERR_ADDR reads 0x%08h, the first report was at 0x%04h", data, first[15:0]));
    end

    // stopped: nothing more is found
    env.scrub_passes(passes, ok);
    env.wait_cycles(2000);
    env.scrub_passes(data, ok);
    if (data != passes)
      error($sformatf("SCRUB_PASSES went from %0d to %0d with SCRUB_EN clear", passes, data));
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats that the model does not expect", env.sb.unmatched_memory_beats()));
    check_counters();
    env.check_registers();

    // the corrected words read back clean, the double-bit word still double
    env.table_read(SUR_TID_ACCOUNT, 16'd7, cmd);
    env.table_read(SUR_TID_LIMIT, 16'd9, cmd);
    env.table_read(SUR_TID_GROUP, 16'd11, cmd);
    env.table_read(SUR_TID_SYMBOL, 16'd13, cmd);
    env.table_read(SUR_TID_LOCK, 16'd64, cmd);
    env.table_read(SUR_TID_EXPOSURE, 16'd15, cmd);
    env.table_read(SUR_TID_ORDER, 16'd17, cmd);
    env.table_read(SUR_TID_WASH, 16'h0006, cmd);
    env.table_read(SUR_TID_WASH, 16'h8007, cmd);
    env.table_read(SUR_TID_SYMBOL, 16'd30, cmd);
    env.table_read(SUR_TID_ACCOUNT, 16'd12, cmd);

    // A scrub finding locks nothing: account 12 trades once its record is written again.
    expect_order(env.order(1, 10, 20, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "order after the scrub");
    env.wait_quiet();
    env.put_account(env.accounts[12]);
    expect_order(env.order(1, 12, 20, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "account of a scrubbed double, rewritten");
    env.wait_quiet();

    // SCRUB_PASSES clears on a write
    env.axil.write_ok(SUR_REG_SCRUB_PASSES, 32'd0);
    env.scrub_passes(data, ok);
    if (data != 0)
      error($sformatf("SCRUB_PASSES reads %0d after a write", data));
    check_counters();
    env.check_registers();
  endtask
endclass

// The scrub under orders back to back and events in the free slots. The injected words are
// words that no operation of the run uses, so every finding is the scrub's and no report queue
// stall of an operation can hold ingress.
class sur_test_scrub_traffic extends sur_scrub_test;
  int orders;

  function new(sur_env env);
    super.new(env);
    orders = 800;
    void'($value$plusargs("orders=%d", orders));
  endfunction

  task body();
    int            accounts[$];
    int            symbols[$];
    bit            pos_used[int];
    bit            wash_used[int];
    int            free_set[2];
    int            pos_free[2];
    int            wash_free[2];
    int            spare_account;
    int            spare_symbol;
    bit [31:0]     passes;
    bit            reached;
    bit            ok;
    longint        started;
    sur_limit_info limit;

    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);

    // eight accounts, one group each, always on one side, so no order crosses
    limit = new();
    limit.id = 1;
    env.put_limit(limit);
    for (int a = 0; a < 8; a++) begin
      env.put_group(1 + a, SUR_POLICY_REJECT_NEW);
      env.simple_account(32 + a, 1 + a, 1);
      accounts.push_back(32 + a);
    end
    for (int s = 0; s < 16; s++) begin
      env.simple_symbol(40 + s, 0, 0, 100_000_000, 1000);
      symbols.push_back(40 + s);
    end
    spare_account = env.cfg.accounts - 1;
    spare_symbol  = env.cfg.symbols - 1;

    // sets that no pair of the run hashes to
    foreach (accounts[a])
      foreach (symbols[s])
        for (int sub = 0; sub < 2; sub++) begin
          pos_used[sub << 16 | env.model.pos_set(env.model.pos_key(accounts[a], symbols[s]), sub)] = 1'b1;
          wash_used[sub << 16 | env.model.wash_set(env.model.wash_key(1 + a, symbols[s]), sub)] = 1'b1;
        end
    for (int sub = 0; sub < 2; sub++) begin
      pos_free[sub] = -1;
      wash_free[sub] = -1;
      for (int set = env.cfg.pos_sets - 1; set >= 0 && pos_free[sub] < 0; set--)
        if (!pos_used.exists(sub << 16 | set))
          pos_free[sub] = set;
      for (int set = env.cfg.wash_sets - 1; set >= 0 && wash_free[sub] < 0; set--)
        if (!wash_used.exists(sub << 16 | set))
          wash_free[sub] = set;
      free_set[sub] = env.cfg.index_sets - 1 - sub;
    end
    env.wait_quiet();

    // Exchange answers in the free slots. Exec IDs stay below 2049, so none folds into EXECID set 0.
    env.exch.next_exec     = 32'd1;
    env.exch.min_gap       = 1;
    env.exch.max_queued    = 1;
    env.exch.fill_permille = 200;
    env.exch.start_auto(1'b0);
    env.set_scrub(1'b1);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);

    for (int i = 0; i < orders; i++) begin
      sur_order_fields fields;
      int              a = $urandom_range(accounts.size() - 1);
      bit [67:0]       key;
      // a single-bit error in every table, one at a time, under traffic
      if (i % 48 == 10)
        case (i / 48)
          0: plant(SUR_TID_ACCOUNT, 16'(spare_account), 1'b0);
          1: plant(SUR_TID_LIMIT, 16'(env.cfg.limits - 1), 1'b0);
          2: plant(SUR_TID_GROUP, 16'(env.cfg.groups - 1), 1'b0);
          3: plant(SUR_TID_SYMBOL, 16'(spare_symbol), 1'b0);
          4: plant(SUR_TID_LOCK, 16'(spare_account >> 6), 1'b0);
          5: plant(SUR_TID_EXPOSURE, 16'(spare_account), 1'b0);
          6: plant(SUR_TID_POSITION, 16'(pos_free[0]), 1'b0);
          7: plant(SUR_TID_POSITION, 16'(16'h8000 | pos_free[1]), 1'b0);
          8: plant(SUR_TID_ORDER, 16'(env.cfg.orders - 1), 1'b0);
          9: plant(SUR_TID_INDEX, 16'(free_set[0]), 1'b0);
          10: plant(SUR_TID_INDEX, 16'(16'h8000 | free_set[1]), 1'b0);
          11: plant(SUR_TID_WASH, 16'(wash_free[0]), 1'b0);
          12: plant(SUR_TID_WASH, 16'(16'h8000 | wash_free[1]), 1'b0);
          13: plant(SUR_TID_BUCKET, 16'(spare_account), 1'b0);
          14: plant(SUR_TID_EXECID, 16'd0, 1'b0);
          15: begin
            plant(SUR_TID_WASH_LOC, 16'(env.cfg.orders - 1), 1'b0);
            env.scrub_passes(passes, ok);
          end
          default: ;
        endcase
      while (env.drv.queued > 16)
        @(posedge env.vif.clk);
      // client order IDs whose index buckets hold an injected word are skipped
      do begin
        fields = env.order(i % 16, accounts[a], symbols[$urandom_range(symbols.size() - 1)], a % 2 == 1, 100,
                           a % 2 == 1 ? 100_500_000 : 99_500_000);
        key = env.model.index_key(fields.session, fields.clordid);
      end while (env.model.index_set(key, 0) == free_set[0] || env.model.index_set(key, 1) == free_set[1]);
      env.send(fields);
    end
    while (env.drv.queued > 0)
      @(posedge env.vif.clk);
    repeat (SUR_VERDICT_CYCLE + 8) @(posedge env.vif.clk);
    env.report_throughput("ingress with the scrub on");
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.latency_count > 0 && (env.sb.latency_min != SUR_VERDICT_CYCLE || env.sb.latency_max != SUR_VERDICT_CYCLE))
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    env.exch.settle();
    env.exch.stop_auto();
    if (env.exch.next_exec > 32'd2048)
      error($sformatf("the exchange used exec IDs up to %0d, so EXECID set 0 may have been read by an event",
                      env.exch.next_exec - 1));
    env.wait_quiet();

    // the pass that ends after the one under way when the last word went in covers it
    env.wait_scrub_passes(passes + 2, 150_000, reached);
    env.set_scrub(1'b0);
    settle_scrub(0);
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats that the model does not expect", env.sb.unmatched_memory_beats()));
    $display("%0d orders in %0d cycles with the scrub on; %0d event beats", orders,
             longint'(env.vif.cycle) - started, env.exch.reports);
    check_counters();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Several words of one operation in error at once: every finding counted and reported
class sur_test_ecc_multi extends sur_scrub_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  // Flips back every injected bit the model still holds, so the RAM and the model agree again
  task restore(bit [3:0] tables[$], bit [15:0] addresses[$], int bit_a, int bit_b);
    bit ok;
    env.wait_quiet();
    foreach (tables[i])
      if (env.model.fault_at(tables[i], addresses[i]) != 0)
        flip(tables[i], addresses[i], bit_a, bit_b, ok);
  endtask

  task body();
    sur_order_fields o1;
    sur_order_fields o2;
    sur_order_fields o3;
    sur_limit_info   limit;
    bit [3:0]        tables[$];
    bit [15:0]       addresses[$];
    bit [67:0]       key;
    bit [27:0]       pkey;
    bit [25:0]       wkey;
    bit [31:0]       token;
    bit [31:0]       exec_id;
    bit              ok;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    limit = new();
    limit.id = 5;
    env.simple_account(10, 3, 5, limit);
    env.simple_symbol(20, 0, 0, 100_000_000, 1000);
    o1 = env.order(0, 10, 20, 1'b0, 100, 100_000_000);
    expect_order(o1, SUR_RSN_NONE, "first order");
    env.wait_quiet();

    // a new order that reads a single-bit error in every word it uses
    o2   = env.order(0, 10, 20, 1'b0, 100, 100_000_000);
    key  = env.model.index_key(0, o2.clordid);
    pkey = env.model.pos_key(10, 20);
    wkey = env.model.wash_key(3, 20);
    tables    = '{SUR_TID_ACCOUNT, SUR_TID_LOCK, SUR_TID_LIMIT, SUR_TID_GROUP, SUR_TID_SYMBOL, SUR_TID_INDEX,
                  SUR_TID_INDEX, SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_POSITION, SUR_TID_BUCKET,
                  SUR_TID_WASH, SUR_TID_WASH};
    addresses = '{16'd10, 16'd0, 16'd5, 16'd3, 16'd20, 16'(env.model.index_set(key, 0)),
                  16'(16'h8000 | env.model.index_set(key, 1)), 16'd10, 16'(env.model.pos_set(pkey, 0)),
                  16'(16'h8000 | env.model.pos_set(pkey, 1)), 16'd10, 16'(env.model.wash_set(wkey, 0)),
                  16'(16'h8000 | env.model.wash_set(wkey, 1))};
    env.wait_quiet();
    foreach (tables[i])
      flip(tables[i], addresses[i], 1, -1, ok);
    expect_order(o2, SUR_RSN_NONE, "new order over 13 single-bit errors");
    restore(tables, addresses, 1, -1);
    env.check_registers();

    // a cancel that reads both buckets of its key and the target record with errors
    key       = env.model.index_key(0, o1.clordid);
    tables    = '{SUR_TID_ACCOUNT, SUR_TID_INDEX, SUR_TID_INDEX, SUR_TID_ORDER};
    addresses = '{16'd10, 16'(env.model.index_set(key, 0)), 16'(16'h8000 | env.model.index_set(key, 1)),
                  16'(env.model.index_map[key])};
    foreach (tables[i])
      flip(tables[i], addresses[i], 2, -1, ok);
    expect_order(env.cancel_of(o1), SUR_RSN_NONE, "cancel over four single-bit errors");
    restore(tables, addresses, 2, -1);
    env.check_registers();

    // a fill that closes its order: record, exposure, both position sets, EXECID set and WASH_LOC,
    // all with errors
    env.exch.wait_token(0, o2.clordid, token);
    exec_id   = env.exch.next_exec;
    tables    = '{SUR_TID_ORDER, SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_POSITION, SUR_TID_EXECID,
                  SUR_TID_WASH_LOC};
    addresses = '{16'(token[14:0]), 16'd10, 16'(env.model.pos_set(pkey, 0)), 16'(16'h8000 | env.model.pos_set(pkey, 1)),
                  16'(sur_fold(exec_id, 32, 11)), 16'(token[14:0])};
    foreach (tables[i])
      flip(tables[i], addresses[i], 5, -1, ok);
    env.exch.fill(token, 100, 100_000_000);
    restore(tables, addresses, 5, -1);
    env.check_registers();

    // Three orders back to back over one exposure error: the first writes the word at P11, and the
    // two behind it read it before that, so each counts the error.
    o1 = env.order(1, 10, 20, 1'b0, 100, 100_000_000);
    o2 = env.order(2, 10, 20, 1'b0, 100, 100_000_000);
    o3 = env.order(3, 10, 20, 1'b0, 100, 100_000_000);
    env.wait_quiet();
    flip(SUR_TID_EXPOSURE, 16'd10, 7, -1, ok);
    expect_order(o1, SUR_RSN_NONE, "exposure error, first of three");
    expect_order(o2, SUR_RSN_NONE, "exposure error overtaken, second of three");
    expect_order(o3, SUR_RSN_NONE, "exposure error overtaken, third of three");
    env.wait_quiet();
    if (env.model.fault_at(SUR_TID_EXPOSURE, 16'd10) != 0)
      error("the model still holds the exposure error after three accepted orders");
    env.check_registers();

    // several doubles in one order: one alarm each, the order fails ECC and locks its account
    tables    = '{SUR_TID_LIMIT, SUR_TID_GROUP, SUR_TID_SYMBOL};
    addresses = '{16'd5, 16'd3, 16'd20};
    foreach (tables[i])
      flip(tables[i], addresses[i], 8, 9, ok);
    expect_order(env.order(4, 10, 20, 1'b0, 100, 100_000_000), SUR_RSN_ECC, "three double-bit errors");
    env.wait_quiet();
    env.put_limit(env.limits[5]);
    env.put_group(3, SUR_POLICY_REJECT_NEW);
    env.put_symbol(env.symbols[20]);
    env.clear_lock(10);
    expect_order(env.order(4, 10, 20, 1'b0, 100, 100_000_000), SUR_RSN_NONE, "words rewritten, lock cleared");
    env.wait_quiet();
    check_counters();
    env.check_registers();
  endtask
endclass

// A reset in mid-traffic with the scrub and the throttles on, a register access in the first
// cycle after the reset, and traffic again
class sur_test_reset_scrub extends sur_scrub_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task load();
    sur_limit_info limit = new();
    limit.id = 1;
    env.put_limit(limit);
    for (int a = 0; a < 4; a++) begin
      env.put_group(1 + a, SUR_POLICY_REJECT_NEW);
      env.simple_account(8 + a, 1 + a, 1);
    end
    env.simple_symbol(50, 0, 0, 100_000_000, 1000);
    env.simple_symbol(51, 0, 0, 100_000_000, 1000);
  endtask

  task throttles();
    env.write_reg(SUR_REG_THR_INTERVAL, 32'd1000);
    env.write_reg(SUR_REG_THR_SESS, 32'd20);
    env.write_reg(SUR_REG_THR_ACCT, 32'd12);
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'd50_000);
  endtask

  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      int a = i % 4;
      while (env.drv.queued > 8)
        @(posedge env.vif.clk);
      // every fifth order repeats an earlier one, for the repeat window
      env.send(env.order(i % 16, 8 + a, 50 + (i / 4) % 2, a % 2 == 1, i % 5 == 4 ? 100 : 100 + i,
                         a % 2 == 1 ? 100_500_000 : 99_500_000));
    end
  endtask

  task body();
    sur_regwr  wr;
    bit [31:0] id;
    bit [1:0]  resp;
    longint    ar_cycle;
    longint    r_cycle;
    longint    released;

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    load();
    throttles();
    env.set_scrub(1'b1);
    plant(SUR_TID_ACCOUNT, 16'(env.cfg.accounts - 1), 1'b1);
    env.wait_quiet();

    // reset with orders still arriving and verdicts in flight
    fork
      traffic(400);
    join_none
    env.wait_cycles(300);
    env.reset_assert();
    disable fork;
    words.delete();
    env.wait_cycles(7);
    env.axil.max_delay = 0;

    // the read of ID and the write of CTRL wait on the port from the first cycle after rst_n rises
    env.reset_release();
    released = env.reset_release_cycle;
    wr = new();
    fork
      env.axil.read_raw(SUR_REG_ID, id, resp, ar_cycle, r_cycle);
      env.axil.write_raw(SUR_REG_CTRL, 32'h1 << SUR_CTRL_SCRUB_EN, 4'hF, wr);
    join
    env.sb.reg_written(wr);
    $display("[%0d] ID read accepted at %0d and CTRL write at %0d, rst_n rose at %0d", env.vif.cycle, ar_cycle,
             wr.aw_cycle, released);
    if (id != SUR_ID_VALUE || resp != 2'b00)
      error($sformatf("ID read right after the reset gave 0x%08h, response %0d", id, resp));
    if (wr.resp != 2'b00)
      error($sformatf("CTRL write right after the reset answered %0d", wr.resp));
    // two synchronizer cycles, then the port takes transfers
    if (ar_cycle > released + 3 || wr.aw_cycle > released + 3)
      error($sformatf("the control port took the first transfers %0d and %0d cycles after rst_n rose",
                      ar_cycle - released, wr.aw_cycle - released));

    // init sweep, then the model starts from reset with the scrub on
    env.wait_init();
    env.axil.check_reg(SUR_REG_CTRL, "CTRL");
    env.axil.check_reg(SUR_REG_THR_SESS, "THR_SESS");
    env.axil.check_reg(SUR_REG_REPEAT_NS_LO, "REPEAT_NS_LO");
    env.axil.check_reg(SUR_REG_ECC_DOUBLES, "ECC_DOUBLES");
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    load();
    throttles();
    traffic(300);
    env.wait_quiet();
    env.set_scrub(1'b0);
    env.wait_cycles(200);
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats after the reset, with no error injected since",
                      env.sb.unmatched_memory_beats()));
    check_counters();
    env.check_exposures();
    env.check_registers();
  endtask
endclass

// Orders back to back over accounts whose ACCOUNT, LIMIT and GROUP words all hold a single-bit
// error. Three findings an order against one report drained a cycle, so MAP's report queue
// passes its mark and ingress must stall for every finding to be counted.
class sur_test_ecc_stall extends sur_scrub_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task body();
    int  accounts = 64;
    int  symbols  = 8;
    int  orders   = 512;
    int  planted  = 0;
    int  singles;
    int  missing;
    bit [31:0] drops;
    bit  ok;
    bit [3:0] tables[3] = '{SUR_TID_ACCOUNT, SUR_TID_LIMIT, SUR_TID_GROUP};

    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);

    // one limit record and one group per account
    for (int a = 0; a < accounts; a++) begin
      env.put_group(a, SUR_POLICY_REJECT_NEW);
      env.simple_account(a, a, a);
    end
    for (int s = 0; s < symbols; s++)
      env.simple_symbol(100 + s, 0, 0, 100_000_000, 1000);
    env.wait_quiet();
    env.check_registers();

    // singles in every word an order reads in MAP
    for (int a = 0; a < accounts; a++)
      foreach (tables[t]) begin
        flip(tables[t], 16'(a), 1 + (a + t) % 6, -1, ok);
        if (ok)
          planted++;
        else
          error($sformatf("no RAM path to plant an error in table %0d at %0d", tables[t], a));
      end
    $display("[%0d] %0d single-bit errors planted", env.vif.cycle, planted);

    // back-to-back stream, each account on a new symbol every round
    env.mon.offered = 0;
    env.mon.stalled = 0;
    singles = env.model.ecc_singles;
    for (int i = 0; i < orders; i++)
      env.send(env.order(i % 16, i % accounts, 100 + (i / accounts) % symbols, 1'b0, 100, 100_000_000));
    env.wait_quiet();
    env.report_throughput("ecc stall");
    $display("[%0d] %0d orders, %0d findings expected by the model", env.vif.cycle, orders,
             env.model.ecc_singles - singles);
    if (env.mon.stalled == 0)
      error("three findings an order never stalled ingress");

    // The notice queue may drop beats of the burst. The model does not predict which, so every
    // notice that never came must be one that NOTICE_DROPS counted. The queue still drains after
    // the last verdict, so we wait for it before counting.
    env.wait_cycles(500);
    env.sb.drain();
    env.axil.read_ok(SUR_REG_NOTICE_DROPS, drops);
    missing = 0;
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
    env.check_registers();
    env.check_exposures();
  endtask
endclass

function automatic sur_test sur_make_scrub_test(string name, sur_env env);
  case (name)
    "scrub_tables": begin
      sur_test_scrub_tables test = new(env);
      return test;
    end
    "scrub_traffic": begin
      sur_test_scrub_traffic test = new(env);
      return test;
    end
    "ecc_multi": begin
      sur_test_ecc_multi test = new(env);
      return test;
    end
    "reset_scrub": begin
      sur_test_reset_scrub test = new(env);
      return test;
    end
    "ecc_stall": begin
      sur_test_ecc_stall test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
