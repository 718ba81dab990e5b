// Long runs at full order and event rate
`ifndef SUR_TB_TESTS_LONG_SVH
`define SUR_TB_TESTS_LONG_SVH

// A packet as the slot count sees it
class sur_slot_packet;
  longint    launch;
  bit [7:0]  msg;
  bit        stamped;
  bit        passed;
  bit [15:0] events;
  bit [15:0] control;
endclass

// Slot use from the ports. A packet launches at c2, and a cancel or replace that passed the
// sanitizer keeps events out of c6, where it reads its order record. Every other cycle is a free
// slot, and an event operation waits in it once its beat was taken at least one cycle before. The
// event count of each verdict's stamp tells how many operations launched between two packets,
// which the count checks against a replay of the launch rule.
class sur_slot_watch;
  sur_env         env;
  bit             active;

  longint         op_cycle[$];
  longint         op_base;
  int             evt_beats;
  bit             evt_error;
  bit [7:0]       first_msg;
  bit             in_packet;
  sur_slot_packet by_last[longint];
  sur_slot_packet by_launch[longint];
  sur_slot_packet pending[$];
  longint         launches[$];

  bit [15:0]      events_start;
  bit [15:0]      control_start;
  longint         events_rel;
  bit [15:0]      events_last;
  bit             have_first;

  // figures
  longint         intervals;
  longint         free_slots;
  longint         unsure_slots;
  longint         blocked_slots;
  longint         carried;
  longint         waiting;
  longint         late;
  longint         bad;
  longint         unmatched;
  longint         with_commands;

  function new(sur_env env);
    this.env = env;
    active   = 1'b0;
  endfunction

  // Starts with the gate quiet, from the stamp that the next operation would get
  task start();
    bit [31:0] stamp;
    env.wait_quiet();
    env.axil.read_ok(SUR_REG_STAMP, stamp);
    events_start  = stamp[15:0];
    control_start = stamp[31:16];
    events_last   = stamp[15:0];
    events_rel    = 0;
    have_first    = 1'b0;
    op_cycle.delete();
    op_base   = 0;
    evt_beats = 0;
    evt_error = 1'b0;
    in_packet = 1'b0;
    by_last.delete();
    by_launch.delete();
    pending.delete();
    launches.delete();
    intervals     = 0;
    free_slots    = 0;
    unsure_slots  = 0;
    blocked_slots = 0;
    carried       = 0;
    waiting       = 0;
    late          = 0;
    bad           = 0;
    unmatched     = 0;
    with_commands = 0;
    active        = 1'b1;
    fork
      watch();
    join_none
  endtask

  function void stop();
    active = 1'b0;
    unmatched += by_last.size();
  endfunction

  task watch();
    while (active) begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && active)
        sample(longint'(env.vif.cycle));
    end
  endtask

  function void sample(longint cycle);
    sur_slot_packet packet;

    // event operations by the cycle their last beat was taken
    if (env.vif.s_evt_tvalid === 1'b1 && env.vif.s_evt_tready === 1'b1) begin
      evt_beats++;
      evt_error |= env.vif.s_evt_tuser[0];
      if (env.vif.s_evt_tlast === 1'b1) begin
        bit [7:0] kind = env.vif.s_evt_tdata[SUR_E_TYPE +: 8];
        op_cycle.push_back(cycle);
        if ((kind == SUR_EV_REPLACE_ACK || kind == SUR_EV_REPLACE_REJ) && evt_beats == 1 && !evt_error)
          op_cycle.push_back(cycle);
        evt_beats = 0;
        evt_error = 1'b0;
      end
    end

    // packets by their last beat
    if (env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready === 1'b1) begin
      if (!in_packet)
        first_msg = env.vif.s_ord_tdata[7:0];
      in_packet = 1'b1;
      if (env.vif.s_ord_tlast === 1'b1) begin
        packet         = new();
        packet.launch  = cycle + 2;
        packet.msg     = first_msg;
        packet.stamped = 1'b0;
        by_last[cycle]              = packet;
        by_launch[packet.launch]    = packet;
        pending.push_back(packet);
        launches.push_back(packet.launch);
        in_packet = 1'b0;
      end
    end

    // verdicts at c24 carry the stamps
    packet = null;
    if (env.vif.m_egr_tvalid === 1'b1 && env.vif.m_egr_tready === 1'b1 &&
        env.vif.m_egr_tdata[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL) begin
      if (by_last.exists(cycle - SUR_VERDICT_CYCLE)) begin
        packet         = by_last[cycle - SUR_VERDICT_CYCLE];
        packet.passed  = 1'b1;
        packet.events  = env.vif.m_egr_tuser[15:0];
        packet.control = env.vif.m_egr_tuser[31:16];
      end else begin
        unmatched++;
      end
    end
    if (env.vif.m_rej_tvalid === 1'b1 && env.vif.m_rej_tready === 1'b1 &&
        env.vif.m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT) begin
      if (by_last.exists(cycle - SUR_VERDICT_CYCLE)) begin
        packet         = by_last[cycle - SUR_VERDICT_CYCLE];
        packet.passed  = env.vif.m_rej_tdata[SUR_R_REASON +: 8] >= SUR_RSN_ECC;
        packet.events  = env.vif.m_rej_tdata[SUR_R_STAMP +: 16];
        packet.control = env.vif.m_rej_tdata[SUR_R_STAMP + 16 +: 16];
      end else begin
        unmatched++;
      end
    end
    if (packet != null) begin
      packet.stamped = 1'b1;
      by_last.delete(cycle - SUR_VERDICT_CYCLE);
    end

    while (pending.size() >= 2 && pending[0].stamped && pending[1].stamped) begin
      interval(pending[0], pending[1]);
      void'(pending.pop_front());
    end
    while (launches.size() > 0 && pending.size() > 0 && launches[0] < pending[0].launch - 8) begin
      by_launch.delete(launches[0]);
      void'(launches.pop_front());
    end
  endfunction

  // 0 free, 1 blocked by a record read, 2 a cancel or replace that failed the sanitizer four
  // cycles before, which may or may not block
  function int slot_kind(longint cycle);
    sur_slot_packet reader;
    if (!by_launch.exists(cycle - 4))
      return 0;
    reader = by_launch[cycle - 4];
    if (reader.msg != SUR_MSG_CANCEL && reader.msg != SUR_MSG_REPLACE)
      return 0;
    return reader.passed ? 1 : 2;
  endfunction

  // Launches of a greedy replay of the launch rule from the first waiting operation
  function longint replay(longint first_op, longint from, longint to, int lag, bit unsure_free);
    longint next = first_op;
    longint count = 0;
    for (longint cycle = from; cycle <= to; cycle++) begin
      int kind = slot_kind(cycle);
      if (kind == 1 || (kind == 2 && !unsure_free))
        continue;
      if (next - op_base < op_cycle.size() && op_cycle[next - op_base] <= cycle - lag) begin
        next++;
        count++;
      end
    end
    return count;
  endfunction

  function void interval(sur_slot_packet first, sur_slot_packet second);
    longint first_rel;
    longint launched;
    longint upper;
    longint lower;

    if (!have_first) begin
      events_rel  = longint'(16'(first.events - events_start));
      events_last = first.events;
      have_first  = 1'b1;
    end
    first_rel   = events_rel;
    events_rel += longint'(16'(second.events - events_last));
    events_last = second.events;
    launched    = events_rel - first_rel;
    intervals++;

    if (first.control != second.control || first.control != control_start) begin
      with_commands++;
      return;
    end
    for (longint cycle = first.launch + 1; cycle < second.launch; cycle++)
      case (slot_kind(cycle))
        0: free_slots++;
        1: blocked_slots++;
        default: unsure_slots++;
      endcase
    upper = replay(first_rel, first.launch + 1, second.launch - 1, 1, 1'b1);
    lower = replay(first_rel, first.launch + 1, second.launch - 1, 2, 1'b0);
    carried += launched;
    waiting += upper;
    late    += upper > launched ? upper - launched : 0;
    if (launched < lower || launched > upper) begin
      bad++;
      if (bad <= 10)
        env.error($sformatf("%0d event operations launched between the packets launched at %0d and %0d, the launch rule gives %0d to %0d",
                            launched, first.launch, second.launch, lower, upper));
    end

    // operations launched before the second packet are done with
    while (op_base < events_rel && op_cycle.size() > 0) begin
      void'(op_cycle.pop_front());
      op_base++;
    end
  endfunction

  function real share();
    return free_slots + unsure_slots == 0 ? 0.0 : 100.0 * real'(carried) / real'(free_slots + unsure_slots);
  endfunction

  function void report(string label);
    $display("%s slots: %0d intervals between packets, %0d free slots (%0d more after a faulty cancel or replace), %0d kept for a record read; %0d carried an event operation (%0.2f%%), an operation waited in %0d, %0d of them only one cycle",
             label, intervals, free_slots, unsure_slots, blocked_slots, carried, share(), waiting, late);
    if (with_commands > 0)
      $display("%s slots: %0d intervals with table commands not counted", label, with_commands);
  endfunction
endclass

// Shared steps of the long runs
virtual class sur_long_test extends sur_test;
  sur_slot_watch watch;
  int            orders;
  longint        started;
  longint        cycles;
  string         label;

  function new(sur_env env, string label, int orders);
    super.new(env);
    this.label  = label;
    this.orders = orders;
    watch       = new(env);
    void'($value$plusargs("orders=%d", this.orders));
  endfunction

  // The exchange answers at full rate, with reference prices for the listed symbols when no
  // report is due
  task start_traffic(bit noise, int symbols[$]);
    env.exch.ref_symbols.delete();
    env.exch.ref_prices.delete();
    foreach (symbols[i]) begin
      env.exch.ref_symbols.push_back(16'(symbols[i]));
      env.exch.ref_prices.push_back(longint'(env.symbols[symbols[i]].ref_price));
    end
    env.exch.min_gap    = 1;
    env.exch.max_queued = 1;
    watch.start();
    env.exch.start_paced(noise);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);
    $display("[%0d] %s: traffic starts", env.vif.cycle, label);
  endtask

  task progress(int done);
    if (done % 10000 == 0 && done > 0)
      $display("[%0d] %s: %0d packets sent, %0d event beats", env.vif.cycle, label, done, env.exch.reports);
  endtask

  // The last packet's verdict, then the exchange answers what is left and stops
  task end_traffic();
    while (env.drv.queued > 0)
      @(posedge env.vif.clk);
    repeat (SUR_VERDICT_CYCLE + 8) @(posedge env.vif.clk);
    cycles = longint'(env.vif.cycle) - started;
    watch.stop();
    env.exch.pace_drain();
    env.exch.settle();
    env.exch.stop_auto();
    env.wait_quiet();
  endtask

  task check_rate();
    env.report_throughput("ingress");
    watch.report(label);
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.latency_count == 0 || env.sb.latency_min != SUR_VERDICT_CYCLE ||
        env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    if (watch.unmatched > 0)
      error($sformatf("%0d verdicts or packets without a partner at c24", watch.unmatched));
  endtask

  task result(string extra = "");
    $display("RESULT %s orders=%0d packets=%0d accepted=%0d cycles=%0d events=%0d free_slots=%0d carried=%0d share=%0.2f late=%0d stalls_ready=%0d latency_min=%0d latency_max=%0d%s",
             label, orders, env.sb.packets_seen, env.sb.reason_seen[SUR_RSN_NONE], cycles, env.exch.reports,
             watch.free_slots + watch.unsure_slots, watch.carried, watch.share(), watch.late, env.mon.stalled,
             env.sb.latency_min, env.sb.latency_max, extra);
  endtask

  // Exposure of every account and every position the model holds, compared by the scoreboard
  task read_books();
    env.check_exposures();
    env.check_positions();
  endtask
endclass

// 16 sessions, 5% corrupted, spread keys and then a hot account and symbol, with the exchange
// filling every free slot
class sur_test_long_events extends sur_long_test;
  int hot_pct;

  function new(sur_env env);
    super.new(env, "long_events", 100000);
    hot_pct = 20;
    void'($value$plusargs("hot_pct=%d", hot_pct));
  endfunction

  task body();
    sur_traffic traffic = new(env, this);
    int         symbols[$];
    env.reset();
    env.wait_init();
    traffic.setup(16, 16, 16, 64);
    traffic.control = 1'b0;
    foreach (traffic.symbol_ids[i])
      if (env.symbols[traffic.symbol_ids[i]].ref_valid)
        symbols.push_back(traffic.symbol_ids[i]);
    env.exch.fill_permille = 200;
    start_traffic(1'b1, symbols);

    // Four quarters: spread, the hot share, every order hot, the hot share again. The exchange
    // closes orders, so the cap of requests per group and symbol is cleared every 2,000 packets.
    for (int quarter = 0; quarter < 4; quarter++) begin
      int count = quarter < 3 ? orders / 4 : orders - 3 * (orders / 4);
      traffic.hot_pct = quarter == 0 ? 0 : quarter == 2 ? 100 : hot_pct;
      for (int done = 0; done < count; done += 2000) begin
        traffic.pair_count.delete();
        traffic.run(count - done < 2000 ? count - done : 2000);
      end
      $display("[%0d] %s: quarter %0d sent, %0d event beats so far", env.vif.cycle, label, quarter, env.exch.reports);
    end
    end_traffic();
    traffic.report();
    check_rate();
    result();
    read_books();
    env.check_registers();
  endtask
endclass

// Every order on one account and one symbol, buys below sells so that none crosses, with the
// exchange filling most orders at once so that the 16 slots of each side keep turning over
class sur_test_long_hot extends sur_long_test;
  localparam int ACCOUNT = 7;
  localparam int SYMBOL  = 300;

  int cancel_pct;
  int replace_pct;

  function new(sur_env env);
    super.new(env, "long_hot", 100000);
    cancel_pct  = 5;
    replace_pct = 5;
  endfunction

  function longint price_of(bit sell);
    longint offset = 1000 * longint'($urandom_range(100, 1));
    return sell ? 100_000_000 + offset : 100_000_000 - offset;
  endfunction

  task body();
    sur_limit_info   limit = new();
    sur_order_fields recent[$];
    int              symbols[$];
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    limit.max_position = 64'd1_000_000_000_000;
    env.simple_account(ACCOUNT, 1, 1, limit);
    env.simple_symbol(SYMBOL, 0, 0, 100_000_000, 1000);
    env.axil.max_delay = 3;
    symbols.push_back(SYMBOL);

    env.exch.delay_min         = 0;
    env.exch.delay_max         = 8;
    env.exch.fill_new_pct      = 85;
    env.exch.exch_reject_pct   = 3;
    env.exch.ack_pct           = 70;
    env.exch.cancel_reject_pct = 10;
    env.exch.close_live        = 6;
    env.exch.fill_permille     = 300;
    env.exch.full_fill_pct     = 60;
    env.exch.noise_pct         = 3;
    start_traffic(1'b1, symbols);

    for (int i = 0; i < orders; i++) begin
      int              session = $urandom_range(15);
      int              roll    = $urandom_range(99);
      sur_order_fields fields;
      progress(i);
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      if (roll < cancel_pct && recent.size() > 0) begin
        fields = env.cancel_of(recent[$urandom_range(recent.size() - 1)]);
      end else if (roll < cancel_pct + replace_pct && recent.size() > 0) begin
        sur_order_fields target = recent[$urandom_range(recent.size() - 1)];
        fields = env.replace_of(target, 100 * $urandom_range(10, 1), price_of(target.side == SUR_SIDE_SELL));
      end else begin
        bit sell = $urandom_range(1);
        fields = env.order(session, ACCOUNT, SYMBOL, sell, 100 * $urandom_range(10, 1), price_of(sell));
      end
      env.send(fields);
      if (fields.msg != SUR_MSG_CANCEL) begin
        recent.push_back(fields);
        if (recent.size() > 64)
          void'(recent.pop_front());
      end
    end
    end_traffic();
    check_rate();
    $display("%s: %0d of %0d packets accepted, %0d WASH_SIDE_FULL", label, env.sb.reason_seen[SUR_RSN_NONE],
             env.sb.packets_seen, env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL]);
    if (env.sb.reason_seen[SUR_RSN_NONE] < orders / 2)
      error($sformatf("only %0d of %0d packets accepted", env.sb.reason_seen[SUR_RSN_NONE], orders));
    result();
    read_books();
    env.check_registers();
  endtask
endclass

// The scrub on through a long run. The errors go into words that no operation of the run uses, so
// every finding is the scrub's. ORDER, WASH_LOC and the free list hold no such word, since the run
// uses every handle, so their errors go in at the start with the gate quiet and are found before
// the traffic starts.
class sur_test_long_scrub extends sur_scrub_test;
  sur_slot_watch watch;
  int            orders;

  function new(sur_env env);
    super.new(env);
    watch  = new(env);
    orders = 100000;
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
    int            execid_set;
    int            planted;
    int            spacing;
    bit [31:0]     passes;
    bit [31:0]     passes_start;
    bit [31:0]     passes_end;
    bit            reached;
    bit            ok;
    int            bits;
    longint        started;
    longint        cycles;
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
    execid_set    = 2047;
    spacing       = orders / 16 > 0 ? orders / 16 : 1;
    env.axil.max_delay = 3;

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
      for (int set = SUR_WASH_SETS - 1; set >= 0 && wash_free[sub] < 0; set--)
        if (!wash_used.exists(sub << 16 | set))
          wash_free[sub] = set;
      free_set[sub] = env.cfg.index_sets - 1 - sub;
    end
    env.wait_quiet();

    // Eight orders filled in full put their handles on the free list, so that it holds entries
    // for the walk, as in top_scrub_tables. An order that stays takes handle 0 first, because the
    // exchange model reads token 0 as none.
    env.send(env.order(1, accounts[0], symbols[1], 1'b0, 100, 99_500_000));
    for (int i = 0; i < 8; i++) begin
      sur_order_fields filled = env.order(0, accounts[0], symbols[0], 1'b0, 100, 99_500_000);
      bit [31:0]       token;
      env.send(filled);
      env.exch.wait_token(0, filled.clordid, token);
      if (token == '0)
        error("no token for an order to be filled");
      else
        env.exch.fill(token, 100, 99_500_000);
    end
    env.wait_quiet();

    // the last handle, which no order has taken yet, and an entry of the free list
    env.set_scrub(1'b1);
    env.scrub_passes(passes, ok);
    plant(SUR_TID_ORDER, 16'(env.cfg.orders - 1), 1'b0);
    plant(SUR_TID_WASH_LOC, 16'(env.cfg.orders - 1), 1'b0);
    env.mem_bits(SUR_TID_FREE, bits);
    if (bits == 0)
      error("no RAM path for the free list");
    else
      plant(SUR_TID_FREE, 16'd2, 1'b0);
    env.wait_scrub_passes(passes + 2, 200_000, reached);
    settle_scrub(0);
    words.delete();
    planted = 3;

    // The exchange answers in every free slot and fills most orders at once. Its execution IDs
    // pass over one filter set, where an error goes.
    env.exch.exec_skip_set   = execid_set;
    env.exch.delay_min       = 0;
    env.exch.delay_max       = 40;
    env.exch.fill_new_pct    = 70;
    env.exch.close_live      = 64;
    env.exch.fill_permille   = 300;
    env.exch.full_fill_pct   = 60;
    env.exch.noise_pct       = 5;
    env.exch.min_gap         = 1;
    env.exch.max_queued      = 1;
    foreach (symbols[s]) begin
      env.exch.ref_symbols.push_back(16'(symbols[s]));
      env.exch.ref_prices.push_back(100_000_000);
    end
    watch.start();
    env.scrub_passes(passes_start, ok);
    env.exch.start_paced(1'b1);
    env.mon.offered = 0;
    env.mon.stalled = 0;
    started = longint'(env.vif.cycle);

    for (int i = 0; i < orders; i++) begin
      sur_order_fields fields;
      int              a = $urandom_range(accounts.size() - 1);
      bit [67:0]       key;
      // a single-bit error in every other table, spread over the run
      if (i % spacing == spacing / 2)
        case (i / spacing)
          0: plant(SUR_TID_ACCOUNT, 16'(spare_account), 1'b0);
          1: plant(SUR_TID_LIMIT, 16'(env.cfg.limits - 1), 1'b0);
          2: plant(SUR_TID_GROUP, 16'(env.cfg.groups - 1), 1'b0);
          3: plant(SUR_TID_SYMBOL, 16'(spare_symbol), 1'b0);
          4: plant(SUR_TID_LOCK, 16'(spare_account >> 6), 1'b0);
          5: plant(SUR_TID_EXPOSURE, 16'(spare_account), 1'b0);
          6: plant(SUR_TID_POSITION, 16'(pos_free[0]), 1'b0);
          7: plant(SUR_TID_POSITION, 16'(16'h8000 | pos_free[1]), 1'b0);
          8: plant(SUR_TID_INDEX, 16'(free_set[0]), 1'b0);
          9: plant(SUR_TID_INDEX, 16'(16'h8000 | free_set[1]), 1'b0);
          10: plant(SUR_TID_WASH, 16'(wash_free[0]), 1'b0);
          11: plant(SUR_TID_WASH, 16'(16'h8000 | wash_free[1]), 1'b0);
          12: plant(SUR_TID_BUCKET, 16'(spare_account), 1'b0);
          13: plant(SUR_TID_EXECID, 16'(execid_set), 1'b0);
          default: ;
        endcase
      while (env.drv.queued > 16)
        @(posedge env.vif.clk);
      // client order IDs whose index buckets hold an injected word are skipped
      do begin
        fields = env.order(i % 16, accounts[a], symbols[$urandom_range(symbols.size() - 1)], a % 2 == 1,
                           100 * $urandom_range(5, 1), a % 2 == 1 ? 100_500_000 : 99_500_000);
        key = env.model.index_key(fields.session, fields.clordid);
      end while (env.model.index_set(key, 0) == free_set[0] || env.model.index_set(key, 1) == free_set[1]);
      env.send(fields);
    end
    while (env.drv.queued > 0)
      @(posedge env.vif.clk);
    repeat (SUR_VERDICT_CYCLE + 8) @(posedge env.vif.clk);
    cycles = longint'(env.vif.cycle) - started;
    env.scrub_passes(passes_end, ok);
    watch.stop();
    env.report_throughput("ingress with the scrub on");
    watch.report("long_scrub");
    if (env.mon.stalled != 0)
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready", env.mon.stalled));
    if (env.sb.latency_count == 0 || env.sb.latency_min != SUR_VERDICT_CYCLE ||
        env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    if (watch.unmatched > 0)
      error($sformatf("%0d verdicts or packets without a partner at c24", watch.unmatched));
    env.exch.pace_drain();
    env.exch.settle();
    env.exch.stop_auto();
    env.wait_quiet();

    // the pass that ends after the one under way when the last word went in covers it
    env.scrub_passes(passes, ok);
    env.wait_scrub_passes(passes + 2, 300_000, reached);
    env.set_scrub(1'b0);
    planted += words.size();
    settle_scrub(0);
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats that the model does not expect", env.sb.unmatched_memory_beats()));
    $display("RESULT long_scrub orders=%0d packets=%0d accepted=%0d cycles=%0d events=%0d free_slots=%0d carried=%0d share=%0.2f late=%0d stalls_ready=%0d latency_min=%0d latency_max=%0d scrub_passes_traffic=%0d planted=%0d",
             orders, env.sb.packets_seen, env.sb.reason_seen[SUR_RSN_NONE], cycles, env.exch.reports,
             watch.free_slots + watch.unsure_slots, watch.carried, watch.share(), watch.late, env.mon.stalled,
             env.sb.latency_min, env.sb.latency_max, passes_end - passes_start, planted);
    check_counters();
    env.check_exposures();
    env.check_positions();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_long_test(string name, sur_env env);
  case (name)
    "long_events": begin
      sur_test_long_events test = new(env);
      return test;
    end
    "long_hot": begin
      sur_test_long_hot test = new(env);
      return test;
    end
    "long_scrub": begin
      sur_test_long_scrub test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
