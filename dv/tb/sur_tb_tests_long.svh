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
//
// The watch also holds the exchange. From a TBL_CMD write until a status read shows BUSY clear,
// no new event beat is offered, so the event queue drains and the command launches in a free slot
// long before it could starve and take a packet's slot. The free slots of an interval that a hold
// touches, or in which a command launched, are counted apart: each carried an event, carried a
// command or was left for one.
class sur_slot_watch;
  sur_env         env;
  bit             active;

  // holds of the exchange
  bit [15:0]      write_addr;
  bit             aw_taken;
  bit             w_taken;
  bit [15:0]      read_addr;
  longint         hold_from[$];
  longint         hold_to[$];
  longint         holds;
  longint         stall_cycles[$];
  bit             stall_held[$];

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
  longint         held_intervals;
  longint         held_free;
  longint         held_carried;
  longint         command_slots;
  longint         commands_beside;
  longint         left_slots;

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
    held_intervals = 0;
    held_free      = 0;
    held_carried   = 0;
    command_slots  = 0;
    commands_beside = 0;
    left_slots     = 0;
    aw_taken       = 1'b0;
    w_taken        = 1'b0;
    hold_from.delete();
    hold_to.delete();
    holds = 0;
    stall_cycles.delete();
    stall_held.delete();
    env.exch.hold = 1'b0;
    active        = 1'b1;
    fork
      watch();
    join_none
  endtask

  // Traffic is over, so the exchange may answer what is left even with a command pending
  function void stop();
    active = 1'b0;
    unmatched += by_last.size();
    if (env.exch.hold)
      hold_to[$] = longint'(env.vif.cycle);
    env.exch.hold = 1'b0;
  endfunction

  // from the TBL_CMD write until a status read shows BUSY clear
  function void hold_exchange(longint cycle);
    if (env.vif.s_axil_awvalid === 1'b1 && env.vif.s_axil_awready === 1'b1) begin
      write_addr = env.vif.s_axil_awaddr;
      aw_taken   = 1'b1;
    end
    if (env.vif.s_axil_wvalid === 1'b1 && env.vif.s_axil_wready === 1'b1)
      w_taken = 1'b1;
    if (aw_taken && w_taken) begin
      if ({write_addr[15:2], 2'b00} == SUR_REG_TBL_CMD && !env.exch.hold) begin
        env.exch.hold = 1'b1;
        hold_from.push_back(cycle);
        hold_to.push_back(-1);
        holds++;
      end
      aw_taken = 1'b0;
      w_taken  = 1'b0;
    end

    if (env.vif.s_axil_arvalid === 1'b1 && env.vif.s_axil_arready === 1'b1)
      read_addr = env.vif.s_axil_araddr;
    if (env.vif.s_axil_rvalid === 1'b1 && env.vif.s_axil_rready === 1'b1 && env.exch.hold &&
        (({read_addr[15:2], 2'b00} == SUR_REG_TBL_STATUS && !env.vif.s_axil_rdata[SUR_TBL_ST_BUSY]) ||
         ({read_addr[15:2], 2'b00} == SUR_REG_STATUS && !env.vif.s_axil_rdata[SUR_STATUS_TBL_BUSY]))) begin
      env.exch.hold = 1'b0;
      hold_to[$]    = cycle;
    end
  endfunction

  // A beat released at the end of a hold launches a few cycles later, so the slots just after a
  // hold still count as held.
  function bit held(longint from, longint to);
    while (hold_to.size() > 1 && hold_to[0] >= 0 && hold_to[0] + 4 < from) begin
      void'(hold_from.pop_front());
      void'(hold_to.pop_front());
    end
    foreach (hold_from[i])
      if (hold_from[i] <= to && (hold_to[i] < 0 || hold_to[i] + 4 >= from))
        return 1'b1;
    return 1'b0;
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

    hold_exchange(cycle);
    if (env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready !== 1'b1 && env.vif.m_egr_tready === 1'b1 &&
        env.vif.m_rej_tready === 1'b1 && stall_cycles.size() < 10) begin
      stall_cycles.push_back(cycle);
      stall_held.push_back(env.exch.hold);
    end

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
    longint commands_in;
    longint open;
    bit     was_held;

    if (!have_first) begin
      events_rel  = longint'(16'(first.events - events_start));
      events_last = first.events;
      have_first  = 1'b1;
    end
    first_rel   = events_rel;
    events_rel += longint'(16'(second.events - events_last));
    events_last = second.events;
    launched    = events_rel - first_rel;
    commands_in = longint'(16'(second.control - first.control));
    was_held    = commands_in != 0 || held(first.launch + 1, second.launch - 1);
    intervals++;

    open = 0;
    for (longint cycle = first.launch + 1; cycle < second.launch; cycle++)
      case (slot_kind(cycle))
        0: begin
          open++;
          if (!was_held)
            free_slots++;
        end
        1: blocked_slots++;
        default: begin
          open++;
          if (!was_held)
            unsure_slots++;
        end
      endcase
    // A command may launch in a c6 kept from events for a record read, and an ACCOUNT, LIMIT,
    // GROUP or SYMBOL write beside an event, so more operations than free slots is no error.
    // Those commands are counted apart to keep the free slots of a held interval summing up.
    if (was_held) begin
      longint beside = launched + commands_in > open ? launched + commands_in - open : 0;
      if (beside > commands_in)
        beside = commands_in;
      held_intervals++;
      held_free       += open;
      held_carried    += launched;
      commands_beside += beside;
      command_slots   += commands_in - beside;
      left_slots      += open > launched + commands_in - beside ? open - launched - commands_in + beside : 0;
    end

    // A command launched between the two packets took a slot that the replay cannot place.
    if (commands_in != 0) begin
      with_commands++;
      return;
    end
    upper = replay(first_rel, first.launch + 1, second.launch - 1, 1, 1'b1);
    lower = replay(first_rel, first.launch + 1, second.launch - 1, 2, 1'b0);
    if (!was_held)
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

  function longint all_free();
    return free_slots + unsure_slots + held_free;
  endfunction

  function void report(string label);
    $display("%s slots: %0d intervals between packets, %0d free slots in all, %0d kept for a record read",
             label, intervals, all_free(), blocked_slots);
    $display("%s slots: away from table commands %0d free slots (%0d more after a faulty cancel or replace), %0d carried an event operation (%0.2f%%), an operation waited in %0d, %0d of them only one cycle",
             label, free_slots, unsure_slots, carried, share(), waiting, late);
    $display("%s slots: %0d holds of the exchange for a table command, %0d intervals held or with a command launched (%0d with a command), %0d free slots in them; %0d carried an event operation, %0d a table command, %0d were left for a command; %0d commands launched in a slot kept for a record read or beside an event",
             label, holds, held_intervals, with_commands, held_free, held_carried, command_slots, left_slots,
             commands_beside);
    foreach (stall_cycles[i])
      $display("%s: ingress stalled at %0d with both outputs ready, %s", label, stall_cycles[i],
               stall_held[i] ? "a table command pending" : "no table command pending");
  endfunction
endclass

// Shared steps of the long runs
virtual class sur_long_test extends sur_test;
  sur_slot_watch watch;
  int            orders;
  longint        started;
  longint        cycles;
  string         label;
  int            commands;

  function new(sur_env env, string label, int orders);
    super.new(env);
    this.label  = label;
    this.orders = orders;
    commands    = 0;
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
      error($sformatf("ingress stalled in %0d cycles while both outputs were ready, with %0d table commands sent",
                      env.mon.stalled, commands));
    if (env.sb.latency_count == 0 || env.sb.latency_min != SUR_VERDICT_CYCLE ||
        env.sb.latency_max != SUR_VERDICT_CYCLE)
      error($sformatf("verdict latency from %0d to %0d cycles", env.sb.latency_min, env.sb.latency_max));
    if (watch.unmatched > 0)
      error($sformatf("%0d verdicts or packets without a partner at c24", watch.unmatched));
  endtask

  task result(string extra = "");
    $display("RESULT %s orders=%0d packets=%0d accepted=%0d cycles=%0d events=%0d commands=%0d free_slots=%0d event_slots=%0d command_slots=%0d commands_beside=%0d left_slots=%0d share=%0.2f late=%0d stalls_ready=%0d latency_min=%0d latency_max=%0d%s",
             label, orders, env.sb.packets_seen, env.sb.reason_seen[SUR_RSN_NONE], cycles, env.exch.reports,
             commands, watch.all_free(), watch.carried + watch.held_carried, watch.command_slots, watch.commands_beside,
             watch.left_slots, watch.share(), watch.late, env.mon.stalled, env.sb.latency_min, env.sb.latency_max, extra);
  endtask

  // Exposure of every account and every position the model holds, read through the control port
  // one table command at a time and compared by the scoreboard
  task read_books();
    env.check_exposures();
    env.check_positions();
  endtask
endclass

// The random flow kept clear of a set of reserved table words, so that an error planted in one of
// them can only be found by the scrub. Every request is checked against the words it uses: the
// LOCK word of its account (which covers the ACCOUNT, EXPOSURE and BUCKET words of its 64
// accounts), its symbol, both index sets of its keys, both position sets and both wash sets.
class sur_long_traffic extends sur_traffic;
  bit held[int];
  int redrawn;

  function new(sur_env env, sur_test owner);
    super.new(env, owner);
    redrawn = 0;
  endfunction

  function void reserve(bit [3:0] table_id, int address);
    held[int'(table_id) << 16 | (address & 16'hFFFF)] = 1'b1;
  endfunction

  function bit reserved(bit [3:0] table_id, int address);
    return held.exists(int'(table_id) << 16 | (address & 16'hFFFF));
  endfunction

  function bit clear_of(sur_order_fields fields);
    bit [67:0] keys[$];
    bit [27:0] pair;
    bit [25:0] wash_pair;
    if (fields == null)
      return 1'b1;
    if (reserved(SUR_TID_LOCK, int'(fields.account) >> 6) || reserved(SUR_TID_SYMBOL, fields.symbol))
      return 1'b0;
    keys.push_back(env.model.index_key(fields.session, fields.clordid));
    if (fields.msg != SUR_MSG_NEW)
      keys.push_back(env.model.index_key(fields.session, fields.origid));
    pair      = env.model.pos_key(fields.account, fields.symbol);
    wash_pair = env.model.wash_key(12'(group_of(fields.account)), fields.symbol);
    for (int sub = 0; sub < 2; sub++) begin
      foreach (keys[k])
        if (reserved(SUR_TID_INDEX, sub << 15 | env.model.index_set(keys[k], sub)))
          return 1'b0;
      if (reserved(SUR_TID_POSITION, sub << 15 | env.model.pos_set(pair, sub)) ||
          reserved(SUR_TID_WASH, sub << 15 | env.model.wash_set(wash_pair, sub)))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // LOCATE reads only the pair's two position sets
  virtual function bit locate_clear(int account, int symbol);
    bit [27:0] pair = env.model.pos_key(account, symbol);
    for (int sub = 0; sub < 2; sub++)
      if (reserved(SUR_TID_POSITION, sub << 15 | env.model.pos_set(pair, sub)))
        return 1'b0;
    return 1'b1;
  endfunction

  // drawn again until clear, or null
  function sur_order_fields clear_new(int session);
    for (int tries = 0; tries < 16; tries++) begin
      sur_order_fields fields = random_new(session);
      if (clear_of(fields))
        return fields;
      redrawn++;
    end
    return null;
  endfunction

  function sur_order_fields clear_cancel(int session);
    for (int tries = 0; tries < 8; tries++) begin
      sur_order_fields fields = random_cancel(session);
      if (clear_of(fields))
        return fields;
      redrawn++;
    end
    return null;
  endfunction

  function sur_order_fields clear_replace(int session);
    for (int tries = 0; tries < 8; tries++) begin
      sur_order_fields fields = random_replace(session);
      if (clear_of(fields))
        return fields;
      redrawn++;
    end
    return null;
  endfunction

  // The faulty packets of sur_traffic. Only the good packet behind a truncated one reaches the
  // tables, so it is drawn clear.
  task send_faulty(int session);
    sur_order_fields fields;
    sur_stim         stim;
    int              kind;
    fields = clear_new(session);
    if (fields == null)
      fields = env.order(session, hot_account, hot_symbol, 1'b0, 1, 1);
    kind = $urandom_range(7);
    corrupt_seen[kind]++;
    case (kind)
      0: begin
        stim = owner.flipped(fields, $urandom_range(511), "bit flips");
        repeat ($urandom_range(2)) begin
          int bit_index = $urandom_range(511);
          stim.beats[bit_index / 256].data[bit_index % 256] ^= 1'b1;
        end
        stim.expect_reason = -1;
      end
      1: stim = owner.truncated(fields);
      2: begin
        env.send_stim(owner.truncated(fields, "truncated before a good packet"));
        fields = clear_new(session);
        if (fields == null)
          fields = clear_cancel(session);
        if (fields == null)
          return;
        stim = owner.good(fields, -1, "right after a truncated packet");
      end
      3: stim = owner.too_long(fields, $urandom_range(5, 3));
      4: stim = owner.flipped(fields, 480 + $urandom_range(31), "bad CRC");
      5: begin
        illegal_field(fields);
        stim = owner.good(fields, -1, "illegal field");
      end
      6: stim = owner.tuser_bad(fields, $urandom_range(2));
      default: stim = owner.wrong_seq(fields, $urandom_range(1) ? int'($urandom_range(5, 1)) : -int'($urandom_range(3, 1)));
    endcase
    env.send_stim(stim);
  endtask

  task run_clear(int count);
    for (int i = 0; i < count; i++) begin
      int              session = $urandom_range(15);
      int              roll    = $urandom_range(99);
      sur_order_fields fields;
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      if (roll < corrupt_pct) begin
        send_faulty(session);
        continue;
      end
      fields = null;
      if (roll < corrupt_pct + cancel_pct)
        fields = clear_cancel(session);
      else if (roll < corrupt_pct + cancel_pct + replace_pct)
        fields = clear_replace(session);
      if (fields == null)
        fields = clear_new(session);
      if (fields == null)
        fields = clear_cancel(session);
      if (fields != null)
        env.send(fields);
    end
  endtask
endclass

// A single-bit error planted for the scrub
class sur_long_plant;
  bit [3:0]  table_id;
  bit [15:0] address;
  int        round;
  longint    planted;
  longint    found;
endclass

function automatic string sur_table_name(bit [3:0] table_id);
  case (table_id)
    SUR_TID_ACCOUNT:  return "ACCOUNT";
    SUR_TID_LIMIT:    return "LIMIT";
    SUR_TID_GROUP:    return "GROUP";
    SUR_TID_SYMBOL:   return "SYMBOL";
    SUR_TID_LOCK:     return "LOCK";
    SUR_TID_EXPOSURE: return "EXPOSURE";
    SUR_TID_POSITION: return "POSITION";
    SUR_TID_ORDER:    return "ORDER";
    SUR_TID_INDEX:    return "INDEX";
    SUR_TID_FREE:     return "FREE";
    SUR_TID_WASH:     return "WASH";
    SUR_TID_BUCKET:   return "BUCKET";
    SUR_TID_EXECID:   return "EXECID";
    SUR_TID_WASH_LOC: return "WASH_LOC";
    default:          return $sformatf("table %0d", table_id);
  endcase
endfunction

// The target run. 100,000 packets from 16 sessions, 5% corrupted, in four quarters (spread keys,
// the hot share, every new order hot, the hot share again), with the exchange answering in every
// free slot and noise on. The scrub runs throughout. Early in each quarter a single-bit error
// goes into a reserved word of every table that the traffic can keep clear of. ORDER,
// WASH_LOC and the free list hold no such word, because the run takes every handle and noise
// names any of them, so their errors go in before the traffic with the gate quiet.
class sur_test_long extends sur_long_test;
  sur_long_traffic traffic;
  int              hot_pct;
  bit [19:0]       round_words[4][$];
  sur_long_plant   plants[$];
  sur_long_plant   by_word[int];
  sur_long_plant   found_order[$];
  int              settled;
  bit [31:0]       passes_at[5];

  function new(sur_env env);
    super.new(env, "long", 100000);
    hot_pct = 20;
    settled = 0;
    void'($value$plusargs("hot_pct=%d", hot_pct));
  endfunction

  function void add_word(int round, bit [3:0] table_id, int address);
    round_words[round].push_back({table_id, 16'(address)});
    traffic.reserve(table_id, address);
  endfunction

  // Four words of each table, one for each quarter, away from the keys of the set-up and of the
  // hot pair, and from the words that a zeroed order record names (account 0, symbol 0 and WASH
  // set 0), which noise on a handle never used reaches
  function void pick_words();
    int        lock_words[$];
    int        spare_symbols[$];
    bit        used_lock[int];
    bit        used_symbol[int];
    bit [27:0] hot_pair  = env.model.pos_key(traffic.hot_account, traffic.hot_symbol);
    bit [27:0] zero_pair = env.model.pos_key(0, 0);
    bit [25:0] hot_wash  = env.model.wash_key(12'(traffic.group_of(traffic.hot_account)), traffic.hot_symbol);
    bit [25:0] zero_wash = env.model.wash_key(0, 0);

    foreach (traffic.account_ids[i])
      used_lock[traffic.account_ids[i] >> 6] = 1'b1;
    foreach (traffic.symbol_ids[i])
      used_symbol[traffic.symbol_ids[i]] = 1'b1;
    for (int word = env.cfg.accounts / 64 - 1; word > 0 && lock_words.size() < 4; word--)
      if (!used_lock.exists(word))
        lock_words.push_back(word);
    for (int symbol = env.cfg.symbols - 1; symbol > 0 && spare_symbols.size() < 4; symbol--)
      if (!used_symbol.exists(symbol))
        spare_symbols.push_back(symbol);
    if (lock_words.size() < 4 || spare_symbols.size() < 4) begin
      error($sformatf("only %0d free LOCK words and %0d free symbols for the planted errors", lock_words.size(),
                      spare_symbols.size()));
      return;
    end

    for (int round = 0; round < 4; round++) begin
      int account = 64 * lock_words[round] + 5;
      add_word(round, SUR_TID_ACCOUNT, account);
      add_word(round, SUR_TID_LOCK, lock_words[round]);
      add_word(round, SUR_TID_EXPOSURE, account + 1);
      add_word(round, SUR_TID_BUCKET, account + 2);
      add_word(round, SUR_TID_LIMIT, env.cfg.limits - 1 - round);
      add_word(round, SUR_TID_GROUP, env.cfg.groups - 1 - round);
      add_word(round, SUR_TID_SYMBOL, spare_symbols[round]);
      add_word(round, SUR_TID_EXECID, SUR_EXECID_SETS - 1 - round);
      env.exch.exec_skip[SUR_EXECID_SETS - 1 - round] = 1'b1;
    end
    for (int sub = 0; sub < 2; sub++) begin
      int round = 0;
      for (int set = env.cfg.index_sets - 1; round < 4; set--, round++)
        add_word(round, SUR_TID_INDEX, sub << 15 | set);
      round = 0;
      for (int set = env.cfg.pos_sets - 1; round < 4; set--)
        if (set != env.model.pos_set(hot_pair, sub) && set != env.model.pos_set(zero_pair, sub)) begin
          add_word(round, SUR_TID_POSITION, sub << 15 | set);
          round++;
        end
      round = 0;
      for (int set = env.cfg.wash_sets - 1; round < 4; set--)
        if (set != env.model.wash_set(hot_wash, sub) && set != env.model.wash_set(zero_wash, sub)) begin
          add_word(round, SUR_TID_WASH, sub << 15 | set);
          round++;
        end
    end
  endfunction

  task plant(int round, bit [3:0] table_id, bit [15:0] address);
    sur_long_plant word = new();
    bit            ok;
    int            bits;
    word.table_id = table_id;
    word.address  = address;
    word.round    = round;
    word.planted  = longint'(env.vif.cycle);
    word.found    = -1;
    env.inject_mem(table_id, address, 3, -1, ok, bits);
    if (!ok) begin
      error($sformatf("no RAM path for %s, so its scrub is not checked", sur_table_name(table_id)));
      return;
    end
    env.model.inject(table_id, address, 1);
    env.sb.expect_memory_beat(env.model.memory_beat(1'b0, table_id, address, '0));
    plants.push_back(word);
    by_word[{table_id, address}] = word;
  endtask

  task plant_round(int round);
    for (int i = 0; i < round_words[round].size(); i++)
      plant(round, round_words[round][i][19:16], round_words[round][i][15:0]);
    $display("[%0d] %s: %0d single-bit errors planted for quarter %0d", env.vif.cycle, label,
             round_words[round].size(), round);
  endtask

  // single-bit notices of the planted words, by the cycle they leave
  task watch_findings();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.m_rej_tvalid === 1'b1 && env.vif.m_rej_tready === 1'b1 &&
          env.vif.m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_NOTICE &&
          env.vif.m_rej_tdata[SUR_R_REASON +: 8] == SUR_RSN_ECC_SINGLE) begin
        bit [19:0] word = env.vif.m_rej_tdata[SUR_R_DETAIL +: 20];
        if (by_word.exists(word) && by_word[word].found < 0) begin
          by_word[word].found = longint'(env.vif.cycle);
          found_order.push_back(by_word[word]);
        end
      end
    end
  endtask

  // The model learns of each finding in the order the notices left, so that it captures the
  // first in ERR_INFO
  function void settle_found();
    for (; settled < found_order.size(); settled++)
      env.model.scrub_finding(found_order[settled].table_id, found_order[settled].address, 1'b0);
  endfunction

  function int unfound();
    int count = 0;
    foreach (plants[i])
      if (plants[i].found < 0)
        count++;
    return count;
  endfunction

  task wait_found(longint limit, string what);
    longint started = longint'(env.vif.cycle);
    while (unfound() > 0 && longint'(env.vif.cycle) - started < limit)
      repeat (64) @(posedge env.vif.clk);
    if (unfound() > 0)
      error($sformatf("%0d planted errors not found %0d cycles %s", unfound(), limit, what));
  endtask

  function int quarter_of(longint cycle, longint quarter_start[5]);
    for (int q = 3; q >= 0; q--)
      if (cycle >= quarter_start[q])
        return q;
    return -1;
  endfunction

  // A handle and a free-list entry for the errors of ORDER, WASH_LOC and the free list. One order
  // stays and takes handle 0, which the exchange model reads as none, and eight orders filled in
  // full put their handles on the free list.
  task plant_at_rest();
    sur_symbol_info info = env.symbols[traffic.hot_symbol];
    int             lot  = int'(sur_lot_size(info.lot));
    int             bits;
    env.send(env.order(1, traffic.hot_account, traffic.hot_symbol, info.sell_only, lot, longint'(info.ref_price)));
    for (int i = 0; i < 8; i++) begin
      sur_order_fields filled = env.order(0, traffic.hot_account, traffic.hot_symbol, info.sell_only, lot,
                                          longint'(info.ref_price));
      bit [31:0]       token;
      env.send(filled);
      env.exch.wait_token(0, filled.clordid, token);
      if (token == '0)
        error("no token for an order to be filled");
      else
        env.exch.fill(token, lot, longint'(info.ref_price));
    end
    env.wait_quiet();

    // The walks start at address 0 when the scrub is enabled, and handle 1,000 is well ahead
    env.set_scrub(1'b1);
    plant(-1, SUR_TID_ORDER, 16'd1000);
    plant(-1, SUR_TID_WASH_LOC, 16'd1000);
    env.mem_bits(SUR_TID_FREE, bits);
    if (bits == 0)
      error("no RAM path for the free list");
    else
      plant(-1, SUR_TID_FREE, 16'd2);
    wait_found(100_000, "at rest");
    env.wait_quiet();
    settle_found();
  endtask

  task report_scrub(longint quarter_start[5]);
    $display("%s scrub: SCRUB_PASSES %0d at the start of the traffic, %0d %0d %0d %0d after each quarter", label,
             passes_at[0], passes_at[1], passes_at[2], passes_at[3], passes_at[4]);
    foreach (plants[i]) begin
      sur_long_plant word = plants[i];
      int            quarter = word.found < 0 ? -1 : quarter_of(word.found, quarter_start);
      string         when;
      if (word.found < 0)
        when = "not found";
      else if (word.found >= quarter_start[4])
        when = $sformatf("found at %0d, %0d cycles later, after the traffic", word.found, word.found - word.planted);
      else if (quarter >= 0)
        when = $sformatf("found at %0d, %0d cycles later, in quarter %0d", word.found, word.found - word.planted,
                         quarter);
      else
        when = $sformatf("found at %0d, %0d cycles later, before the traffic", word.found,
                         word.found - word.planted);
      $display("%s scrub: %s 0x%04h planted at %0d%s, %s", label, sur_table_name(word.table_id), word.address,
               word.planted, word.round < 0 ? " at rest" : $sformatf(" in quarter %0d", word.round), when);
    end
  endtask

  task body();
    int     symbols[$];
    longint quarter_start[5];
    bit     ok;

    traffic = new(env, this);
    env.reset();
    env.wait_init();
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    traffic.setup(64, 64, 16, 512);
    traffic.control = 1'b0;
    foreach (traffic.symbol_ids[i])
      if (env.symbols[traffic.symbol_ids[i]].ref_valid)
        symbols.push_back(traffic.symbol_ids[i]);
    pick_words();
    env.wait_quiet();
    fork
      watch_findings();
    join_none
    plant_at_rest();

    env.exch.fill_permille = 200;
    start_traffic(1'b1, symbols);
    env.scrub_passes(passes_at[0], ok);
    commands = -traffic.locates_sent;
    fork
      traffic.locate_loop(4000);
    join_none

    // The exchange closes orders, so the cap of requests per group and symbol is cleared every
    // 2,000 packets. The errors of a quarter go in after its first 2,000 packets.
    for (int quarter = 0; quarter < 4; quarter++) begin
      int count = quarter < 3 ? orders / 4 : orders - 3 * (orders / 4);
      quarter_start[quarter] = longint'(env.vif.cycle);
      traffic.hot_pct = quarter == 0 ? 0 : quarter == 2 ? 100 : hot_pct;
      for (int done = 0; done < count; done += 2000) begin
        if (done == (count > 2000 ? 2000 : 0))
          plant_round(quarter);
        traffic.pair_count.delete();
        traffic.run_clear(count - done < 2000 ? count - done : 2000);
      end
      env.scrub_passes(passes_at[quarter + 1], ok);
      $display("[%0d] %s: quarter %0d sent, %0d event beats so far, SCRUB_PASSES %0d", env.vif.cycle, label,
               quarter, env.exch.reports, passes_at[quarter + 1]);
    end
    traffic.locating = 1'b0;
    commands += traffic.locates_sent;
    end_traffic();
    quarter_start[4] = started + cycles;
    traffic.report();
    $display("%s: %0d requests drawn again to keep clear of the planted words", label, traffic.redrawn);
    check_rate();

    // The words still waiting are found at rest, each within one walk of its table
    wait_found(150_000, "after the traffic");
    env.set_scrub(1'b0);
    report_scrub(quarter_start);
    env.wait_cycles(400);
    settle_found();
    if (env.sb.unmatched_memory_beats() > 0)
      error($sformatf("%0d memory-error beats that the model does not expect", env.sb.unmatched_memory_beats()));
    result($sformatf(" locates=%0d shorts=%0d scrub_passes=%0d planted=%0d found=%0d found_in_traffic=%0d", commands,
                     env.model.shorts_accepted, passes_at[4] - passes_at[0], plants.size(), plants.size() - unfound(),
                     found_in_traffic(quarter_start)));
    env.axil.check_reg(SUR_REG_NOTICE_DROPS, "NOTICE_DROPS");
    sur_book_check::compare(env, label);
    env.check_registers();
  endtask

  function int found_in_traffic(longint quarter_start[5]);
    int count = 0;
    foreach (plants[i])
      if (plants[i].found >= quarter_start[0] && plants[i].found < quarter_start[4])
        count++;
    return count;
  endfunction
endclass

// Every order on one account and one symbol, buys below sells so that none crosses, with the
// exchange filling most orders at once so that the 16 slots of each side keep turning over
class sur_test_long_hot extends sur_long_test;
  localparam int ACCOUNT = 7;
  localparam int SYMBOL  = 300;

  int cancel_pct;
  int replace_pct;
  int short_pct;
  bit locating;
  int locates;

  function new(sur_env env);
    super.new(env, "long_hot", 100000);
    cancel_pct  = 5;
    replace_pct = 5;
    short_pct   = 30;
    locates     = 0;
  endfunction

  // Grants and cuts of the hot pair's locate while the orders flow
  task locate_loop();
    sur_cmd cmd;
    longint delta;
    while (locating) begin
      repeat ($urandom_range(4000, 2000)) @(posedge env.vif.clk);
      if (!locating)
        break;
      delta = $urandom_range(99) < 75 ? longint'($urandom_range(20000, 100)) : -longint'($urandom_range(5000, 100));
      commands++;
      locates++;
      env.locate(ACCOUNT, SYMBOL, delta, cmd);
    end
  endtask

  function longint price_of(bit sell);
    longint offset = 1000 * longint'($urandom_range(100, 1));
    return sell ? 100_000_000 + offset : 100_000_000 - offset;
  endfunction

  task body();
    sur_limit_info   limit = new();
    sur_order_fields recent[$];
    int              symbols[$];
    sur_cmd          cmd;
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    env.put_group(1, SUR_POLICY_REJECT_NEW);
    limit.max_position = 64'd1_000_000_000_000;
    env.simple_account(ACCOUNT, 1, 1, limit);
    env.simple_symbol(SYMBOL, 0, 0, 100_000_000, 1000);
    env.locate(ACCOUNT, SYMBOL, 200_000, cmd);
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
    locating = 1'b1;
    fork
      locate_loop();
    join_none

    for (int i = 0; i < orders; i++) begin
      int              session = $urandom_range(15);
      int              roll    = $urandom_range(99);
      sur_order_fields fields;
      progress(i);
      while (env.drv.queued > 32)
        @(posedge env.vif.clk);
      // the long-sale rule on the account for the third quarter
      if (i == orders / 2 || i == 3 * orders / 4) begin
        sur_account_info info = env.accounts[ACCOUNT];
        info.long_sale = i == orders / 2;
        commands++;
        env.put_account(info);
      end
      if (roll < cancel_pct && recent.size() > 0) begin
        fields = env.cancel_of(recent[$urandom_range(recent.size() - 1)]);
      end else if (roll < cancel_pct + replace_pct && recent.size() > 0) begin
        sur_order_fields target = recent[$urandom_range(recent.size() - 1)];
        fields = env.replace_of(target, 100 * $urandom_range(10, 1), price_of(target.side != SUR_SIDE_BUY));
      end else begin
        bit sell = $urandom_range(1);
        fields = env.order(session, ACCOUNT, SYMBOL, sell, 100 * $urandom_range(10, 1), price_of(sell));
        if (sell && $urandom_range(99) < short_pct)
          fields.side = SUR_SIDE_SHORT;
      end
      env.send(fields);
      if (fields.msg != SUR_MSG_CANCEL) begin
        recent.push_back(fields);
        if (recent.size() > 64)
          void'(recent.pop_front());
      end
    end
    locating = 1'b0;
    end_traffic();
    check_rate();
    $display("%s: %0d of %0d packets accepted, %0d WASH_SIDE_FULL", label, env.sb.reason_seen[SUR_RSN_NONE],
             env.sb.packets_seen, env.sb.reason_seen[SUR_RSN_WASH_SIDE_FULL]);
    $display("%s: LOCATE commands %0d under traffic, short sales forwarded %0d", label, locates,
             env.model.shorts_accepted);
    if (env.sb.reason_seen[SUR_RSN_NONE] < orders / 2)
      error($sformatf("only %0d of %0d packets accepted", env.sb.reason_seen[SUR_RSN_NONE], orders));
    result($sformatf(" locates=%0d shorts=%0d", locates, env.model.shorts_accepted));
    read_books();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_long_test(string name, sur_env env);
  case (name)
    "long": begin
      sur_test_long test = new(env);
      return test;
    end
    "long_hot": begin
      sur_test_long_hot test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
