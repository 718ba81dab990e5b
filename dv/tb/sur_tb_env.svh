// Session engines, table population and the environment that ties the testbench together

class sur_session;
  bit [3:0]        id;
  bit [31:0]       next_seq;
  bit [63:0]       next_id;
  sur_order_fields sent[$];

  function new(int id);
    this.id  = id;
    next_seq = 32'd1;
    next_id  = {8'hC1, 4'(id), 52'h0_0000_0000_1000};
  endfunction

  function bit [63:0] fresh_id();
    bit [63:0] id = next_id;
    next_id++;
    return id;
  endfunction

  // Stamps the session and the next sequence number, and packs with a good CRC
  function sur_stim build(sur_order_fields fields);
    fields.session = id;
    fields.seq     = next_seq;
    next_seq++;
    if (fields.msg != SUR_MSG_CANCEL)
      sent.push_back(fields);
    return sur_make_stim(fields.pack(), id);
  endfunction
endclass

class sur_account_info;
  int id;
  int group;
  int limit;
  bit valid;
  bit kill;
  bit long_sale;

  function bit [511:0] record();
    bit [511:0] data = '0;
    data[SUR_ACC_VALID]      = valid;
    data[SUR_ACC_KILL]       = kill;
    data[SUR_ACC_LONG_SALE]  = long_sale;
    data[SUR_ACC_GROUP +: 12] = group;
    data[SUR_ACC_LIMIT +: 12] = limit;
    return data;
  endfunction
endclass

class sur_limit_info;
  int        id;
  bit [31:0] max_qty;
  bit [63:0] max_notional;
  bit [63:0] max_buy;
  bit [63:0] max_sell;
  bit [63:0] credit;
  bit [63:0] max_position;
  bit [15:0] max_working;

  function new();
    max_qty      = 32'd1_000_000;
    max_notional = 64'd1_000_000_000_000_000;
    max_buy      = 64'd4_000_000_000_000_000_000;
    max_sell     = 64'd4_000_000_000_000_000_000;
    credit       = 64'd9_000_000_000_000_000_000;
    max_position = 64'd1_000_000_000;
    max_working  = 16'hFFFF;
  endfunction

  function bit [511:0] record();
    bit [511:0] data = '0;
    data[SUR_LIM_MAX_QTY +: 32]      = max_qty;
    data[SUR_LIM_MAX_NOTIONAL +: 64] = max_notional;
    data[SUR_LIM_MAX_BUY +: 64]      = max_buy;
    data[SUR_LIM_MAX_SELL +: 64]     = max_sell;
    data[SUR_LIM_CREDIT +: 64]       = credit;
    data[SUR_LIM_MAX_POSITION +: 64] = max_position;
    data[SUR_LIM_MAX_WORKING +: 16]  = max_working;
    return data;
  endfunction
endclass

class sur_symbol_info;
  int        id;
  bit        valid;
  bit [3:0]  lot;
  bit [3:0]  tick;
  bit [15:0] collar;
  bit        ref_valid;
  bit [63:0] ref_price;
  bit        sell_only;

  function new();
    valid     = 1'b1;
    lot       = 0;
    tick      = 0;
    collar    = 16'd1000;
    ref_valid = 1'b1;
    ref_price = 64'd100_000_000;
    sell_only = 1'b0;
  endfunction

  function bit [511:0] record();
    bit [511:0] data = '0;
    data[SUR_SYM_VALID]           = valid;
    data[SUR_SYM_LOT +: 4]        = lot;
    data[SUR_SYM_TICK +: 4]       = tick;
    data[SUR_SYM_COLLAR +: 16]    = collar;
    data[SUR_SYM_REF_VALID]       = ref_valid;
    data[SUR_SYM_REF_PRICE +: 64] = ref_price;
    return data;
  endfunction
endclass

class sur_env;
  sur_cfg           cfg;
  virtual sur_tb_if vif;
  sur_model         model;
  sur_scoreboard    sb;
  sur_monitor       mon;
  sur_ord_driver    drv;
  sur_evt_driver    edrv;
  sur_exchange      exch;
  sur_sink          egr_sink;
  sur_sink          rej_sink;
  sur_axil_agent    axil;
  sur_session       sessions[16];

  sur_account_info  accounts[int];
  sur_limit_info    limits[int];
  sur_symbol_info   symbols[int];
  int               groups[int];

  std::mailbox #(sur_mem_req) mem_box;
  // cycles in which a single table asked for the write-buffer stall, counted by tb_top
  int               table_stall_cycles[string];
  longint           reset_release_cycle;
  longint           init_cycles;
  bit               finished;
  int               test_errors;

  function new(sur_cfg cfg, virtual sur_tb_if vif);
    this.cfg  = cfg;
    this.vif  = vif;
    model     = new(cfg);
    sb        = new(cfg, model);
    mon       = new(vif, sb);
    drv       = new(vif, mon);
    edrv      = new(vif);
    exch      = new(vif, cfg, edrv);
    egr_sink  = new(vif, 1'b1);
    rej_sink  = new(vif, 1'b0);
    axil      = new(vif, sb, model);
    foreach (sessions[s])
      sessions[s] = new(s);
    mem_box     = new();
    finished    = 1'b0;
    test_errors = 0;
  endfunction

  function void error(string text);
    sb.error(text);
  endfunction

  task start();
    axil.idle_port();
    fork
      mon.run();
      drv.run();
      edrv.run();
      exch.run();
      egr_sink.run();
      rej_sink.run();
      watchdog();
    join_none
  endtask

  // A run that stops making progress fails.
  task watchdog();
    forever begin
      @(posedge vif.clk);
      if (finished)
        continue;
      if ((sb.pending_verdicts() > 0 || !drv.idle()) &&
          longint'(vif.cycle) - mon.last_progress > cfg.watchdog_cycles) begin
        error($sformatf("watchdog: no ingress beat or verdict for %0d cycles with %0d packets pending and %0d queued",
                        cfg.watchdog_cycles, sb.pending_verdicts(), drv.queued));
        finish();
      end
    end
  endtask

  // reset and start-up

  // rst_n falls between two edges. The session engines and everything they queued start over.
  task reset_assert();
    @(posedge vif.clk);
    #1;
    vif.rst_n = 1'b0;
    sb.on_reset(longint'(vif.cycle));
    axil.read_busy = 1'b0;
    mon.count_stalls = 1'b0;
    mon.sent.delete();
    drv.epoch++;
    edrv.epoch++;
    exch.clear();
    foreach (sessions[s])
      sessions[s] = new(s);
    accounts.delete();
    limits.delete();
    symbols.delete();
    groups.delete();
  endtask

  task reset_release();
    @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    reset_release_cycle = longint'(vif.cycle) + 1;
    mon.last_progress   = reset_release_cycle;
  endtask

  task reset(int low_cycles = 8);
    reset_assert();
    repeat (low_cycles - 1) @(posedge vif.clk);
    reset_release();
  endtask

  // error injection through tb_top
  task inject_mem(bit [3:0] table_id, bit [15:0] address, int bit_a, int bit_b, output bit ok, output int bits);
    sur_mem_req req = new();
    req.table_id = table_id;
    req.address  = address;
    req.bit_a    = bit_a;
    req.bit_b    = bit_b;
    req.query    = 1'b0;
    mem_box.put(req);
    while (!req.done)
      @(posedge vif.clk);
    ok   = req.ok;
    bits = req.bits;
  endtask

  // The tag of one way of a wash set, or with payload set that way's payload word on one side
  task inject_wash(bit payload, bit sub, int set, int way, bit side, int bit_a, int bit_b, output bit ok,
                   output int bits);
    sur_mem_req req = new();
    req.table_id = SUR_TID_WASH;
    req.address  = sub << 15 | set;
    req.way      = way;
    req.payload  = payload;
    req.side     = side;
    req.bit_a    = bit_a;
    req.bit_b    = bit_b;
    req.query    = 1'b0;
    mem_box.put(req);
    while (!req.done)
      @(posedge vif.clk);
    ok   = req.ok;
    bits = req.bits;
  endtask

  // The reference word of a symbol, which SYMBOL keeps in a RAM of its own
  task inject_reference(bit [15:0] symbol, int bit_a, int bit_b, output bit ok, output int bits);
    sur_mem_req req = new();
    req.table_id = SUR_TID_SYMBOL;
    req.address  = symbol;
    req.payload  = 1'b1;
    req.bit_a    = bit_a;
    req.bit_b    = bit_b;
    req.query    = 1'b0;
    mem_box.put(req);
    while (!req.done)
      @(posedge vif.clk);
    ok   = req.ok;
    bits = req.bits;
  endtask

  function void table_stall(string name);
    if (!table_stall_cycles.exists(name))
      table_stall_cycles[name] = 0;
    table_stall_cycles[name]++;
  endfunction

  function int table_stalls(string name);
    return table_stall_cycles.exists(name) ? table_stall_cycles[name] : 0;
  endfunction

  task mem_bits(bit [3:0] table_id, output int bits);
    sur_mem_req req = new();
    req.table_id = table_id;
    req.query    = 1'b1;
    mem_box.put(req);
    while (!req.done)
      @(posedge vif.clk);
    bits = req.ok ? req.bits : 0;
  endtask

  // Read-back through tb_top, in the time step of the call. The table must be quiet: no operation in
  // flight and no table command busy.
  task peek_mem(bit [3:0] table_id, int address, output bit [511:0] data, output bit ok);
    sur_mem_req req = new();
    req.table_id = table_id;
    req.address  = address;
    req.peek     = 1'b1;
    mem_box.put(req);
    wait (req.done);
    ok   = req.ok;
    data = req.data;
  endtask

  // Every valid POSITION entry, by {symbol, account}
  task peek_positions(output bit [SUR_POS_W-1:0] records[bit [27:0]], output bit ok);
    sur_mem_req req = new();
    req.table_id = SUR_TID_POSITION;
    req.peek     = 1'b1;
    mem_box.put(req);
    wait (req.done);
    ok = req.ok;
    records.delete();
    foreach (req.position_record[i])
      records[{14'(req.position_symbol[i]), 14'(req.position_account[i])}] = req.position_record[i];
  endtask

  task wait_init();
    bit [31:0] status;
    longint    started;
    started = reset_release_cycle;
    forever begin
      axil.read_ok(SUR_REG_STATUS, status);
      if (status[SUR_STATUS_INIT_DONE])
        break;
      if (longint'(vif.cycle) - started > 40000) begin
        error("STATUS.INIT_DONE did not rise within 40000 cycles");
        break;
      end
    end
    init_cycles = longint'(vif.cycle) - started;
    $display("[%0d] init sweep done about %0d cycles after reset", vif.cycle, init_cycles);
    if (cfg.orders == SUR_ORDERS && init_cycles > 8400 + 20)
      error($sformatf("init sweep took about %0d cycles, the specification allows 8,400", init_cycles));
    mon.count_stalls = 1'b1;
    mon.offered      = 0;
    mon.stalled      = 0;
  endtask

  // table loading

  task table_write(bit [3:0] table_id, bit [15:0] addr, bit [511:0] data, int words);
    sur_cmd cmd;
    axil.table_cmd(table_id, 1'b1, addr, data, words, 0, cmd);
  endtask

  task table_read(bit [3:0] table_id, bit [15:0] addr, output sur_cmd cmd, input bit [15:0] symbol = 0);
    bit [511:0] data = '0;
    int         words;
    data[15:0] = symbol;
    case (table_id)
      SUR_TID_ACCOUNT:  words = 1;
      SUR_TID_LIMIT:    words = 12;
      SUR_TID_GROUP:    words = 1;
      SUR_TID_SYMBOL:   words = 5;
      SUR_TID_LOCK:     words = 1;
      SUR_TID_EXPOSURE: words = 7;
      SUR_TID_POSITION: words = 9;
      SUR_TID_ORDER:    words = 12;
      SUR_TID_WASH:     words = 5;
      default:          words = 16;
    endcase
    // POSITION takes the symbol and WASH the way, side and slot in TBL_DATA[0]
    axil.table_cmd(table_id, 1'b0, addr, data, table_id == SUR_TID_POSITION || table_id == SUR_TID_WASH ? 1 : 0,
                   words, cmd);
  endtask

  task put_account(sur_account_info info);
    accounts[info.id] = info;
    table_write(SUR_TID_ACCOUNT, info.id, info.record(), 1);
  endtask

  task put_limit(sur_limit_info info);
    limits[info.id] = info;
    table_write(SUR_TID_LIMIT, info.id, info.record(), 12);
  endtask

  task put_group(int group, int policy);
    bit [511:0] data = '0;
    data[1:0]     = policy;
    groups[group] = policy;
    table_write(SUR_TID_GROUP, group, data, 1);
  endtask

  task put_symbol(sur_symbol_info info);
    symbols[info.id] = info;
    table_write(SUR_TID_SYMBOL, info.id, info.record(), 3);
  endtask

  // LOCATE: a signed delta to the pair's locate
  task locate(int account, int symbol, longint delta, output sur_cmd cmd);
    bit [511:0] data = '0;
    data[SUR_LC_DELTA +: 48]  = 48'(delta);
    data[SUR_PW_SYMBOL +: 16] = 16'(symbol);
    axil.table_cmd(SUR_TID_LOCATE, 1'b1, 16'(account), data, SUR_TBL_DATA_WORDS, 0, cmd);
  endtask

  task clear_lock(int account);
    table_write(SUR_TID_LOCK, account, '0, 0);
  endtask

  // Many records of one table, written back to back
  task put_accounts(sur_account_info infos[$]);
    bit [15:0]  addrs[$];
    bit [511:0] records[$];
    foreach (infos[i]) begin
      accounts[infos[i].id] = infos[i];
      addrs.push_back(16'(infos[i].id));
      records.push_back(infos[i].record());
    end
    axil.table_write_burst(SUR_TID_ACCOUNT, addrs, records, 1);
  endtask

  task put_symbols(sur_symbol_info infos[$]);
    bit [15:0]  addrs[$];
    bit [511:0] records[$];
    foreach (infos[i]) begin
      symbols[infos[i].id] = infos[i];
      addrs.push_back(16'(infos[i].id));
      records.push_back(infos[i].record());
    end
    axil.table_write_burst(SUR_TID_SYMBOL, addrs, records, 3);
  endtask

  // One account on one limit record and one group, with generous limits
  task simple_account(int account, int group, int limit, sur_limit_info info = null);
    sur_account_info acct = new();
    if (info == null)
      info = new();
    info.id = limit;
    if (!limits.exists(limit))
      put_limit(info);
    acct.id    = account;
    acct.group = group;
    acct.limit = limit;
    acct.valid = 1'b1;
    acct.kill  = 1'b0;
    put_account(acct);
  endtask

  task simple_symbol(int symbol, int lot = 0, int tick = 0, longint ref_price = 100_000_000, int collar = 1000);
    sur_symbol_info info = new();
    info.id        = symbol;
    info.lot       = lot;
    info.tick      = tick;
    info.ref_price = ref_price;
    info.collar    = collar;
    put_symbol(info);
  endtask

  // order building

  function sur_order_fields order(int session, int account, int symbol, bit sell = 1'b0, int qty = 100,
                                  longint price = 100_000_000, bit market = 1'b0);
    sur_order_fields fields = new();
    fields.msg     = SUR_MSG_NEW;
    fields.side    = sell ? SUR_SIDE_SELL : SUR_SIDE_BUY;
    fields.otype   = market ? SUR_ORD_MARKET : SUR_ORD_LIMIT;
    fields.account = account;
    fields.symbol  = symbol;
    fields.qty     = qty;
    fields.price   = market ? 0 : price;
    fields.clordid = sessions[session].fresh_id();
    fields.session = session;
    if (symbols.exists(symbol)) begin
      fields.lot  = symbols[symbol].lot;
      fields.tick = symbols[symbol].tick;
    end
    return fields;
  endfunction

  function sur_order_fields cancel_of(sur_order_fields target);
    sur_order_fields fields = target.copy();
    fields.msg     = SUR_MSG_CANCEL;
    fields.origid  = target.clordid;
    fields.clordid = sessions[target.session].fresh_id();
    fields.qty     = 0;
    fields.price   = 0;
    fields.otype   = 0;
    return fields;
  endfunction

  function sur_order_fields replace_of(sur_order_fields target, int qty, longint price);
    sur_order_fields fields = target.copy();
    fields.msg     = SUR_MSG_REPLACE;
    fields.origid  = target.clordid;
    fields.clordid = sessions[target.session].fresh_id();
    fields.qty     = qty;
    fields.price   = target.otype == SUR_ORD_MARKET ? 0 : price;
    return fields;
  endfunction

  task send(sur_order_fields fields, int expect_reason = -1, string note = "", int gap = 0);
    sur_stim stim = sessions[fields.session].build(fields);
    stim.expect_reason = expect_reason;
    stim.note          = note;
    stim.gap           = gap;
    drv.send(stim);
  endtask

  task send_stim(sur_stim stim);
    drv.send(stim);
  endtask

  task send_event(bit [255:0] data, bit last = 1'b1, bit error_bit = 1'b0);
    sur_evt_item item = new();
    item.data  = data;
    item.last  = last;
    item.error = error_bit;
    edrv.send(item);
  endtask

  // Register write while the gate is quiet, so that every packet sees it in full
  task write_reg(bit [15:0] addr, bit [31:0] data);
    wait_quiet();
    axil.write_ok(addr, data);
  endtask

  task set_seq(int session, bit [31:0] value);
    write_reg(SUR_REG_SEQ_EXPECT + 16'(4 * session), value);
    sessions[session].next_seq = value;
  endtask

  // Waits until every packet sent has its verdict and the model has caught up
  task wait_quiet(int limit = 200000);
    int waited = 0;
    while (!(drv.idle() && sb.packets.size() == 0 && mon.current == null && edrv.queued == 0)) begin
      @(posedge vif.clk);
      waited++;
      if (waited > limit) begin
        error($sformatf("traffic did not settle within %0d cycles (%0d packets without verdict)", limit,
                        sb.packets.size()));
        break;
      end
    end
    repeat (4) @(posedge vif.clk);
    // A full event queue launches two operations a beat, one a cycle once no packet is in flight.
    // The automatic exchange must be stopped before, or this waits for the limit.
    while (longint'(vif.cycle) - sb.last_event_cycle < 2 * SUR_EVT_QUEUE + 16 && waited <= limit) begin
      @(posedge vif.clk);
      waited++;
    end
    if (waited > limit)
      error($sformatf("event beats still arriving after %0d cycles of waiting for quiet", limit));
    sb.drain();
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // background scrub

  task set_scrub(bit enable, bit global_kill = 1'b0);
    bit [31:0] ctrl = '0;
    ctrl[SUR_CTRL_SCRUB_EN]    = enable;
    ctrl[SUR_CTRL_GLOBAL_KILL] = global_kill;
    axil.write_ok(SUR_REG_CTRL, ctrl);
  endtask

  task scrub_passes(output bit [31:0] passes, output bit ok);
    bit [1:0] resp;
    axil.read(SUR_REG_SCRUB_PASSES, passes, resp);
    ok = resp == 2'b00;
    if (!ok)
      error($sformatf("read of SCRUB_PASSES answered %0d", resp));
  endtask

  // Polls SCRUB_PASSES until it reaches count. Returns 0 after limit cycles.
  task wait_scrub_passes(bit [31:0] count, longint limit, output bit reached);
    bit [31:0] passes;
    bit        ok;
    longint    started;
    started = longint'(vif.cycle);
    reached = 1'b0;
    forever begin
      scrub_passes(passes, ok);
      if (!ok)
        break;
      if (passes >= count) begin
        reached = 1'b1;
        break;
      end
      if (longint'(vif.cycle) - started > limit) begin
        error($sformatf("SCRUB_PASSES reads %0d after %0d cycles, %0d expected", passes, limit, count));
        break;
      end
      repeat (64) @(posedge vif.clk);
    end
  endtask

  // end of run

  // The registers the model keeps, compared while the gate is quiet
  task check_registers(bit reason_counts = 1'b1);
    wait_quiet();
    axil.check_reg(SUR_REG_ID, "ID");
    axil.check_reg(SUR_REG_VERSION, "VERSION");
    axil.check_reg(SUR_REG_CTRL, "CTRL");
    axil.check_reg(SUR_REG_STATUS, "STATUS");
    axil.check_reg(SUR_REG_SESSION_KILL, "SESSION_KILL");
    axil.check_reg(SUR_REG_STAMP, "STAMP");
    axil.check_reg(SUR_REG_ECC_SINGLES, "ECC_SINGLES");
    axil.check_reg(SUR_REG_ECC_DOUBLES, "ECC_DOUBLES");
    axil.check_reg(SUR_REG_ERR_INFO, "ERR_INFO");
    axil.check_reg(SUR_REG_ERR_ADDR, "ERR_ADDR");
    axil.check_reg(SUR_REG_IRQ_STATUS, "IRQ_STATUS");
    axil.check_reg(SUR_REG_IRQ_ENABLE, "IRQ_ENABLE");
    if (vif.irq !== ((model.irq_status & model.irq_enable) != 0))
      error($sformatf("irq is %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", vif.irq, model.irq_status,
                      model.irq_enable));
    for (int s = 0; s < 16; s++)
      axil.check_reg(SUR_REG_SEQ_EXPECT + 16'(4 * s), $sformatf("SEQ_EXPECT[%0d]", s));
    if (reason_counts)
      for (int r = 0; r <= SUR_RSN_LONG_SALE; r++)
        axil.check_reg(SUR_REG_REASON_COUNT + 16'(4 * r), $sformatf("REASON_COUNT[0x%02h]", r));
  endtask

  // Reserved exposure of every known account equals leaves times price over its live orders
  task check_exposures();
    sur_cmd reads[int];
    int     saved_delay;
    wait_quiet();
    saved_delay    = axil.max_delay;
    axil.max_delay = 0;
    foreach (accounts[a]) begin
      sur_cmd cmd;
      table_read(SUR_TID_EXPOSURE, a, cmd);
      reads[a] = cmd;
    end
    axil.max_delay = saved_delay;
    wait_quiet();
    foreach (reads[a]) begin
      bit [63:0] open_buy  = reads[a].read_obs[SUR_EXP_OPEN_BUY +: 64];
      bit [63:0] open_sell = reads[a].read_obs[SUR_EXP_OPEN_SELL +: 64];
      if (open_buy != model.reserved_sum(a, 1'b0) || open_sell != model.reserved_sum(a, 1'b1))
        error($sformatf("account %0d reserves buy %0d, sell %0d; its live orders hold buy %0d, sell %0d", a,
                        open_buy, open_sell, model.reserved_sum(a, 1'b0), model.reserved_sum(a, 1'b1)));
    end
    $display("[%0d] exposure of %0d accounts read back and checked", vif.cycle, reads.size());
  endtask

  // Every position entry the model holds is read back, and the scoreboard compares the data with
  // the model. The open quantities must also equal the leaves of the live orders. The reads of
  // these checks run with no random delay on the control port, because the other tests cover the
  // random timing and here it only adds cycles.
  task check_positions();
    sur_cmd    reads[bit [27:0]];
    bit [27:0] keys[$];
    int        saved_delay;
    wait_quiet();
    foreach (model.pos[key])
      keys.push_back(key);
    saved_delay    = axil.max_delay;
    axil.max_delay = 0;
    foreach (keys[i]) begin
      sur_cmd cmd;
      table_read(SUR_TID_POSITION, 16'(keys[i][13:0]), cmd, 16'(keys[i][27:14]));
      reads[keys[i]] = cmd;
    end
    axil.max_delay = saved_delay;
    wait_quiet();
    foreach (reads[key]) begin
      int        account   = key[13:0];
      int        symbol    = key[27:14];
      bit [63:0] open_buy  = reads[key].read_obs[SUR_POS_OPEN_BUY +: 64];
      bit [63:0] open_sell = reads[key].read_obs[SUR_POS_OPEN_SELL +: 64];
      bit [47:0] open_short = reads[key].read_obs[SUR_POS_OPEN_SHORT +: 48];
      if (open_short != 48'(model.short_leaves_sum(account, symbol)))
        error($sformatf("position of account %0d, symbol %0d holds open short %0d; its live short sales leave %0d",
                        account, symbol, open_short, model.short_leaves_sum(account, symbol)));
      if (open_buy != model.leaves_sum(account, symbol, 1'b0) || open_sell != model.leaves_sum(account, symbol, 1'b1))
        error($sformatf("position of account %0d, symbol %0d holds open buy %0d, sell %0d; its live orders leave buy %0d, sell %0d",
                        account, symbol, open_buy, open_sell, model.leaves_sum(account, symbol, 1'b0),
                        model.leaves_sum(account, symbol, 1'b1)));
    end
    $display("[%0d] %0d positions read back and checked", vif.cycle, reads.size());
  endtask

  function void report_throughput(string label);
    $display("%s: %0d cycles with a beat offered, %0d of them stalled while both outputs were ready", label,
             mon.offered, mon.stalled);
  endfunction

  function void finish();
    if (finished)
      return;
    finished = 1'b1;
    sb.final_check();
    sb.summary();
    if (exch.reports > 0)
      exch.summary();
    if (sb.errors == 0 && test_errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED (%0d errors)", sb.errors + test_errors);
    $finish;
  endfunction
endclass
