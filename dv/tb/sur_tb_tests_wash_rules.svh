// Top-level tests of the wash store's error rules
`ifndef SUR_TB_TESTS_WASH_RULES_SVH
`define SUR_TB_TESTS_WASH_RULES_SVH

// Payload errors planted under a write ahead, with hand-worked counts on top of the model
virtual class sur_wash_rules_test extends sur_test_close_reuse;
  localparam int FIRST_SYMBOL = 440;
  localparam int SYMBOL_COUNT = 120;
  localparam int FILLER       = 431;
  localparam int MAX_DISTANCE = 8;

  bit [31:0] singles_mark;
  bit [31:0] doubles_mark;
  int        next_symbol;

  function new(sur_env env);
    super.new(env);
    next_symbol = FIRST_SYMBOL;
  endfunction

  task start_rules();
    sur_symbol_info infos[$];
    env.reset();
    env.wait_init();
    evt_setup(16);
    env.axil.max_delay = 0;
    for (int s = 0; s < SYMBOL_COUNT; s++) begin
      sur_symbol_info info = new();
      info.id        = FIRST_SYMBOL + s;
      info.lot       = 0;
      info.tick      = 0;
      info.ref_price = 10_000_000;
      info.collar    = 1000;
      infos.push_back(info);
    end
    env.put_symbols(infos);
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    fork
      watch_tlast();
    join_none
    calibrate();
    env.model.event_latency = event_latency;
    mark_counts();
  endtask

  function int fresh_symbol();
    if (next_symbol >= FIRST_SYMBOL + SYMBOL_COUNT) begin
      error("out of symbols for the trials");
      return FIRST_SYMBOL;
    end
    return next_symbol++;
  endfunction

  function bit [25:0] key_of(int symbol);
    return env.model.wash_key(12'd1, 16'(symbol));
  endfunction

  function bit [31:0] wash_detail(bit sub, int set);
    return {12'd0, SUR_TID_WASH, 16'(sub << 15 | set)};
  endfunction

  // where the entry of a key lives, or where a new entry of it will be placed
  function void place_of(bit [25:0] key, output bit sub, output int set, output int way);
    bit [7:0] ways[2];
    if (env.model.wash.exists(key)) begin
      sub = env.model.wash[key].sub;
      set = env.model.wash[key].set;
      way = env.model.wash[key].way;
      return;
    end
    for (int i = 0; i < 2; i++)
      ways[i] = env.model.wash_ways_of(i, env.model.wash_set(key, i));
    sub = sur_popcount({8'd0, ways[1]}) < sur_popcount({8'd0, ways[0]});
    set = env.model.wash_set(key, sub);
    way = sur_lowest_zero({8'hFF, ways[sub]});
  endfunction

  // one error in the payload word of a way, single or double, in the buy or sell half
  task plant_payload(bit sub, int set, int way, bit side, int kind);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_wash(1'b1, sub, set, way, side, 40, kind == 2 ? 41 : -1, ok, bits);
    if (!ok || bits == 0) begin
      error("no RAM path for the wash payload");
      return;
    end
    env.model.inject_payload(sub, set, way, kind);
  endtask

  task plant_word(bit [3:0] table_id, bit [15:0] address, int kind);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_mem(table_id, address, 6, kind == 2 ? 7 : -1, ok, bits);
    if (!ok || bits == 0) begin
      error($sformatf("no RAM path for table %0d", table_id));
      return;
    end
    env.model.inject(table_id, address, kind);
  endtask

  task mark_counts();
    settle();
    env.axil.read_ok(SUR_REG_ECC_SINGLES, singles_mark);
    env.axil.read_ok(SUR_REG_ECC_DOUBLES, doubles_mark);
  endtask

  task ecc_counts(int singles, int doubles, string what);
    bit [31:0] single_count;
    bit [31:0] double_count;
    settle();
    env.axil.read_ok(SUR_REG_ECC_SINGLES, single_count);
    env.axil.read_ok(SUR_REG_ECC_DOUBLES, double_count);
    if (single_count - singles_mark != singles || double_count - doubles_mark != doubles)
      error($sformatf("%s: %0d single-bit and %0d double-bit findings, expected %0d and %0d", what,
                      single_count - singles_mark, double_count - doubles_mark, singles, doubles));
    singles_mark = single_count;
    doubles_mark = double_count;
  endtask

  task clear_capture();
    env.write_reg(SUR_REG_ERR_INFO, 32'd1);
  endtask

  // ERR_INFO and ERR_ADDR against the first finding expected since the last clear, none for -1
  task capture_is(int double_error, bit [31:0] detail, string what);
    bit [31:0] info;
    bit [31:0] address;
    settle();
    env.axil.read_ok(SUR_REG_ERR_INFO, info);
    env.axil.read_ok(SUR_REG_ERR_ADDR, address);
    if (double_error < 0) begin
      if (info[0])
        error($sformatf("%s: ERR_INFO 0x%02h holds a finding, none expected", what, info));
    end else if (info[0] != 1'b1 || info[1] != double_error[0] || info[7:4] != detail[19:16] ||
                 address[15:0] != detail[15:0]) begin
      error($sformatf("%s: ERR_INFO 0x%02h, ERR_ADDR 0x%04h, expected a %s finding of table %0d at 0x%04h", what,
                      info, address, double_error ? "double-bit" : "single-bit", detail[19:16], detail[15:0]));
    end
  endtask

  task close_out(sur_evt_order order);
    if (order != null && order.token != 0)
      post(report(SUR_EV_UNSOL_CANCEL, order, 0));
  endtask
endclass

// A write one to eight slots ahead of a reader on a wash payload word with an error: a close that
// removes the entry ahead of an order, a close ahead of a close, an order that creates the entry
// ahead of an order, and an order that adds a slot ahead of a close
class sur_test_wash_overtaken extends sur_wash_rules_test;
  localparam int REMOVED  = 0;
  localparam int CLOSES   = 1;
  localparam int CREATED  = 2;
  localparam int ADDED    = 3;
  localparam int REPLACED = 4;
  localparam int SHAPES   = 5;

  string shape_name[SHAPES] = '{"close removing the entry, order behind", "close, close behind",
                                "order creating the entry, order behind", "order adding a slot, close behind",
                                "order adding a slot, replace behind"};
  int    covered[SHAPES][3][MAX_DISTANCE + 1];
  int    bias[SHAPES];

  function new(sur_env env);
    super.new(env);
    foreach (bias[i])
      bias[i] = 0;
  endfunction

  function string kind_text(int kind);
    return kind == 2 ? "double-bit" : "single-bit";
  endfunction

  // distance in slots from an event beat's launch to a packet's launch
  function int event_to_packet(int evt_mark, int ord_mark);
    if (evt_cycles.size() <= evt_mark || tlast_cycles.size() <= ord_mark)
      return -100;
    return int'(tlast_cycles[ord_mark] + SUR_LAUNCH_CYCLE - evt_cycles[evt_mark] - event_latency);
  endfunction

  // The sell rests alone in its entry with a single-bit error in the payload word. Its CANCEL_ACK
  // counts the error and removes the entry, and a buy of the group and symbol follows. Within five
  // slots the buy still reads the old word where the entry was and counts the error again.
  task removed_try(int distance, output int seen);
    sur_evt_order    rest;
    sur_order_fields reader;
    bit [25:0]       key;
    bit              sub;
    int              set;
    int              way;
    int              symbol;
    int              evt_mark;
    int              ord_mark;
    string           what;

    symbol = fresh_symbol();
    key    = key_of(symbol);
    place(sell(11, symbol), SUR_RSN_NONE, "sell alone in its entry", rest);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b1, 1);
    clear_capture();
    mark_counts();
    reader   = buy(12, symbol);
    evt_mark = evt_cycles.size();
    ord_mark = tlast_cycles.size();
    what     = $sformatf("buy %0d slots after the CANCEL_ACK that removed its entry", distance);
    pair_up(report(SUR_EV_CANCEL_ACK, rest, 0), reader, distance + event_latency - 2 + bias[REMOVED],
            SUR_RSN_NONE, what);
    verdicts();
    seen = event_to_packet(evt_mark, ord_mark);
    what = $sformatf("buy %0d slots after the CANCEL_ACK that removed its entry", seen);
    ecc_counts(seen >= 1 && seen <= 5 ? 2 : 1, 0, what);
    capture_is(0, wash_detail(sub, set), what);
    if (env.model.fault_at(sur_model::PAYLOAD, env.model.payload_address(sub, set, way)) != 0)
      error({what, ": the model still holds the payload error"});
    close_out(tracked(reader, what));
    launched();
    expect_none(what);
  endtask

  // Two sells share the entry, whose payload word has a single-bit error. The CANCEL_ACK of the
  // first counts it and rewrites the word, and that of the second follows, with fillers between
  // them so that the second launches the given number of slots after the first.
  task closes_try(int distance, output int seen);
    sur_evt_order first;
    sur_evt_order second;
    bit [25:0]    key;
    bit           sub;
    int           set;
    int           way;
    int           symbol;
    int           evt_mark;
    string        what;

    symbol = fresh_symbol();
    key    = key_of(symbol);
    place(sell(11, symbol), SUR_RSN_NONE, "first sell of the entry", first);
    place(sell(12, symbol, 100, 10_010_000), SUR_RSN_NONE, "second sell of the entry", second);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b0, 1);
    clear_capture();
    mark_counts();
    evt_mark = evt_cycles.size();
    post(report(SUR_EV_CANCEL_ACK, first, 0));
    for (int i = 1; i < distance; i++)
      post(ref_price(FILLER, 10_000_000 + i));
    post(report(SUR_EV_CANCEL_ACK, second, 0));
    settle();
    seen = evt_cycles.size() > evt_mark + distance ? int'(evt_cycles[evt_mark + distance] - evt_cycles[evt_mark]) : -100;
    what = $sformatf("CANCEL_ACK %0d slots after the CANCEL_ACK of the other sell", seen);
    ecc_counts(seen >= 1 && seen <= 6 ? 2 : 1, 0, what);
    capture_is(0, wash_detail(sub, set), what);
    order_state(second, SUR_ST_FREE, what);
    if (env.model.wash.exists(key))
      error({what, ": the entry is still in the model"});
    expect_none(what);
  endtask

  // A buy creates the entry in a way whose payload word holds an error from before, and a sell of
  // the group and symbol that does not cross it follows. Only at six slots does the sell read the
  // old word of the new entry, and a double-bit error there decides nothing.
  task created_try(int distance, int kind, output int seen);
    sur_evt_order    creator;
    sur_evt_order    follower;
    sur_order_fields writer;
    sur_order_fields reader;
    bit [25:0]       key;
    bit              sub;
    int              set;
    int              way;
    int              symbol;
    int              ord_mark;
    bit              counted;
    string           what;

    symbol = fresh_symbol();
    key    = key_of(symbol);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b0, kind);
    clear_capture();
    mark_counts();
    alarm_log.delete();
    writer   = buy(11, symbol);
    reader   = sell(12, symbol, 100, 10_010_000);
    ord_mark = tlast_cycles.size();
    expect_order(writer, SUR_RSN_NONE, "buy that creates the entry");
    expect_order(reader, SUR_RSN_NONE, "sell behind the creating buy", distance - 2 + bias[CREATED]);
    verdicts();
    seen    = tlast_cycles.size() > ord_mark + 1 ? int'(tlast_cycles[ord_mark + 1] - tlast_cycles[ord_mark]) : -100;
    counted = seen == 6;
    what    = $sformatf("sell %0d slots after the buy that created its entry over a %s error", seen,
                        kind_text(kind));
    ecc_counts(counted && kind == 1 ? 1 : 0, counted && kind == 2 ? 1 : 0, what);
    if (counted && kind == 2)
      expect_one(what, SUR_RSN_ECC_DOUBLE, wash_detail(sub, set));
    else
      expect_none(what);
    capture_is(counted ? kind - 1 : -1, wash_detail(sub, set), what);
    if (!env.model.wash.exists(key) || env.model.wash[key].sub != sub || env.model.wash[key].way != way)
      error({what, ": the entry is not where the model placed it"});
    creator  = tracked(writer, what);
    follower = tracked(reader, what);
    close_out(creator);
    close_out(follower);
    launched();
    expect_none(what);
  endtask

  // A sell rests with a single-bit error in its payload word. A second sell adds its slot, counting
  // the error and rewriting the word, and the CANCEL_ACK of the first follows it.
  task added_try(int distance, output int seen);
    sur_evt_order    rest;
    sur_order_fields writer;
    bit [25:0]       key;
    bit              sub;
    int              set;
    int              way;
    int              symbol;
    int              evt_mark;
    int              ord_mark;
    int              wait_cycles;
    string           what;

    symbol = fresh_symbol();
    key    = key_of(symbol);
    place(sell(11, symbol), SUR_RSN_NONE, "resting sell", rest);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b1, 1);
    clear_capture();
    mark_counts();
    writer   = sell(12, symbol, 100, 10_010_000);
    evt_mark = evt_cycles.size();
    ord_mark = tlast_cycles.size();
    expect_order(writer, SUR_RSN_NONE, "sell that adds a slot");
    // The last beat is taken from the port, not from tlast_cycles: its watcher wakes on the same
    // edge as this task, and under Verilator it ran later, which put every close a slot further.
    do
      @(posedge env.vif.clk);
    while (!(env.vif.rst_n === 1'b1 && env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready === 1'b1 &&
             env.vif.s_ord_tlast === 1'b1));
    wait_cycles = distance - event_latency + 1 + bias[ADDED];
    if (wait_cycles > 0)
      env.wait_cycles(wait_cycles);
    post(report(SUR_EV_CANCEL_ACK, rest, 0));
    verdicts();
    settle();
    seen = -event_to_packet(evt_mark, ord_mark);
    what = $sformatf("CANCEL_ACK %0d slots after a sell added its slot", seen);
    ecc_counts(seen >= 1 && seen <= 6 ? 2 : 1, 0, what);
    capture_is(0, wash_detail(sub, set), what);
    order_state(rest, SUR_ST_FREE, what);
    close_out(tracked(writer, what));
    launched();
    expect_none(what);
  endtask

  // A sell rests with a single-bit error in its payload word, a second sell adds its slot, and a
  // replace of the first follows it.
  task replaced_try(int distance, output int seen);
    sur_evt_order    rest;
    sur_evt_order    replacement;
    sur_order_fields writer;
    sur_order_fields reader;
    bit [25:0]       key;
    bit              sub;
    int              set;
    int              way;
    int              symbol;
    int              ord_mark;
    string           what;

    symbol = fresh_symbol();
    key    = key_of(symbol);
    place(sell(11, symbol), SUR_RSN_NONE, "resting sell", rest);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b1, 1);
    clear_capture();
    mark_counts();
    writer   = sell(12, symbol, 100, 10_010_000);
    reader   = env.replace_of(rest.fields, 100, 10_020_000);
    ord_mark = tlast_cycles.size();
    expect_order(writer, SUR_RSN_NONE, "sell that adds a slot");
    expect_order(reader, SUR_RSN_NONE, "replace behind it", distance - 2 + bias[REPLACED]);
    verdicts();
    seen = tlast_cycles.size() > ord_mark + 1 ? int'(tlast_cycles[ord_mark + 1] - tlast_cycles[ord_mark]) : -100;
    what = $sformatf("replace %0d slots after a sell added its slot", seen);
    ecc_counts(seen >= 1 && seen <= 6 ? 2 : 1, 0, what);
    capture_is(0, wash_detail(sub, set), what);
    replacement = tracked(reader, what);
    if (replacement != null)
      post(replace_ack(rest, replacement, 100));
    close_out(replacement);
    close_out(tracked(writer, what));
    launched();
    expect_none(what);
  endtask

  task sweep(int shape, int kind, int first);
    for (int distance = first; distance <= MAX_DISTANCE; distance++)
      for (int tries = 0; tries < 3 && covered[shape][kind][distance] == 0; tries++) begin
        int seen;
        case (shape)
          REMOVED: removed_try(distance, seen);
          CLOSES:  closes_try(distance, seen);
          CREATED: created_try(distance, kind, seen);
          ADDED:   added_try(distance, seen);
          default: replaced_try(distance, seen);
        endcase
        if (seen >= 1 && seen <= MAX_DISTANCE)
          covered[shape][kind][seen]++;
        if (seen != distance) begin
          $display("[%0d] %s: aimed at %0d slots, the reader launched %0d after the writer", env.vif.cycle,
                   shape_name[shape], distance, seen);
          if (seen > -100)
            bias[shape] += distance - seen;
        end
      end
    for (int distance = first; distance <= MAX_DISTANCE; distance++)
      if (covered[shape][kind][distance] == 0)
        error($sformatf("%s, %s error: no reader %0d slots behind the writer", shape_name[shape], kind_text(kind),
                        distance));
  endtask

  task body();
    start_rules();
    sweep(REMOVED, 1, 1);
    $display("[%0d] orders behind a close that removed their entry", env.vif.cycle);
    sweep(CLOSES, 1, 1);
    $display("[%0d] closes behind a close", env.vif.cycle);
    // two packets launch at least two cycles apart
    sweep(CREATED, 1, 2);
    sweep(CREATED, 2, 2);
    $display("[%0d] orders behind the order that created their entry", env.vif.cycle);
    sweep(ADDED, 1, 1);
    $display("[%0d] closes behind an order that added a slot", env.vif.cycle);
    sweep(REPLACED, 1, 2);
    $display("[%0d] replaces behind an order that added a slot", env.vif.cycle);
    read_books();
    env.check_registers();
  endtask
endclass

// Every kind of execution report with errors planted in the WASH_LOC word of its handle and in
// the payload word it names. Reports that read both words get single-bit errors and must count
// two findings, and reports that read neither get double-bit errors and must apply as usual.
class sur_test_wash_report_words extends sur_wash_rules_test;
  bit [3:0]  planted_table[$];
  bit [15:0] planted_address[$];

  function new(sur_env env);
    super.new(env);
  endfunction

  function void payload_at(int handle, output bit sub, output int set, output int way);
    bit [15:0] place = env.model.wash_loc_place[handle];
    sub = place[15];
    set = place[14:3];
    way = place[2:0];
  endfunction

  // errors in the WASH_LOC word of the handle and in the payload word it names, 0 for none
  task plant_words(sur_evt_order order, int loc_kind, int payload_kind);
    bit sub;
    int set;
    int way;
    if (!env.model.wash_loc_place.exists(order.handle())) begin
      error($sformatf("handle %0d holds no wash slot in the model", order.handle()));
      return;
    end
    payload_at(order.handle(), sub, set, way);
    if (loc_kind != 0) begin
      plant_word(SUR_TID_WASH_LOC, 16'(order.handle()), loc_kind);
      planted_table.push_back(SUR_TID_WASH_LOC);
      planted_address.push_back(16'(order.handle()));
    end
    if (payload_kind != 0) begin
      plant_payload(sub, set, way, 1'b0, payload_kind);
      planted_table.push_back(sur_model::PAYLOAD);
      planted_address.push_back(env.model.payload_address(sub, set, way));
    end
  endtask

  // Flips back the planted bits of every word that no write has replaced since
  task restore();
    bit ok;
    int bits;
    env.wait_quiet();
    foreach (planted_table[i]) begin
      bit [15:0] address = planted_address[i];
      int        kind    = env.model.fault_at(planted_table[i], address);
      if (kind == 0)
        continue;
      if (planted_table[i] == sur_model::PAYLOAD)
        env.inject_wash(1'b1, address[15], address[14:3], address[2:0], 1'b0, 40, kind == 2 ? 41 : -1, ok, bits);
      else
        env.inject_mem(planted_table[i], address, 6, kind == 2 ? 7 : -1, ok, bits);
      env.model.inject(planted_table[i], address, kind);
    end
    planted_table.delete();
    planted_address.delete();
    clear_capture();
    mark_counts();
  endtask

  // The order in which the findings of one operation are captured is not specified, so with two
  // findings ERR_INFO may hold either.
  task capture_among(bit [31:0] first, bit [31:0] second, string what);
    bit [31:0] info;
    bit [31:0] address;
    settle();
    env.axil.read_ok(SUR_REG_ERR_INFO, info);
    env.axil.read_ok(SUR_REG_ERR_ADDR, address);
    if (info[1:0] != 2'b01 ||
        ({info[7:4], address[15:0]} != first[19:0] && {info[7:4], address[15:0]} != second[19:0]))
      error($sformatf("%s: ERR_INFO 0x%02h, ERR_ADDR 0x%04h, expected a single-bit finding at 0x%05h or 0x%05h", what,
                      info, address, first[19:0], second[19:0]));
  endtask

  function bit [31:0] loc_detail(sur_evt_order order);
    return {12'd0, SUR_TID_WASH_LOC, 16'(order.handle())};
  endfunction

  function bit [31:0] payload_detail(sur_evt_order order);
    bit [15:0] place = env.model.wash_loc_place.exists(order.handle()) ? env.model.wash_loc_place[order.handle()] : '0;
    return wash_detail(place[15], place[14:3]);
  endfunction

  task working(int account, int symbol, longint price, output sur_evt_order order, input bit sell_side = 1'b0);
    place(sell_side ? sell(account, symbol, 100, price) : buy(account, symbol, 100, price), SUR_RSN_NONE,
          "order for a report", order);
    deliver(report(SUR_EV_ACK, order, 100));
  endtask

  // A report that must read and count both words (single-bit errors), then close its order
  task both_words(string what, bit [255:0] data, sur_evt_order order, bit [7:0] alarms[$]);
    bit [31:0] loc_word;
    bit [31:0] payload_word;
    plant_words(order, 1, 1);
    loc_word     = loc_detail(order);
    payload_word = payload_detail(order);
    clear_capture();
    mark_counts();
    alarm_log.delete();
    post(data);
    expect_alarms(what, alarms);
    ecc_counts(2, 0, what);
    capture_among(loc_word, payload_word, what);
    order_state(order, SUR_ST_FREE, what);
    restore();
  endtask

  task closing_rows();
    sur_evt_order order;
    bit [7:0]     none[$];
    int           symbol;

    symbol = fresh_symbol();
    working(11, symbol, 10_000_000, order);
    both_words("FILL of the leaves", fill(order, 100, 0), order, none);
    working(11, symbol, 10_000_000, order);
    both_words("FILL above the leaves", fill(order, 150, 0), order, '{SUR_RSN_EV_OVERFILL});
    working(11, symbol, 10_000_000, order);
    both_words("CANCEL_ACK", report(SUR_EV_CANCEL_ACK, order, 0), order, none);
    working(11, symbol, 10_000_000, order);
    both_words("UNSOL_CANCEL", report(SUR_EV_UNSOL_CANCEL, order, 0), order, none);
    place(buy(11, symbol), SUR_RSN_NONE, "order the exchange rejects", order);
    both_words("EXCH_REJECT", report(SUR_EV_EXCH_REJECT, order, 0), order, none);
  endtask

  // A report that must read neither word (double-bit errors), with the alarms it raises itself
  task no_words(string what, bit [255:0] data, sur_evt_order order, bit [7:0] alarms[$], int state);
    plant_words(order, 2, 2);
    mark_counts();
    alarm_log.delete();
    post(data);
    expect_alarms(what, alarms);
    ecc_counts(0, 0, what);
    if (state >= 0)
      order_state(order, 3'(state), what);
    restore();
  endtask

  task quiet_rows();
    sur_evt_order order;
    bit [255:0]   data;
    bit [7:0]     none[$];
    int           symbol;

    symbol = fresh_symbol();
    place(buy(11, symbol), SUR_RSN_NONE, "order to ack", order);
    no_words("ACK", report(SUR_EV_ACK, order, 100), order, none, SUR_ST_WORKING);
    no_words("FILL below the leaves", fill(order, 40, 60), order, none, SUR_ST_WORKING);
    order_leaves(order, 60, "FILL below the leaves");
    expect_order(env.cancel_of(order.fields), SUR_RSN_NONE, "client cancel");
    env.wait_quiet();
    no_words("CANCEL_REJECT of a client cancel", cancel_reject(order, 60, 1'b0), order, none, SUR_ST_WORKING);

    // reports that fail a check read neither word, even those that would close the order
    no_words("CANCEL_ACK with the wrong leaves", report(SUR_EV_CANCEL_ACK, order, 5), order, '{SUR_RSN_EV_LEAVES},
             SUR_ST_WORKING);
    data = report(SUR_EV_CANCEL_ACK, order, 0);
    data[SUR_E_CLORDID_LO +: 32] = ~data[SUR_E_CLORDID_LO +: 32];
    no_words("CANCEL_ACK with the wrong client order ID", data, order, '{SUR_RSN_EV_MISMATCH}, SUR_ST_WORKING);
    data = fill(order, 10, 50);
    deliver(data);
    data = report(SUR_EV_CANCEL_ACK, order, 0);
    data[SUR_E_EXEC_ID +: 32] = next_exec - 2;
    no_words("CANCEL_ACK with the execution ID of the last fill", data, order, '{SUR_RSN_EV_DUP_EXEC},
             SUR_ST_WORKING);
    close_out(order);
    launched();
    expect_none("quiet rows closed");
  endtask

  // REPLACE_ACK and REPLACE_REJECT: both words of the order that the first operation closes, and
  // of the replacement only when the second closes it
  task replace_rows();
    sur_evt_order    original;
    sur_evt_order    replacement;
    sur_order_fields request;
    bit [7:0]        none[$];
    int              symbol;
    string           what;

    symbol = fresh_symbol();

    what = "REPLACE_ACK with leaves";
    working(11, symbol, 10_000_000, original);
    request = env.replace_of(original.fields, 100, 10_010_000);
    place(request, SUR_RSN_NONE, "replace", replacement);
    replacement.fields = request;
    plant_words(original, 1, 1);
    plant_words(replacement, 2, 0);
    mark_counts();
    alarm_log.delete();
    post(replace_ack(original, replacement, 100));
    expect_alarms(what, none);
    ecc_counts(2, 0, what);
    order_state(original, SUR_ST_FREE, what);
    order_state(replacement, SUR_ST_WORKING, what);
    restore();
    close_out(replacement);
    launched();

    // The second operation launches one slot after the first, which rewrote the payload word, so
    // it counts the old word once more.
    what = "REPLACE_ACK with leaves 0";
    working(11, symbol, 10_000_000, original);
    request = env.replace_of(original.fields, 100, 10_010_000);
    place(request, SUR_RSN_NONE, "replace", replacement);
    replacement.fields = request;
    plant_words(original, 1, 1);
    plant_words(replacement, 1, 0);
    mark_counts();
    alarm_log.delete();
    post(replace_ack(original, replacement, 0));
    expect_alarms(what, none);
    ecc_counts(4, 0, what);
    order_state(original, SUR_ST_FREE, what);
    order_state(replacement, SUR_ST_FREE, what);
    restore();

    what = "REPLACE_REJECT";
    working(11, symbol, 10_000_000, original);
    request = env.replace_of(original.fields, 100, 10_010_000);
    place(request, SUR_RSN_NONE, "replace", replacement);
    replacement.fields = request;
    plant_words(replacement, 1, 1);
    plant_words(original, 2, 0);
    mark_counts();
    alarm_log.delete();
    post(replace_reject(original, replacement));
    expect_alarms(what, none);
    ecc_counts(2, 0, what);
    order_state(replacement, SUR_ST_FREE, what);
    order_state(original, SUR_ST_WORKING, what);
    restore();

    // a report on the SENT replacement fails EV_STATE
    request = env.replace_of(original.fields, 100, 10_020_000);
    place(request, SUR_RSN_NONE, "second replace", replacement);
    replacement.fields = request;
    no_words("CANCEL_ACK of an unconfirmed replacement", report(SUR_EV_CANCEL_ACK, replacement, 0), replacement,
             '{SUR_RSN_EV_STATE}, SUR_ST_SENT);
    post(replace_reject(original, replacement));
    close_out(original);
    launched();
    expect_none("replace rows closed");
  endtask

  // A gate CANCEL_REJECT reads both words whether the slot is marked or not
  task gate_rows();
    sur_evt_order rest;
    bit [7:0]     none[$];
    int           symbol;
    string        what;

    symbol = fresh_symbol();
    what   = "CANCEL_REJECT of a gate cancel, slot not marked";
    working(11, symbol, 10_000_000, rest);
    plant_words(rest, 1, 1);
    mark_counts();
    alarm_log.delete();
    post(cancel_reject(rest, 100, 1'b1));
    expect_alarms(what, none);
    ecc_counts(2, 0, what);
    order_state(rest, SUR_ST_WORKING, what);
    restore();
    close_out(rest);
    launched();

    // group 2 cancels the resting sell that a buy crosses
    what = "CANCEL_REJECT of a gate cancel, slot marked";
    symbol = fresh_symbol();
    place(sell(21, symbol), SUR_RSN_NONE, "resting sell of group 2", rest);
    expect_order(buy(22, symbol), SUR_RSN_WASH_RETRY, "crossing buy of group 2");
    env.wait_quiet();
    plant_words(rest, 1, 1);
    mark_counts();
    alarm_log.delete();
    post(cancel_reject(rest, 100, 1'b1));
    expect_alarms(what, none);
    ecc_counts(2, 0, what);
    expect_order(buy(22, symbol), SUR_RSN_WASH_RETRY, "crossing buy after the mark was cleared");
    env.wait_quiet();
    restore();
    deliver(report(SUR_EV_CANCEL_ACK, rest, 0));
    expect_none("gate rows closed");
  endtask

  // Double-bit errors in the other words of a closing report: the WASH_LOC and payload words are
  // still read after a bad EXPOSURE word, but not after a bad EXECID set, and the payload word is
  // not read behind a bad WASH_LOC word.
  task double_rows();
    sur_evt_order order;
    bit [255:0]   data;
    int           symbol;
    string        what;

    symbol = fresh_symbol();
    what   = "CANCEL_ACK over a double-bit EXPOSURE word";
    working(12, symbol, 10_000_000, order);
    plant_words(order, 1, 1);
    plant_word(SUR_TID_EXPOSURE, 16'd12, 2);
    planted_table.push_back(SUR_TID_EXPOSURE);
    planted_address.push_back(16'd12);
    mark_counts();
    alarm_log.delete();
    post(report(SUR_EV_CANCEL_ACK, order, 0));
    expect_one(what, SUR_RSN_ECC_DOUBLE, {12'd0, SUR_TID_EXPOSURE, 16'd12});
    ecc_counts(2, 1, what);
    order_state(order, SUR_ST_WORKING, what);
    restore();
    env.clear_lock(12);

    what = "CANCEL_ACK over a double-bit EXECID set";
    data = report(SUR_EV_CANCEL_ACK, order, 0);
    plant_words(order, 1, 1);
    plant_word(SUR_TID_EXECID, 16'(sur_fold(data[SUR_E_EXEC_ID +: 32], 32, 11)), 2);
    planted_table.push_back(SUR_TID_EXECID);
    planted_address.push_back(16'(sur_fold(data[SUR_E_EXEC_ID +: 32], 32, 11)));
    mark_counts();
    alarm_log.delete();
    post(data);
    expect_one(what, SUR_RSN_ECC_DOUBLE, {12'd0, SUR_TID_EXECID, 16'(sur_fold(data[SUR_E_EXEC_ID +: 32], 32, 11))});
    ecc_counts(0, 1, what);
    order_state(order, SUR_ST_WORKING, what);
    restore();
    env.clear_lock(12);

    what = "CANCEL_ACK over a double-bit WASH_LOC word";
    plant_words(order, 2, 1);
    mark_counts();
    alarm_log.delete();
    post(report(SUR_EV_CANCEL_ACK, order, 0));
    expect_one(what, SUR_RSN_ECC_DOUBLE, {12'd0, SUR_TID_WASH_LOC, 16'(order.handle())});
    ecc_counts(0, 1, what);
    order_state(order, SUR_ST_WORKING, what);
    restore();
    env.clear_lock(12);
    deliver(report(SUR_EV_CANCEL_ACK, order, 0));
    expect_none("double rows closed");
  endtask

  // A closed handle keeps the WASH_LOC word of its last order, which still names the payload word
  // of the entry where that order rested. Reports on the handle fail EV_UNKNOWN and read neither.
  task closed_rows();
    sur_evt_order order;
    sur_evt_order other;
    bit [15:0]    place;
    bit [7:0]     none[$];
    bit           ok;
    int           bits;
    int           symbol;
    string        what;

    symbol = fresh_symbol();
    working(11, symbol, 10_000_000, order);
    working(12, symbol, 10_010_000, other);
    place = env.model.wash_loc_place[order.handle()];
    deliver(report(SUR_EV_CANCEL_ACK, order, 0));
    expect_none("close before the stale rows");

    what = "CANCEL_ACK on a closed handle";
    plant_word(SUR_TID_WASH_LOC, 16'(order.handle()), 2);
    planted_table.push_back(SUR_TID_WASH_LOC);
    planted_address.push_back(16'(order.handle()));
    plant_payload(place[15], place[14:3], place[2:0], 1'b0, 2);
    planted_table.push_back(sur_model::PAYLOAD);
    planted_address.push_back(place);
    mark_counts();
    alarm_log.delete();
    post(report(SUR_EV_CANCEL_ACK, order, 0));
    post(fill(order, 100, 0));
    post(cancel_reject(order, 100, 1'b1));
    expect_alarms(what, '{SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_UNKNOWN});
    ecc_counts(0, 0, what);
    restore();
    deliver(report(SUR_EV_CANCEL_ACK, other, 0));
    expect_none("closed rows closed");
  endtask

  task body();
    start_rules();
    closing_rows();
    $display("[%0d] closing reports", env.vif.cycle);
    quiet_rows();
    $display("[%0d] reports that close nothing or fail a check", env.vif.cycle);
    replace_rows();
    $display("[%0d] replace answers", env.vif.cycle);
    gate_rows();
    $display("[%0d] gate cancel rejects", env.vif.cycle);
    double_rows();
    $display("[%0d] double-bit errors beside the wash words", env.vif.cycle);
    closed_rows();
    $display("[%0d] reports on a closed handle", env.vif.cycle);
    read_books();
    env.check_registers();
  endtask
endclass

// WASH reads, WASH writes and ORDER retires launched between the packets of a train, one to
// eight slots after an order that rewrote the payload word they read
class sur_test_wash_cmd_overtaken extends sur_wash_rules_test;
  localparam int READ_ADDED    = 0;
  localparam int READ_CREATED  = 1;
  localparam int WRITE_ADDED   = 2;
  localparam int WRITE_CREATED = 3;
  localparam int RETIRE_ADDED  = 4;
  localparam int KINDS         = 5;
  localparam int TRAIN         = 9;
  localparam int STRANGER      = 900;

  string kind_name[KINDS] = '{"WASH read behind an order adding a slot",
                              "WASH read behind an order creating the entry",
                              "WASH write behind an order adding a slot",
                              "WASH write behind an order creating the entry",
                              "retire behind an order adding a slot"};
  int    covered[KINDS][MAX_DISTANCE + 1];
  bit    armed;
  bit    fire;
  int    cmd_latency;

  function new(sur_env env);
    super.new(env);
    armed       = 1'b0;
    fire        = 1'b0;
    cmd_latency = -1;
  endfunction

  // A table command with its TBL_DATA and TBL_ADDR written ahead, and its TBL_CMD write held
  // until fire is set
  task command_held(bit [3:0] table_id, bit write, bit [15:0] addr, bit [511:0] data, int write_words,
                    int read_words, sur_cmd cmd);
    sur_regwr wr;
    cmd.table_id = table_id;
    cmd.write    = write;
    cmd.addr     = addr;
    cmd.data     = data;
    cmd.words    = read_words;
    env.axil.lock.get();
    env.axil.wait_read_done();
    for (int w = 0; w < write_words; w++) begin
      wr = new();
      env.axil.write_raw(SUR_REG_TBL_DATA + 16'(4 * w), data[32 * w +: 32], 4'hF, wr);
    end
    wr = new();
    env.axil.write_raw(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF, wr);
    env.model.reg_write(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF);
    armed = 1'b1;
    wait (fire);
    fire  = 1'b0;
    armed = 1'b0;
    env.sb.cmd_issued(cmd);
    wr = new();
    env.axil.write_raw(SUR_REG_TBL_CMD, {23'd0, write, 4'd0, table_id}, 4'hF, wr);
    env.model.tbl_cmd_write({23'd0, write, 4'd0, table_id});
    cmd.aw_cycle = wr.aw_cycle;
    cmd.w_cycle  = wr.w_cycle;
    if (wr.resp != 2'b00)
      error($sformatf("TBL_CMD write answered %0d", wr.resp));
    env.axil.wait_cmd(cmd);
  endtask

  function sur_order_fields stranger();
    return env.order(STRANGER % 16, STRANGER, FIRST_SYMBOL);
  endfunction

  // The first gap from the TBL_CMD write to the last beat of an order at which the order's stamp
  // counts the command, on a quiet gate. The command may launch from that gap plus one on.
  task calibrate_commands();
    int first;
    first = -1;
    for (int offset = -1; offset <= 6; offset++) begin
      sur_cmd          cmd;
      sur_order_fields probe;
      int              ord_mark;
      int              ctl_before;
      longint          stamp;
      int              gap;
      probe      = stranger();
      ctl_before = env.sb.cmds_launched;
      ord_mark   = tlast_cycles.size();
      cmd        = new();
      fork
        command_held(SUR_TID_WASH, 1'b0, 16'd0, 512'd0, 1, 5, cmd);
      join_none
      wait (armed);
      @(posedge env.vif.clk);
      if (offset < 0) begin
        expect_order(probe, SUR_RSN_ACCOUNT_UNKNOWN, "probe ahead of a command");
        env.wait_cycles(1);
        fire = 1'b1;
      end else begin
        fire = 1'b1;
        env.wait_cycles(offset);
        expect_order(probe, SUR_RSN_ACCOUNT_UNKNOWN, "probe behind a command");
      end
      verdicts();
      env.wait_quiet();
      stamp = stamp_of(probe);
      if (stamp < 0 || tlast_cycles.size() <= ord_mark) begin
        error("command calibration: no verdict seen");
        continue;
      end
      gap = int'(tlast_cycles[ord_mark] - (cmd.aw_cycle > cmd.w_cycle ? cmd.aw_cycle : cmd.w_cycle));
      if (stamp[31:16] != 16'(ctl_before) && first < 0)
        first = gap;
      else if (stamp[31:16] == 16'(ctl_before) && first >= 0)
        error($sformatf("command calibration: a command %0d cycles ahead is not counted, one %0d ahead is", gap, first));
    end
    if (first < 0) begin
      error("command calibration: no command launched ahead of an order whose last beat came 7 cycles later");
    end else begin
      cmd_latency = first + 1;
      env.model.cmd_latency = cmd_latency;
      $display("[%0d] a table command may launch %0d cycles after its TBL_CMD write", env.vif.cycle, cmd_latency);
    end
  endtask

  function bit [511:0] retire_data(sur_evt_order order);
    bit [511:0] data = '0;
    data[SUR_ORD_SESSION +: 4]  = order.fields.session;
    data[SUR_ORD_CLORDID +: 64] = order.fields.clordid;
    data[SUR_ORD_GEN +: 17]     = order.token[31:15];
    return data;
  endfunction

  // One trial: an error in the payload word, the writer and a train of rejected orders behind it,
  // with the TBL_CMD write offset cycles after the writer is queued (before it, when negative).
  // shifted puts one idle cycle after the writer, so that the command can take an even distance.
  task one_try(int kind, int offset, bit shifted, output int seen);
    sur_evt_order    rest;
    sur_evt_order    added;
    sur_order_fields writer;
    sur_cmd          cmd;
    bit [25:0]       key;
    bit              sub;
    int              set;
    int              way;
    int              symbol;
    int              ord_mark;
    int              planted;
    bit              creates;
    bit              counted;
    longint          writer_launch;
    string           what;

    creates = kind == READ_CREATED || kind == WRITE_CREATED;
    planted = creates ? 2 : 1;
    symbol  = fresh_symbol();
    key     = key_of(symbol);
    rest    = null;
    if (!creates)
      place(sell(11, symbol), SUR_RSN_NONE, "resting sell", rest);
    place_of(key, sub, set, way);
    plant_payload(sub, set, way, 1'b1, planted);
    clear_capture();
    mark_counts();
    alarm_log.delete();

    writer = creates ? buy(11, symbol) : sell(12, symbol, 100, 10_010_000);
    cmd    = new();
    case (kind)
      RETIRE_ADDED: fork
        command_held(SUR_TID_ORDER, 1'b1, 16'(rest.handle()), retire_data(rest), 12, 0, cmd);
      join_none
      READ_ADDED, READ_CREATED: fork
        command_held(SUR_TID_WASH, 1'b0, 16'(sub << 15 | set), 512'(way), 1, 5, cmd);
      join_none
      default: fork
        command_held(SUR_TID_WASH, 1'b1, 16'(sub << 15 | set), 512'(way), 1, 0, cmd);
      join_none
    endcase
    wait (armed);
    @(posedge env.vif.clk);
    ord_mark = tlast_cycles.size();
    if (offset < 0) begin
      fire = 1'b1;
      env.wait_cycles(-offset);
    end
    expect_order(writer, SUR_RSN_NONE, "writer of the payload word");
    for (int i = 0; i < TRAIN; i++)
      expect_order(stranger(), SUR_RSN_ACCOUNT_UNKNOWN, "train behind the writer", i == 0 && shifted ? 1 : 0);
    if (offset >= 0) begin
      env.wait_cycles(offset);
      fire = 1'b1;
    end
    verdicts();
    env.wait_quiet();
    wait (cmd.done);
    env.wait_quiet();

    writer_launch = tlast_cycles[ord_mark] + SUR_LAUNCH_CYCLE;
    seen          = env.model.cmd_launch_seen >= writer_launch ? int'(env.model.cmd_launch_seen - writer_launch) : -100;
    counted       = seen >= 1 && seen <= 6;
    what          = $sformatf("%s, %0d slots behind, %s error", kind_name[kind], seen,
                              planted == 2 ? "double-bit" : "single-bit");
    if (env.model.cmd_launch_seen < 0)
      error($sformatf("%s: the command did not fall between two packets of the train", kind_name[kind]));
    else if (seen < 1)
      $display("[%0d] %s: the command launched ahead of the writer", env.vif.cycle, kind_name[kind]);
    else if (cmd.status_obs[SUR_TBL_ST_SINGLE] != (counted && planted == 1) ||
        cmd.status_obs[SUR_TBL_ST_DOUBLE] != (counted && planted == 2))
      error($sformatf("%s: TBL_STATUS 0x%02h", what, cmd.status_obs));
    if (seen >= 1) begin
      ecc_counts((creates ? 0 : 1) + (counted && planted == 1 ? 1 : 0), counted && planted == 2 ? 1 : 0, what);
      if (counted && planted == 2)
        expect_one(what, SUR_RSN_ECC_DOUBLE, wash_detail(sub, set));
      else
        expect_none(what);
    end else begin
      mark_counts();
      alarm_log.delete();
    end

    // the orders left, with the slots of an emptied way gone from the wash check
    if (kind == WRITE_ADDED || kind == WRITE_CREATED)
      env.sb.forwarded.delete(key);
    if (rest != null && kind != RETIRE_ADDED)
      close_out(rest);
    close_out(tracked(writer, what));
    launched();
    expect_none(what);
    if (kind == RETIRE_ADDED)
      order_state(rest, SUR_ST_FREE, what);
  endtask

  task sweep(int kind);
    // queued at T, the writer launches at T + 4 and the command from T + offset + 1 + cmd_latency
    for (int shifted = 0; shifted < 2; shifted++)
      for (int offset = 4 - cmd_latency; offset <= 4 - cmd_latency + MAX_DISTANCE; offset++) begin
        int seen;
        bit wanted;
        wanted = 1'b0;
        for (int distance = 1; distance <= MAX_DISTANCE; distance++)
          wanted |= covered[kind][distance] == 0;
        if (!wanted)
          break;
        one_try(kind, offset, shifted[0], seen);
        if (seen >= 1 && seen <= MAX_DISTANCE)
          covered[kind][seen]++;
      end
    for (int distance = 1; distance <= MAX_DISTANCE; distance++)
      if (covered[kind][distance] == 0)
        error($sformatf("%s: no command %0d slots behind the writer", kind_name[kind], distance));
  endtask

  task body();
    start_rules();
    calibrate_commands();
    if (cmd_latency < 0)
      return;
    for (int kind = 0; kind < KINDS; kind++) begin
      sweep(kind);
      $display("[%0d] %s", env.vif.cycle, kind_name[kind]);
    end
    read_tables();
    env.check_registers();
  endtask

  // A retire leaves the exposure and position of its order as they are, so they are compared with
  // the model only, not with the live orders.
  task read_tables();
    sur_cmd cmd;
    env.wait_quiet();
    foreach (env.accounts[account])
      env.table_read(SUR_TID_EXPOSURE, 16'(account), cmd);
    foreach (env.model.pos[key]) begin
      bit [27:0] pair = key;
      env.table_read(SUR_TID_POSITION, 16'(pair[13:0]), cmd, 16'(pair[27:14]));
    end
    env.wait_quiet();
  endtask
endclass

function automatic sur_test sur_make_wash_rules_test(string name, sur_env env);
  case (name)
    "wash_overtaken": begin
      sur_test_wash_overtaken test = new(env);
      return test;
    end
    "wash_cmd_overtaken": begin
      sur_test_wash_cmd_overtaken test = new(env);
      return test;
    end
    "wash_report_words": begin
      sur_test_wash_report_words test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
