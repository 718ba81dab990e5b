// Top-level test of an index key used again right after the close of its order
`ifndef SUR_TB_TESTS_M2_SVH
`define SUR_TB_TESTS_M2_SVH

// One close and the new order that follows it
class sur_reuse_try;
  int              variant;
  int              kind;
  int              distance;
  int              close_op;
  int              evt_mark;
  int              ord_mark;
  string           what;
  sur_order_fields next;
endclass

// Every kind of close, each followed 1 to 12 slots after its launch by a new order with the
// key it frees, first in buckets with room and then in a full bucket pair
class sur_test_close_reuse extends sur_evt_test;
  localparam int KINDS     = 5;
  localparam int DISTANCES = 12;
  localparam int ACCOUNT   = 11;
  localparam int SESSION   = ACCOUNT % 16;
  localparam int RESIDENTS = 7;
  localparam int PAIRS     = 4;
  localparam int FILL      = 0;
  localparam int CANCEL    = 1;
  localparam int REJECT    = 2;
  localparam int UNSOL     = 3;
  localparam int REPLACE   = 4;

  string     kind_name[KINDS] = '{"FILL", "CANCEL_ACK", "EXCH_REJECT", "UNSOL_CANCEL", "REPLACE_ACK"};
  string     variant_name[3] = '{"room", "full pair, same key", "full pair, other key"};
  int        covered[3][KINDS][DISTANCES + 1];
  longint    tlast_cycles[$];
  int        symbol_turn;
  int        pairs[PAIRS][2];
  bit [63:0] pools[PAIRS][$];
  // cycles from the acceptance of an event beat to its launch, found by calibrate()
  int        event_latency;

  function new(sur_env env);
    super.new(env);
    symbol_turn   = 0;
    event_latency = 2;
    foreach (pairs[p])
      pairs[p] = '{-1, -1};
  endfunction

  task watch_tlast();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready === 1'b1 &&
          env.vif.s_ord_tlast === 1'b1)
        tlast_cycles.push_back(longint'(env.vif.cycle));
    end
  endtask

  // buys of one account, spread over the symbols so that no wash side fills up
  function sur_order_fields next_buy(bit [63:0] id = 0);
    sur_order_fields fields;
    symbol_turn = (symbol_turn + 1) % 16;
    fields = buy(ACCOUNT, 400 + symbol_turn);
    if (id != 0)
      fields.clordid = id;
    return fields;
  endfunction

  // both candidate buckets among those the full pairs fill
  function bit in_pairs(sur_order_fields fields);
    bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
    bit        hit[2];
    hit = '{1'b0, 1'b0};
    for (int p = 0; p < PAIRS; p++)
      for (int sub = 0; sub < 2; sub++)
        if (env.model.index_set(key, sub) == pairs[p][sub])
          hit[sub] = 1'b1;
    return hit[0] && hit[1];
  endfunction

  function sur_evt_order tracked(sur_order_fields fields, string what);
    bit [67:0] key = env.model.index_key(fields.session, fields.clordid);
    if (!env.model.index_map.exists(key)) begin
      error($sformatf("%s: the model holds no order with ID 0x%0h", what, fields.clordid));
      return null;
    end
    tracked = new();
    tracked.fields = fields;
    tracked.token  = env.model.token_of(env.model.index_map[key]);
  endfunction

  // pacing without the long tail of wait_quiet

  task verdicts();
    int waited = 0;
    while (!(env.drv.idle() && env.sb.pending_verdicts() == 0 && env.mon.current == null) && waited < 5000) begin
      @(posedge env.vif.clk);
      waited++;
    end
    if (waited >= 5000)
      error("verdicts still missing after 5000 cycles");
    env.wait_cycles(2);
  endtask

  task launched();
    events_taken();
    env.wait_cycles(8);
  endtask

  // The close beat and the new order, with the order's last beat taken gap cycles after the
  // close beat (gap may be 0)
  task pair_up(bit [255:0] close, sur_order_fields next, int gap, int reason, string what);
    if (gap >= 1) begin
      post(close);
      env.wait_cycles(gap - 1);
      expect_order(next, reason, what);
    end else begin
      expect_order(next, reason, what);
      env.wait_cycles(1);
      post(close);
    end
  endtask

  // The gate gives no launch cycle of an event at its ports. The stamp of an order whose last
  // beat follows a reference price by 0 to 4 cycles shows the first gap at which the event
  // launched ahead of it, and that fixes the latency for the quiet gate.
  task calibrate();
    sur_order_fields orders[$];
    int              first;
    first = -1;
    for (int gap = 0; gap <= 4; gap++) begin
      sur_order_fields fields = next_buy();
      int              ops_before;
      longint          stamp;
      events_taken();
      verdicts();
      ops_before = env.sb.evt_ops_accepted;
      pair_up(ref_price(430, 10_000_000), fields, gap, SUR_RSN_NONE, $sformatf("order %0d cycles after an event", gap));
      verdicts();
      orders.push_back(fields);
      stamp = stamp_of(fields);
      if (stamp < 0)
        error("calibration: no verdict seen");
      else if (stamp[15:0] > 16'(ops_before) && first < 0)
        first = gap;
      else if (stamp[15:0] <= 16'(ops_before) && first >= 0)
        error($sformatf("calibration: an event %0d cycles ahead is not counted, one %0d ahead is", gap, first));
    end
    if (first < 0) begin
      error("calibration: no event launched ahead of an order whose last beat came 4 cycles later");
    end else begin
      // counted when accept + latency < c0 + 2
      event_latency = first + 1;
      $display("[%0d] an event launches %0d cycles after its beat is taken", env.vif.cycle, event_latency);
    end
    foreach (orders[i])
      retire(tracked(orders[i], "calibration order"));
    launched();
  endtask

  function bit [255:0] close_beat(int kind, sur_evt_order target, sur_evt_order replacement);
    case (kind)
      FILL:    return fill(target, 100, 0);
      CANCEL:  return report(SUR_EV_CANCEL_ACK, target, 0);
      REJECT:  return report(SUR_EV_EXCH_REJECT, target, 0);
      UNSOL:   return report(SUR_EV_UNSOL_CANCEL, target, 0);
      default: return replace_ack(target, replacement, 100);
    endcase
  endfunction

  // the request that puts an acked order into CANCEL_SENT or REPLACE_SENT
  function sur_order_fields request_of(int kind, sur_evt_order target);
    sur_order_fields request;
    if (kind == CANCEL)
      return env.cancel_of(target.fields);
    // the replacement must find room outside the full pairs
    do
      request = env.replace_of(target.fields, 100, 10_010_000);
    while (in_pairs(request));
    return request;
  endfunction

  // The close and the new order, with the order launched the given number of slots after the
  // close, and a key of a full pair right behind it. We return once the last packet has
  // launched, so that the launch of the next close cannot collide with one of them.
  task launch_reuse(sur_reuse_try attempt, bit [255:0] close, sur_order_fields full = null);
    attempt.close_op = env.sb.evt_ops_accepted;
    attempt.evt_mark = evt_cycles.size();
    attempt.ord_mark = tlast_cycles.size();
    // launch of the close at A + latency, of the order at C + 2
    pair_up(close, attempt.next, attempt.distance + event_latency - 2, SUR_RSN_NONE, attempt.what);
    if (full != null)
      expect_order(full, SUR_RSN_INDEX_FULL, {attempt.what, ", then a key that finds the pair full again"});
    while (!env.drv.idle())
      @(posedge env.vif.clk);
    env.wait_cycles(4);
  endtask

  // After the verdicts: the distance seen at the ports, a stamp that counts the close, and the
  // key live again
  function sur_evt_order check_reuse(sur_reuse_try attempt);
    longint stamp;
    if (evt_cycles.size() <= attempt.evt_mark || tlast_cycles.size() <= attempt.ord_mark) begin
      error($sformatf("%s: close beat or order not seen at the ports", attempt.what));
    end else begin
      int seen = int'(tlast_cycles[attempt.ord_mark] + 2 - evt_cycles[attempt.evt_mark] - event_latency);
      if (seen != attempt.distance)
        error($sformatf("%s: the order launched %0d slots after the close", attempt.what, seen));
      else
        covered[attempt.variant][attempt.kind][attempt.distance]++;
    end
    stamp = stamp_of(attempt.next);
    if (stamp < 0)
      error($sformatf("%s: no verdict seen", attempt.what));
    else if (stamp[15:0] <= 16'(attempt.close_op))
      error($sformatf("%s: stamp 0x%08h does not count the close (operation %0d)", attempt.what, stamp,
                      attempt.close_op));
    return tracked(attempt.next, attempt.what);
  endfunction

  function sur_reuse_try attempt_of(int variant, int kind, int distance, sur_order_fields next);
    sur_reuse_try attempt = new();
    attempt.variant  = variant;
    attempt.kind     = kind;
    attempt.distance = distance;
    attempt.next     = next;
    attempt.what     = $sformatf("%s, new order %0d slots after the %s", variant_name[variant], distance,
                                 kind_name[kind]);
    return attempt;
  endfunction

  // The record of the new order, compared with the model by the scoreboard, at the shortest
  // distance and at the edge of the forwarding window
  task read_record(sur_evt_order order, int distance);
    sur_cmd cmd;
    if (order != null && (distance == 1 || distance >= 11))
      env.table_read(SUR_TID_ORDER, order.handle(), cmd);
  endtask

  task retire(sur_evt_order order);
    if (order != null)
      post(report(SUR_EV_UNSOL_CANCEL, order, 0));
  endtask

  // Orders brought to the state from which the kind closes them, all together
  task prepare(int kind, sur_order_fields fields[$], output sur_evt_order targets[$],
               output sur_evt_order replacements[$], input sur_order_fields full[$]);
    sur_order_fields requests[$];
    targets.delete();
    replacements.delete();
    foreach (fields[i])
      expect_order(fields[i], SUR_RSN_NONE, $sformatf("order to close by %s", kind_name[kind]));
    verdicts();
    foreach (fields[i])
      targets.push_back(tracked(fields[i], "order to close"));
    if (kind != REJECT) begin
      foreach (targets[i])
        if (targets[i] != null)
          post(report(SUR_EV_ACK, targets[i], 100));
      launched();
    end
    foreach (targets[i])
      if ((kind == CANCEL || kind == REPLACE) && targets[i] != null) begin
        requests.push_back(request_of(kind, targets[i]));
        expect_order(requests[$], SUR_RSN_NONE, kind == CANCEL ? "cancel" : "replace");
      end
    foreach (full[i])
      expect_order(full[i], SUR_RSN_INDEX_FULL, "key of a full pair before the close");
    verdicts();
    if (kind == REPLACE)
      foreach (requests[i])
        replacements.push_back(tracked(requests[i], "replacement"));
  endtask

  // Twelve orders per kind brought to their state together, then closed one at a time, each
  // followed by its key at the next distance
  task with_room();
    for (int kind = 0; kind < KINDS; kind++) begin
      sur_order_fields fields[$];
      sur_order_fields none[$];
      sur_evt_order    targets[$];
      sur_evt_order    replacements[$];
      sur_reuse_try    attempts[$];

      for (int i = 0; i < DISTANCES; i++)
        fields.push_back(next_buy());
      prepare(kind, fields, targets, replacements, none);
      for (int distance = 1; distance <= DISTANCES; distance++) begin
        int i = distance - 1;
        if (targets[i] == null || (kind == REPLACE && (i >= replacements.size() || replacements[i] == null)))
          continue;
        attempts.push_back(attempt_of(0, kind, distance, next_buy(targets[i].fields.clordid)));
        launch_reuse(attempts[$], close_beat(kind, targets[i], kind == REPLACE ? replacements[i] : null));
      end
      verdicts();
      foreach (attempts[i]) begin
        sur_evt_order order = check_reuse(attempts[i]);
        read_record(order, attempts[i].distance);
        retire(order);
      end
      foreach (replacements[i])
        retire(replacements[i]);
      launched();
    end
    expect_none("keys reused in buckets with room");
  endtask

  // Index keys of the session in PAIRS bucket pairs that share no bucket, enough for the
  // residents and three more in each
  function void find_pairs();
    bit [63:0] keys[int][$];
    bit        used[2][int];
    int        found;
    found = 0;
    for (bit [63:0] id = 64'hC105_E000; found < PAIRS && id < 64'hC106_E000; id++) begin
      bit [67:0] key = env.model.index_key(SESSION, id);
      int        s0  = env.model.index_set(key, 0);
      int        s1  = env.model.index_set(key, 1);
      if (used[0].exists(s0) || used[1].exists(s1))
        continue;
      keys[s0 * 65536 + s1].push_back(id);
      if (keys[s0 * 65536 + s1].size() == RESIDENTS + 3) begin
        pairs[found] = '{s0, s1};
        pools[found] = keys[s0 * 65536 + s1];
        used[0][s0]  = 1'b1;
        used[1][s1]  = 1'b1;
        found++;
      end
    end
    if (found < PAIRS)
      error($sformatf("found only %0d bucket pairs with %0d keys", found, RESIDENTS + 3));
  endfunction

  // Seven keys of each pair stay live. Each round places the eighth key of every pair, closes
  // it, and sends the same key or another key of the pair after the close, with a third key
  // right behind that must find the pair full again.
  task full_pair();
    find_pairs();
    for (int p = 0; p < PAIRS; p++) begin
      $display("[%0d] keys of session %0d in index buckets %0d and %0d: 0x%0h and %0d more", env.vif.cycle,
               SESSION, pairs[p][0], pairs[p][1], pools[p][0], pools[p].size() - 1);
      for (int i = 0; i < RESIDENTS; i++)
        expect_order(next_buy(pools[p].pop_front()), SUR_RSN_NONE, "resident of a full pair");
    end
    verdicts();

    for (int variant = 1; variant <= 2; variant++)
      for (int kind = 0; kind < KINDS; kind++)
        for (int first = 1; first <= DISTANCES; first += PAIRS) begin
          sur_order_fields fields[$];
          sur_order_fields full[$];
          sur_evt_order    targets[$];
          sur_evt_order    replacements[$];
          sur_reuse_try    attempts[PAIRS];
          bit [63:0]       target_ids[PAIRS];

          for (int p = 0; p < PAIRS; p++) begin
            attempts[p]   = null;
            target_ids[p] = pools[p].pop_front();
            fields.push_back(next_buy(target_ids[p]));
            full.push_back(next_buy(pools[p][0]));
          end
          prepare(kind, fields, targets, replacements, full);
          for (int p = 0; p < PAIRS; p++) begin
            sur_order_fields next;
            if (targets[p] == null || (kind == REPLACE && (p >= replacements.size() || replacements[p] == null)))
              continue;
            if (variant == 1) begin
              next = next_buy(target_ids[p]);
            end else begin
              next = next_buy(pools[p].pop_front());
              pools[p].push_back(target_ids[p]);
            end
            attempts[p] = attempt_of(variant, kind, first + p, next);
            launch_reuse(attempts[p], close_beat(kind, targets[p], kind == REPLACE ? replacements[p] : null),
                         next_buy(pools[p][0]));
          end
          verdicts();
          for (int p = 0; p < PAIRS; p++)
            if (attempts[p] != null) begin
              sur_evt_order order = check_reuse(attempts[p]);
              if (variant == 2)
                read_record(order, attempts[p].distance);
              retire(order);
              pools[p].push_back(attempts[p].next.clordid);
            end
          foreach (replacements[i])
            retire(replacements[i]);
          launched();
        end
    expect_none("keys reused in a full pair");
  endtask

  task body();
    env.reset();
    env.wait_init();
    evt_setup(16);
    // table reads at full AXI4-Lite rate keep the run short
    env.axil.max_delay = 0;
    fork
      watch_tlast();
    join_none

    calibrate();
    with_room();
    $display("[%0d] keys reused in buckets with room", env.vif.cycle);
    full_pair();
    $display("[%0d] keys reused in a full pair", env.vif.cycle);

    for (int variant = 0; variant < 3; variant++)
      for (int kind = 0; kind < KINDS; kind++)
        for (int distance = 1; distance <= DISTANCES; distance++)
          if (covered[variant][kind][distance] == 0)
            error($sformatf("%s: no new order %0d slots after a %s", variant_name[variant], distance,
                            kind_name[kind]));
    read_books();
    env.check_registers();
  endtask
endclass

function automatic sur_test sur_make_m2_test(string name, sur_env env);
  case (name)
    "close_reuse": begin
      sur_test_close_reuse test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
