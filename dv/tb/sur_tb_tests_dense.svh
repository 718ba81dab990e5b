// Dense accounts and symbols at full order and event rate
`ifndef SUR_TB_TESTS_DENSE_SVH
`define SUR_TB_TESTS_DENSE_SVH

// Ingress stalls with both outputs ready, by the phase of the packet on offer. Phase p holds the
// packets from bounds[p] up to bounds[p + 1], and a stall in either beat of a packet counts there.
class sur_dense_watch;
  sur_env  env;
  bit      active;
  int      bounds[$];
  longint  accepted;
  longint  stalls[$];
  longint  mark_cycle[$];
  int      table_marks[$][string];
  longint  stall_cycles[$];
  longint  stall_packets[$];
  string   tables[$];

  function new(sur_env env);
    this.env = env;
    active   = 1'b0;
    tables   = '{"EXPOSURE", "POSITION", "INDEX", "ORDER", "PENDING", "EXECID", "WASH_LOC", "BUCKET"};
  endfunction

  function int phase_of(longint packet);
    for (int p = bounds.size() - 2; p > 0; p--)
      if (packet >= bounds[p])
        return p;
    return 0;
  endfunction

  function void mark(int bound);
    int marks[string];
    foreach (tables[t])
      marks[tables[t]] = env.table_stalls(tables[t]);
    table_marks[bound] = marks;
    mark_cycle[bound]  = longint'(env.vif.cycle);
  endfunction

  task start(int bounds[$]);
    this.bounds = bounds;
    accepted    = 0;
    stalls.delete();
    mark_cycle.delete();
    table_marks.delete();
    stall_cycles.delete();
    stall_packets.delete();
    foreach (bounds[b]) begin
      int marks[string];
      if (b > 0)
        stalls.push_back(0);
      mark_cycle.push_back(-1);
      table_marks.push_back(marks);
    end
    mark(0);
    active = 1'b1;
    fork
      watch();
    join_none
  endtask

  function void stop();
    active = 1'b0;
  endfunction

  task watch();
    while (active) begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && active)
        sample();
    end
  endtask

  function void sample();
    int phase = phase_of(accepted);
    if (env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready !== 1'b1 && env.vif.m_egr_tready === 1'b1 &&
        env.vif.m_rej_tready === 1'b1) begin
      stalls[phase]++;
      stall_packets.push_back(accepted);
      if (stall_cycles.size() < 20)
        stall_cycles.push_back(longint'(env.vif.cycle));
    end
    if (env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready === 1'b1 && env.vif.s_ord_tlast === 1'b1) begin
      accepted++;
      if (accepted == bounds[phase + 1])
        mark(phase + 1);
    end
  endfunction

  function longint total();
    longint sum = 0;
    foreach (stalls[p])
      sum += stalls[p];
    return sum;
  endfunction

  // stall cycles of the packets from first up to last
  function longint stalls_within(longint first, longint last);
    longint count = 0;
    foreach (stall_packets[i])
      if (stall_packets[i] >= first && stall_packets[i] < last)
        count++;
    return count;
  endfunction

  function longint phase_cycles(int phase);
    return mark_cycle[phase + 1] - mark_cycle[phase];
  endfunction

  // stall-request cycles of each write buffer within a phase
  function string table_line(int phase);
    string line = "";
    foreach (tables[t])
      line = {line, $sformatf(" %s %0d", tables[t], table_marks[phase + 1][tables[t]] -
                                                    table_marks[phase][tables[t]])};
    return line;
  endfunction
endclass

// Orders back to back on dense keys, with the exchange answering in every free slot. Phase 1 runs
// accounts 1 to 1,024 on symbol 1, phase 2 account 1 on symbols 1 to 1,024, and phase 3 accounts 1
// to 64 on symbols 1 to 64 with the symbol outermost. A smaller ACCOUNTS or SYMBOLS ends the first
// two phases at its last entry. The first two phases walk their keys +passes times (4) and the
// third +grid_passes times (2). Buys at 99.00 and sells at 101.00 never cross, and a key alternates
// between them from pass to pass. Every account has a group of its own where GROUPS allows it,
// and one limit record that no order reaches. The run fails on any ingress stall with both
// outputs ready.
class sur_test_dense_traffic extends sur_long_test;
  localparam int SPAN = 1024;
  localparam int GRID = 64;

  int             passes;
  int             grid_passes;
  int             account_span;
  int             symbol_span;
  sur_dense_watch dense;
  string          phase_names[3];
  int             phase_keys[3][$];
  int             phase_orders[3];

  function new(sur_env env);
    super.new(env, "dense_traffic", 0);
    passes      = 4;
    grid_passes = 2;
    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("grid_passes=%d", grid_passes));
    dense       = new(env);
    phase_names = '{"accounts on symbol 1", "symbols on account 1", "accounts by symbols"};
  endfunction

  function int group_of(int account);
    return account % env.cfg.groups;
  endfunction

  // keys as {symbol, account}, in the order of one pass
  function void build_phases();
    account_span = env.cfg.accounts > SPAN ? SPAN : env.cfg.accounts - 1;
    symbol_span  = env.cfg.symbols > SPAN ? SPAN : env.cfg.symbols - 1;
    foreach (phase_keys[p])
      phase_keys[p].delete();
    for (int a = 1; a <= account_span; a++)
      phase_keys[0].push_back(1 << 16 | a);
    for (int s = 1; s <= symbol_span; s++)
      phase_keys[1].push_back(s << 16 | 1);
    for (int s = 1; s <= GRID; s++)
      for (int a = 1; a <= GRID; a++)
        phase_keys[2].push_back(s << 16 | a);
    phase_orders[0] = passes * phase_keys[0].size();
    phase_orders[1] = passes * phase_keys[1].size();
    phase_orders[2] = grid_passes * phase_keys[2].size();
    orders = phase_orders[0] + phase_orders[1] + phase_orders[2];
  endfunction

  task setup_tables();
    sur_limit_info   limit = new();
    sur_account_info accounts[$];
    sur_symbol_info  symbols[$];
    bit [15:0]       group_ids[$];
    bit [511:0]      group_records[$];
    int              group_count;

    env.axil.max_delay = 0;
    env.axil.poll_gap  = 0;
    limit.id           = 1;
    limit.max_qty      = '1;
    limit.max_notional = '1;
    limit.max_buy      = '1;
    limit.max_sell     = '1;
    limit.credit       = '1;
    limit.max_position = 64'h7FFF_FFFF_FFFF_FFFF;
    limit.max_working  = '1;
    env.put_limit(limit);

    group_count = account_span + 1 < env.cfg.groups ? account_span + 1 : env.cfg.groups;
    for (int g = 0; g < group_count; g++) begin
      bit [511:0] record = '0;
      record[1:0]   = SUR_POLICY_REJECT_NEW;
      env.groups[g] = SUR_POLICY_REJECT_NEW;
      group_ids.push_back(16'(g));
      group_records.push_back(record);
    end
    env.axil.table_write_burst(SUR_TID_GROUP, group_ids, group_records, 1);

    for (int a = 1; a <= account_span; a++) begin
      sur_account_info info = new();
      info.id    = a;
      info.group = group_of(a);
      info.limit = 1;
      info.valid = 1'b1;
      accounts.push_back(info);
    end
    env.put_accounts(accounts);

    for (int s = 1; s <= symbol_span; s++) begin
      sur_symbol_info info = new();
      info.id        = s;
      info.collar    = 1000;
      info.ref_price = 100_000_000;
      symbols.push_back(info);
    end
    env.put_symbols(symbols);
    env.axil.poll_gap  = 2;
    env.axil.max_delay = 3;
    env.wait_quiet();
    $display("[%0d] %s: accounts 1 to %0d in groups of their own modulo %0d, symbols 1 to %0d written",
             env.vif.cycle, label, account_span, env.cfg.groups, symbol_span);
  endtask

  // Where the entries of each phase's pairs were placed, and the longest run of consecutive keys
  // whose sub-table 1 set lies in one bank
  function void report_placement();
    for (int p = 0; p < 3; p++) begin
      int in_sub1 = 0;
      int run     = 0;
      int longest = 0;
      int last_bank = -1;
      for (int i = 0; i < phase_keys[p].size(); i++) begin
        bit [27:0] pair = env.model.pos_key(16'(phase_keys[p][i] & 16'hFFFF), 16'(phase_keys[p][i] >> 16));
        int        set  = env.model.pos_set(pair, 1);
        int        bank = 0;
        for (int slice = 0; slice < 16; slice++)
          bank ^= (set >> (2 * slice)) & 3;
        run       = bank == last_bank ? run + 1 : 1;
        last_bank = bank;
        if (run > longest)
          longest = run;
        if (env.model.pos.exists(pair) && env.model.pos[pair].sub == 1)
          in_sub1++;
      end
      $display("%s phase %0d: %0d pairs, %0d of them placed in sub-table 1, up to %0d consecutive pairs on one bank of sub-table 1",
               label, p + 1, phase_keys[p].size(), in_sub1, longest);
    end
  endfunction

  // Past half the position ways a pair can find both its candidate sets full, as at the reduced
  // sizes where the run's 6,014 pairs meet 8,192 ways. POSITION_FULL is counted then and is no
  // error. Any other refusal is.
  function void check_refusals();
    bit pairs[int];
    bit crowded;
    foreach (phase_keys[p, i])
      pairs[phase_keys[p][i]] = 1'b1;
    crowded = 2 * pairs.size() > 2 * 4 * env.cfg.pos_sets;
    $display("%s: %0d pairs in %0d position ways", label, pairs.size(), 2 * 4 * env.cfg.pos_sets);
    for (int r = 1; r < 256; r++)
      if (env.sb.reason_seen[r] > 0) begin
        $display("%s: %0d orders refused with %s", label, env.sb.reason_seen[r], sur_reason_name(r));
        if (r != SUR_RSN_POSITION_FULL || !crowded)
          error($sformatf("%0d orders refused with %s", env.sb.reason_seen[r], sur_reason_name(r)));
      end
  endfunction

  // Every exposure and 16 positions of each phase through the control port, and every position
  // from the RAMs
  task read_back();
    env.check_exposures();
    foreach (phase_keys[p])
      for (int i = 0; i < phase_keys[p].size(); i += phase_keys[p].size() / 16)
        read_position(phase_keys[p][i] & 16'hFFFF, phase_keys[p][i] >> 16);
    sur_book_check::compare(env, label);
  endtask

  task send_phase(int phase, int rounds, ref int sent);
    for (int pass = 0; pass < rounds; pass++)
      for (int i = 0; i < phase_keys[phase].size(); i++) begin
        int              account = phase_keys[phase][i] & 16'hFFFF;
        int              symbol  = phase_keys[phase][i] >> 16;
        bit              sell    = (pass + i) % 2;
        sur_order_fields fields;
        progress(sent);
        while (env.drv.queued > 32)
          @(posedge env.vif.clk);
        fields = env.order(sent % 16, account, symbol, sell, 100, sell ? 101_000_000 : 99_000_000);
        expect_order(fields, -1, $sformatf("phase %0d, account %0d, symbol %0d", phase + 1, account, symbol));
        sent++;
      end
  endtask

  task body();
    int ref_symbols[$];
    int bounds[$];
    int sent;

    env.reset();
    env.wait_init();
    build_phases();
    setup_tables();

    // Every order is filled or refused by the exchange within a few slots. An order left working
    // would hold its index entry, and at the reduced sizes the index would fill up over the run.
    env.exch.delay_min         = 0;
    env.exch.delay_max         = 8;
    env.exch.fill_new_pct      = 100;
    env.exch.exch_reject_pct   = 3;
    env.exch.close_live        = 0;
    env.exch.fill_permille     = 300;
    env.exch.full_fill_pct     = 60;
    env.exch.unsol_pct         = 2;
    ref_symbols.push_back(1);

    bounds = '{0, phase_orders[0], phase_orders[0] + phase_orders[1], orders};
    start_traffic(1'b0, ref_symbols);
    dense.start(bounds);
    sent = 0;
    send_phase(0, passes, sent);
    send_phase(1, passes, sent);
    send_phase(2, grid_passes, sent);
    end_traffic();
    dense.stop();

    check_rate();
    for (int p = 0; p < 3; p++) begin
      $display("%s phase %0d (%s): %0d orders in %0d cycles, %0d ingress stalls with both outputs ready",
               label, p + 1, phase_names[p], phase_orders[p], dense.phase_cycles(p), dense.stalls[p]);
      $display("%s phase %0d: stall-request cycles by table:%s", label, p + 1, dense.table_line(p));
      if (dense.stalls[p] > 0) begin
        int    size = phase_keys[p].size();
        string line = "";
        for (int first = bounds[p]; first < bounds[p + 1]; first += size)
          line = {line, $sformatf(" %0d", dense.stalls_within(first, first + size))};
        $display("%s phase %0d: ingress stalls by pass:%s", label, p + 1, line);
      end
    end
    foreach (dense.stall_cycles[i])
      $display("%s: ingress stalled at %0d with both outputs ready", label, dense.stall_cycles[i]);
    if (dense.total() != env.mon.stalled)
      error($sformatf("the phases count %0d ingress stalls and the monitor %0d", dense.total(), env.mon.stalled));
    $display("%s: %0d orders, %0d accepted, %0d event beats, %0d cycles, %0d orders still working", label, orders,
             env.sb.reason_seen[SUR_RSN_NONE], env.exch.reports, cycles, env.model.index_map.size());
    report_placement();
    result($sformatf(" stalls_phase1=%0d stalls_phase2=%0d stalls_phase3=%0d", dense.stalls[0], dense.stalls[1],
                     dense.stalls[2]));

    check_refusals();
    read_back();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_dense_test(string name, sur_env env);
  case (name)
    "dense_traffic": begin
      sur_test_dense_traffic test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
