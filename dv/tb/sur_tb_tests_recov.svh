// Top-level tests of the table writes, the recovery of double-bit errors and the reason counters
`ifndef SUR_TB_TESTS_RECOV_SVH
`define SUR_TB_TESTS_RECOV_SVH

virtual class sur_recov_test extends sur_evt_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  // Flips stored bits of one word and tells the model. bit_b < 0 flips one bit.
  task flip(bit [3:0] table_id, bit [15:0] address, int bit_a, int bit_b, output bit ok);
    int bits;
    env.wait_quiet();
    env.inject_mem(table_id, address, bit_a, bit_b, ok, bits);
    ok = ok && bits != 0;
    if (!ok) begin
      error($sformatf("no RAM path for table %0d, so no error can be injected there", table_id));
      return;
    end
    env.model.inject(table_id, address, bit_b < 0 ? 1 : 2);
  endtask

  task double_error(bit [3:0] table_id, bit [15:0] address, output bit ok);
    flip(table_id, address, 4, 5, ok);
  endtask

  task write_cmd(bit [3:0] table_id, bit [15:0] address, bit [511:0] data, int words, output sur_cmd cmd);
    env.wait_quiet();
    env.axil.table_cmd(table_id, 1'b1, address, data, words, 0, cmd);
  endtask

  // hand-worked status bits, on top of the model's
  function void status_is(sur_cmd cmd, bit [4:0] status, string what);
    if ((cmd.status_obs & 5'b11110) != status)
      error($sformatf("%s: TBL_STATUS 0x%02h, expected 0x%02h", what, cmd.status_obs, status));
  endfunction

  // TBL_DATA of an ORDER write: the session, client order ID and generation software knew
  function bit [511:0] retire_data(sur_evt_order order);
    bit [511:0] data = '0;
    data[SUR_ORD_SESSION +: 4]  = order.fields.session;
    data[SUR_ORD_CLORDID +: 64] = order.fields.clordid;
    data[SUR_ORD_GEN +: 17]     = order.token[31:15];
    return data;
  endfunction

  task retire(sur_evt_order order, output sur_cmd cmd);
    write_cmd(SUR_TID_ORDER, 16'(order.handle()), retire_data(order), 12, cmd);
  endtask

  function bit [511:0] position_data(int symbol, longint net, longint open_buy, longint open_sell);
    bit [511:0] data = '0;
    data[SUR_POS_NET +: 64]       = net;
    data[SUR_POS_OPEN_BUY +: 64]  = open_buy;
    data[SUR_POS_OPEN_SELL +: 64] = open_sell;
    data[SUR_PW_SYMBOL +: 16]     = symbol;
    return data;
  endfunction

  function bit [255:0] fill_with(sur_evt_order order, int qty, int leaves, bit [31:0] exec_id);
    bit [255:0] data = fill(order, qty, leaves);
    data[SUR_E_EXEC_ID +: 32] = exec_id;
    return data;
  endfunction

  // The scoreboard's wash check forgets the orders of an emptied way, which no longer take part
  // in wash matching.
  function void forget_wash(bit [25:0] key);
    env.sb.forwarded.delete(key);
  endfunction

  // Every exposure and position against the model. Table writes break the sum of the live
  // orders on purpose, so that sum is not checked here.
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

  task lock_is(int account, bit locked, string what);
    sur_cmd cmd;
    env.wait_quiet();
    env.table_read(SUR_TID_LOCK, 16'(account), cmd);
    if (cmd.read_obs[0] != locked)
      error($sformatf("%s: account %0d reads %s", what, account, cmd.read_obs[0] ? "locked" : "unlocked"));
  endtask
endclass

// Every table write against the model, with its effect on the orders that follow
class sur_test_tbl_writes extends sur_recov_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task exposure_write();
    sur_limit_info limit = new();
    sur_evt_order  first;
    sur_cmd        cmd;
    bit [511:0]    data;
    limit.max_buy = 64'd2_000_000_000;
    env.simple_account(31, 3, 31, limit);
    place(buy(31, 401, 100), SUR_RSN_NONE, "buy of 1e9 notional", first);
    expect_order(buy(31, 401, 150), SUR_RSN_OPEN_BUY, "a second buy of 1.5e9 passes the open buy limit");
    data = '0;
    data[SUR_EXP_WORKING +: 16] = 1;
    data[SUR_EXP_GROUP +: 12]   = 3;
    write_cmd(SUR_TID_EXPOSURE, 31, data, 7, cmd);
    status_is(cmd, 5'b00000, "EXPOSURE write");
    exposure_is(31, 0, 0, 0, 1, "after the EXPOSURE write", 3);
    expect_order(buy(31, 401, 150), SUR_RSN_NONE, "the larger buy fits once open buy is lowered");
    exposure_is(31, 1_500_000_000, 0, 0, 2, "after the larger buy", 3);
  endtask

  task position_write();
    sur_limit_info limit = new();
    sur_cmd        cmd;
    int            target;
    int            fillers[$];
    bit [27:0]     key;
    int            sets[2];
    limit.max_position = 500;
    env.simple_account(32, 3, 32, limit);
    expect_order(buy(32, 402, 300), SUR_RSN_NONE, "buy of 300");
    expect_order(buy(32, 402, 400), SUR_RSN_POSITION, "300 open and 400 more pass 500");
    write_cmd(SUR_TID_POSITION, 32, position_data(402, -200, 300, 0), 16, cmd);
    status_is(cmd, 5'b00000, "POSITION write of a pair that has an entry");
    position_is(32, 402, -200, 300, 0, "after the POSITION write");
    expect_order(buy(32, 402, 400), SUR_RSN_NONE, "a net of -200 makes room for 400");
    write_cmd(SUR_TID_POSITION, 32, position_data(403, 50, 0, 7), 16, cmd);
    status_is(cmd, 5'b00000, "POSITION write of a new pair");
    position_is(32, 403, 50, 0, 7, "pair created by a POSITION write");

    // eight pairs with the candidate sets of the target fill both sets, so the target has no way
    target = 1000;
    key    = env.model.pos_key(33, target);
    for (int sub = 0; sub < 2; sub++)
      sets[sub] = env.model.pos_set(key, sub);
    for (int symbol = target + 1; symbol < SUR_SYMBOLS && fillers.size() < 2 * SUR_POS_WAYS; symbol++) begin
      bit [27:0] other = env.model.pos_key(33, symbol);
      if (env.model.pos_set(other, 0) == sets[0] && env.model.pos_set(other, 1) == sets[1])
        fillers.push_back(symbol);
    end
    if (fillers.size() < 2 * SUR_POS_WAYS) begin
      error($sformatf("only %0d symbols share the position sets of account 33 and symbol %0d", fillers.size(),
                      target));
      return;
    end
    foreach (fillers[i]) begin
      write_cmd(SUR_TID_POSITION, 33, position_data(fillers[i], i, 0, 0), 16, cmd);
      status_is(cmd, 5'b00000, $sformatf("POSITION write %0d into the shared sets", i));
    end
    write_cmd(SUR_TID_POSITION, 33, position_data(target, 1, 2, 3), 16, cmd);
    status_is(cmd, 5'b01000, "POSITION write with both sets full");
    read_position(33, target);
    write_cmd(SUR_TID_POSITION, 33, position_data(fillers[5], -5, 6, 7), 16, cmd);
    status_is(cmd, 5'b00000, "POSITION write of a pair in a full set");
    foreach (fillers[i])
      read_position(33, fillers[i]);
  endtask

  task bucket_write();
    sur_order_fields repeated;
    sur_cmd          cmd;
    env.simple_account(34, 3, 1);
    env.write_reg(SUR_REG_THR_ACCT, 2);
    expect_order(buy(34, 404, 100), SUR_RSN_NONE, "first token");
    expect_order(buy(34, 404, 101), SUR_RSN_NONE, "second token");
    expect_order(buy(34, 404, 102), SUR_RSN_THROTTLE_ACCT, "the account bucket is empty");
    write_cmd(SUR_TID_BUCKET, 34, '0, 0, cmd);
    status_is(cmd, 5'b00000, "BUCKET write");
    expect_order(buy(34, 404, 103), SUR_RSN_NONE, "the BUCKET write refills the bucket");
    expect_order(buy(34, 404, 104), SUR_RSN_NONE, "and gives it its depth again");
    expect_order(buy(34, 404, 105), SUR_RSN_THROTTLE_ACCT, "empty again");
    env.write_reg(SUR_REG_THR_ACCT, 0);

    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'hFFFF_FFFF);
    expect_order(buy(34, 404, 106), SUR_RSN_NONE, "fingerprint");
    expect_order(buy(34, 404, 106), SUR_RSN_REPEAT, "same order again");
    write_cmd(SUR_TID_BUCKET, 34, '0, 0, cmd);
    expect_order(buy(34, 404, 106), SUR_RSN_NONE, "the BUCKET write clears the fingerprint");
    expect_order(buy(34, 404, 106), SUR_RSN_REPEAT, "which the accepted order sets again");
    env.write_reg(SUR_REG_REPEAT_NS_LO, 0);
  endtask

  task execid_write();
    sur_evt_order order;
    sur_cmd       cmd;
    bit [31:0]    first_id;
    bit [31:0]    second_id;
    first_id  = 32'h5A00_0001;
    second_id = 32'h5A00_0F02;
    place(buy(11, 405, 100), SUR_RSN_NONE, "order for the fills", order);
    alarm_log.delete();
    deliver(fill_with(order, 10, 90, first_id));
    deliver(fill_with(order, 10, 80, second_id));
    expect_none("two fills with new execution IDs");
    deliver(fill_with(order, 10, 70, first_id));
    expect_alarms("a fill with a filtered execution ID", '{SUR_RSN_EV_DUP_EXEC}, .check_detail(1'b0));
    write_cmd(SUR_TID_EXECID, 16'(sur_fold(first_id, 32, 11)), '0, 0, cmd);
    status_is(cmd, 5'b00000, "EXECID write");
    deliver(fill_with(order, 10, 70, first_id));
    expect_none("the EXECID write lets the execution ID apply again");
    order_leaves(order, 70, "after the fill that applied again");
  endtask

  task order_retire();
    sur_evt_order order;
    sur_evt_order spare;
    sur_evt_order reused;
    sur_cmd       cmd;
    bit [31:0]    next_token;
    int           free_handle;
    place(buy(12, 406, 100), SUR_RSN_NONE, "order to retire", order);
    retire(order, cmd);
    status_is(cmd, 5'b00000, "ORDER write");
    order_state(order, SUR_ST_FREE, "retired handle");
    expect_order(env.cancel_of(order.fields), SUR_RSN_UNKNOWN_ORDER, "cancel of a retired order");
    alarm_log.delete();
    deliver(fill(order, 10, 90));
    expect_alarms("fill on the token of a retired order", '{SUR_RSN_EV_UNKNOWN}, .check_detail(1'b0));
    next_token = {order.token[31:15] + 17'd1, order.token[14:0]};
    deliver(beat(SUR_EV_ACK, order.fields.session, next_token, order.fields.clordid[31:0], 100));
    expect_alarms("ACK on the next generation of a retired handle", '{SUR_RSN_EV_UNKNOWN}, .check_detail(1'b0));

    // a free handle keeps its place in the free list and the generation it had there
    spare        = new();
    spare.fields = buy(12, 409, 5);
    free_handle  = env.model.free_list[0];
    spare.token  = {env.model.gen_of(free_handle), 15'(free_handle)};
    retire(spare, cmd);
    status_is(cmd, 5'b00000, "ORDER write of a free handle");
    place(buy(12, 409, 100), SUR_RSN_NONE, "order after a free handle was retired", reused);
    if (reused.handle() != free_handle || reused.token[31:15] != spare.token[31:15])
      error($sformatf("the order after the retire of free handle %0d got token 0x%08h", free_handle, reused.token));
  endtask

  task wash_write();
    sur_evt_order  resting;
    sur_wash_entry entry;
    sur_cmd        cmd;
    bit [15:0]     address;
    place(buy(11, 407, 100), SUR_RSN_NONE, "resting buy", resting);
    expect_order(sell(12, 407, 100), SUR_RSN_WASH_CROSS, "a sell of the same group crosses it");
    env.wait_quiet();
    entry   = env.model.wash[env.model.wash_key(1, 407)];
    address = 16'(entry.sub << 15 | entry.set);
    write_cmd(SUR_TID_WASH, address, 512'(entry.way), 1, cmd);
    status_is(cmd, 5'b00000, "WASH write");
    forget_wash(entry.key);
    env.table_read(SUR_TID_WASH, address, cmd, 16'(entry.way));
    if (cmd.read_obs[SUR_WR_VALID])
      error("the emptied WASH way still reads valid");
    expect_order(sell(12, 407, 100), SUR_RSN_NONE, "the resting buy no longer takes part in wash matching");
  endtask

  task index_write();
    sur_evt_order order;
    sur_order_rec rec;
    sur_cmd       cmd;
    bit [67:0]    key;
    place(buy(21, 408, 100), SUR_RSN_NONE, "indexed order", order);
    key = env.model.index_key(order.fields.session, order.fields.clordid);
    rec = env.model.ord[order.handle()];
    write_cmd(SUR_TID_INDEX, 16'(rec.index_sub << 15 | env.model.index_set(key, rec.index_sub)), '0, 0, cmd);
    status_is(cmd, 5'b00000, "INDEX write of a bucket without errors");
    expect_order(env.cancel_of(order.fields), SUR_RSN_NONE, "the INDEX write keeps ways that read clean");
  endtask

  task bad_commands();
    bit [3:0]  tables[$];
    bit        writes[$];
    bit [15:0] addresses[$];
    sur_cmd    cmd;
    // refused before launch
    tables    = '{SUR_TID_INDEX, SUR_TID_BUCKET, SUR_TID_EXECID, SUR_TID_FREE, SUR_TID_FREE, SUR_TID_WASH_LOC,
                  SUR_TID_LOCATE, 4'd15, SUR_TID_INDEX, SUR_TID_INDEX, SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_ORDER,
                  SUR_TID_BUCKET, SUR_TID_EXECID, SUR_TID_WASH, SUR_TID_EXPOSURE, SUR_TID_ORDER};
    writes    = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1,
                  1'b0, 1'b0};
    addresses = '{16'd0, 16'd1, 16'd2, 16'd0, 16'd0, 16'd0, 16'd0, 16'd0, 16'h2000, 16'h4000, 16'(SUR_ACCOUNTS),
                  16'(SUR_ACCOUNTS), 16'(SUR_ORDERS), 16'(SUR_ACCOUNTS), 16'(SUR_EXECID_SETS), 16'h1000,
                  16'hFFFF, 16'hFFFF};
    foreach (tables[i]) begin
      env.wait_quiet();
      env.axil.table_cmd(tables[i], writes[i], addresses[i], '0, 16, writes[i] ? 0 : 1, cmd);
      status_is(cmd, 5'b10000, $sformatf("table %0d %s at 0x%04h", tables[i], writes[i] ? "write" : "read",
                                         addresses[i]));
    end

    // beyond the reduced depth: launches, changes nothing
    tables.delete();
    writes.delete();
    addresses.delete();
    if (env.cfg.orders < SUR_ORDERS) begin
      tables    = '{SUR_TID_ORDER, SUR_TID_ORDER, SUR_TID_INDEX, SUR_TID_INDEX};
      writes    = '{1'b1, 1'b0, 1'b1, 1'b1};
      addresses = '{16'(env.cfg.orders), 16'(env.cfg.orders), 16'(env.cfg.index_sets),
                    16'(16'h8000 | env.cfg.index_sets)};
    end
    if (env.cfg.wash_sets < SUR_WASH_SETS) begin
      tables    = {tables, SUR_TID_WASH, SUR_TID_WASH, SUR_TID_WASH};
      writes    = {writes, 1'b1, 1'b0, 1'b1};
      addresses = {addresses, 16'(env.cfg.wash_sets), 16'(16'h8000 | env.cfg.wash_sets), 16'(SUR_WASH_SETS - 1)};
    end
    foreach (tables[i]) begin
      env.wait_quiet();
      env.axil.table_cmd(tables[i], writes[i], addresses[i], '0, 12, writes[i] ? 0 : 1, cmd);
      status_is(cmd, 5'b10000, $sformatf("table %0d %s beyond the configured depth at 0x%04h", tables[i],
                                         writes[i] ? "write" : "read", addresses[i]));
    end
  endtask

  // TBL_ADDR and TBL_DATA writes while a write command is busy are taken at once, and the command
  // keeps what it captured. Event beats queued ahead keep the command busy for a while.
  task hold_while_busy();
    sur_cmd     cmd;
    sur_regwr   wr;
    sur_regwr   held_data;
    sur_regwr   held_addr;
    sur_regwr   writes[$];
    bit [511:0] data;
    bit [31:0]  status;
    bit [31:0]  word;
    bit [1:0]   resp;
    longint     ar_cycle;
    longint     r_cycle;
    longint     busy_seen;
    int         busy_reads;

    env.simple_account(35, 3, 1);
    env.wait_quiet();
    data = '0;
    data[SUR_EXP_OPEN_SELL +: 64] = 64'd777;
    data[SUR_EXP_GROUP +: 12]     = 12'd3;

    env.axil.lock.get();
    env.axil.max_delay = 0;
    for (int w = 0; w < 7; w++) begin
      wr = new();
      env.axil.write_raw(SUR_REG_TBL_DATA + 16'(4 * w), data[32 * w +: 32], 4'hF, wr);
    end
    wr = new();
    env.axil.write_raw(SUR_REG_TBL_ADDR, 32'd35, 4'hF, wr);
    env.model.reg_write(SUR_REG_TBL_ADDR, 32'd35, 4'hF);
    for (int i = 0; i < 60; i++)
      post(ref_price(415, 10_000_000 + i));
    env.wait_cycles(4);
    cmd          = new();
    cmd.table_id = SUR_TID_EXPOSURE;
    cmd.write    = 1'b1;
    cmd.addr     = 16'd35;
    cmd.data     = data;
    cmd.words    = 0;
    env.sb.cmd_issued(cmd);
    wr = new();
    env.axil.write_raw(SUR_REG_TBL_CMD, {23'd0, 1'b1, 4'd0, SUR_TID_EXPOSURE}, 4'hF, wr);
    env.model.tbl_cmd_write({23'd0, 1'b1, 4'd0, SUR_TID_EXPOSURE});
    cmd.aw_cycle = wr.aw_cycle;
    cmd.w_cycle  = wr.w_cycle;

    busy_seen  = -1;
    busy_reads = 0;
    held_data  = new();
    held_addr  = new();
    fork
      begin
        env.axil.write_raw(SUR_REG_TBL_DATA, 32'hDEAD_0001, 4'hF, held_data);
        env.axil.write_raw(SUR_REG_TBL_ADDR, 32'd36, 4'hF, held_addr);
      end
      forever begin
        env.axil.read_raw(SUR_REG_TBL_STATUS, status, resp, ar_cycle, r_cycle);
        if (!status[SUR_TBL_ST_BUSY])
          break;
        busy_seen = ar_cycle;
        busy_reads++;
        if (busy_reads > 5000) begin
          error("the command stayed busy for 5000 reads of TBL_STATUS");
          break;
        end
      end
    join
    env.model.reg_write(SUR_REG_TBL_ADDR, 32'd36, 4'hF);
    writes = '{held_data, held_addr};
    $display("[%0d] TBL_CMD at %0d, BUSY last seen at %0d, TBL_DATA answered at %0d, TBL_ADDR at %0d",
             env.vif.cycle, cmd.w_cycle, busy_seen, held_data.b_cycle, held_addr.b_cycle);
    if (busy_seen < held_addr.b_cycle)
      error($sformatf("BUSY last read 1 at %0d, before TBL_ADDR answered at %0d, so the writes were not shown to be taken while busy",
                      busy_seen, held_addr.b_cycle));
    if (held_data.resp != 2'b00 || held_addr.resp != 2'b00)
      error($sformatf("TBL_DATA and TBL_ADDR written while a write command is busy answered %0d and %0d",
                      held_data.resp, held_addr.resp));
    foreach (writes[i])
      if (writes[i].b_cycle - (writes[i].aw_cycle > writes[i].w_cycle ? writes[i].aw_cycle : writes[i].w_cycle) >
          SUR_AXIL_WAIT)
        error($sformatf("write to 0x%04h while busy answered at %0d, more than %0d cycles after its handshakes",
                        writes[i].addr, writes[i].b_cycle, SUR_AXIL_WAIT));
    env.axil.poll_cmd(cmd);
    env.axil.read_raw(SUR_REG_TBL_DATA, word, resp, ar_cycle, r_cycle);
    env.axil.max_delay = 3;
    env.axil.lock.put();
    cmd.done = 1'b1;
    env.sb.cmd_finished(cmd);
    if (word != 32'hDEAD_0001)
      error($sformatf("TBL_DATA[0] reads 0x%08h after the write of 0xDEAD0001 while busy", word));
    env.wait_quiet();
    env.axil.check_reg(SUR_REG_TBL_ADDR, "TBL_ADDR");
    exposure_is(35, 0, 777, 0, 0, "EXPOSURE written with the captured data", 3);
    exposure_is(36, 0, 0, 0, 0, "account named by the TBL_ADDR write while busy");
  endtask

  task body();
    env.reset();
    env.wait_init();
    evt_setup(16);
    exposure_write();
    position_write();
    bucket_write();
    execid_write();
    order_retire();
    wash_write();
    index_write();
    bad_commands();
    hold_while_busy();
    read_tables();
    read_all_orders();
    env.check_registers();
  endtask
endclass

// A double-bit error in each kind of word an account uses, then its recovery write
class sur_test_dbe_recovery extends sur_recov_test;
  function new(sur_env env);
    super.new(env);
  endfunction

  task recover(int kind, bit [3:0] table_id);
    int              account;
    int              group;
    int              limit_id;
    int              symbol;
    int              session;
    sur_limit_info   limit;
    sur_evt_order    resting;
    sur_order_fields probe;
    sur_cmd          cmd;
    bit [15:0]       address;
    bit [31:0]       exec_id;
    bit [511:0]      data;
    string           name;
    bit              injected;

    account  = 64 * kind + 5;
    group    = 10 + kind;
    limit_id = 10 + kind;
    symbol   = 500 + kind;
    session  = kind % 16;
    exec_id  = 32'h7700_0000 + 32'(kind << 4);
    name     = $sformatf("table %0d", table_id);
    env.put_group(group, SUR_POLICY_REJECT_NEW);
    limit = new();
    env.simple_account(account, group, limit_id, limit);
    env.simple_symbol(symbol, 0, 0, 10_000_000, 1000);
    place(env.order(session, account, symbol, 1'b0, 100, 10_000_000), SUR_RSN_NONE, {name, ": resting order"},
          resting);
    probe = env.order(session, account, symbol, 1'b0, 10, 10_000_000);

    case (table_id)
      SUR_TID_ACCOUNT:  address = 16'(account);
      SUR_TID_LIMIT:    address = 16'(limit_id);
      SUR_TID_GROUP:    address = 16'(group);
      SUR_TID_SYMBOL:   address = 16'(symbol);
      SUR_TID_LOCK:     address = 16'(account >> 6);
      SUR_TID_EXPOSURE: address = 16'(account);
      SUR_TID_POSITION: begin
        sur_position_rec prec = env.model.pos[env.model.pos_key(account, symbol)];
        address = 16'(prec.sub << 15 | prec.set);
      end
      SUR_TID_INDEX: address = 16'(env.model.index_set(env.model.index_key(session, probe.clordid), 0));
      SUR_TID_ORDER: address = 16'(resting.handle());
      SUR_TID_WASH: begin
        sur_wash_entry entry = env.model.wash[env.model.wash_key(group, symbol)];
        address = 16'(entry.sub << 15 | entry.set);
      end
      SUR_TID_BUCKET: address = 16'(account);
      SUR_TID_EXECID: address = 16'(sur_fold(exec_id, 32, 11));
      default: address = '0;
    endcase
    $display("[%0d] %s: double-bit error at 0x%04h for account %0d, symbol %0d", env.vif.cycle, name, address,
             account, symbol);
    double_error(table_id, address, injected);
    if (!injected)
      return;

    // found by an order, or by a fill for the filter
    alarm_log.delete();
    case (table_id)
      SUR_TID_ORDER: expect_order(env.cancel_of(resting.fields), SUR_RSN_ECC, {name, ": cancel over a bad record"});
      SUR_TID_EXECID: begin
        deliver(fill_with(resting, 10, 90, exec_id));
        expect_alarms({name, ": fill over a bad filter set"}, '{SUR_RSN_ECC_DOUBLE}, '{{12'd0, table_id, address}});
      end
      default: expect_order(probe, SUR_RSN_ECC, {name, ": order over a bad word"});
    endcase
    lock_is(account, 1'b1, {name, ": after the error"});

    // clearing the lock does not let the account trade while the word is bad
    if (table_id == SUR_TID_LOCK) begin
      expect_order(probe, SUR_RSN_ACCOUNT_LOCKED, {name, ": the ECC reject rewrote the word all locked"});
      lock_is(account + 1, 1'b1, {name, ": another account of the word"});
    end else begin
      env.clear_lock(account);
      lock_is(account, 1'b0, {name, ": lock cleared"});
      case (table_id)
        SUR_TID_ORDER: expect_order(env.cancel_of(resting.fields), SUR_RSN_ECC, {name, ": the record is still bad"});
        SUR_TID_EXECID: begin
          deliver(fill_with(resting, 10, 90, exec_id));
          expect_alarms({name, ": the set is still bad"}, '{SUR_RSN_ECC_DOUBLE}, '{{12'd0, table_id, address}});
          expect_order(probe, SUR_RSN_ACCOUNT_LOCKED, {name, ": the event locked the account again"});
        end
        default: expect_order(probe, SUR_RSN_ECC, {name, ": the word is still bad"});
      endcase
    end
    env.wait_quiet();

    // recovery write
    case (table_id)
      SUR_TID_ACCOUNT: env.put_account(env.accounts[account]);
      SUR_TID_LIMIT:   env.put_limit(env.limits[limit_id]);
      SUR_TID_GROUP:   env.put_group(group, SUR_POLICY_REJECT_NEW);
      SUR_TID_SYMBOL:  env.put_symbol(env.symbols[symbol]);
      SUR_TID_LOCK: ;
      SUR_TID_EXPOSURE: begin
        data = '0;
        data[SUR_EXP_W-1:0] = env.model.exposure_of(account);
        write_cmd(SUR_TID_EXPOSURE, address, data, 7, cmd);
        status_is(cmd, 5'b00010, {name, ": EXPOSURE write over the bad word"});
      end
      SUR_TID_POSITION: begin
        sur_position_rec prec = env.model.pos[env.model.pos_key(account, symbol)];
        write_cmd(SUR_TID_POSITION, 16'(account), position_data(symbol, prec.net, prec.open_buy, prec.open_sell), 16,
                  cmd);
        if (!cmd.status_obs[SUR_TBL_ST_DOUBLE])
          error({name, ": the POSITION write did not report the bad set"});
      end
      SUR_TID_INDEX: begin
        write_cmd(SUR_TID_INDEX, address, '0, 0, cmd);
        status_is(cmd, 5'b00010, {name, ": INDEX write over the bad bucket"});
      end
      SUR_TID_ORDER: begin
        // a retire does not read the record it overwrites
        retire(resting, cmd);
        status_is(cmd, 5'b00000, {name, ": ORDER write over the bad record"});
      end
      SUR_TID_WASH: begin
        sur_wash_entry entry = env.model.wash.exists(env.model.wash_key(group, symbol)) ?
                               env.model.wash[env.model.wash_key(group, symbol)] : null;
        write_cmd(SUR_TID_WASH, address, 512'(entry == null ? 0 : entry.way), 1, cmd);
        status_is(cmd, 5'b00010, {name, ": WASH write over the bad tag word"});
        if (entry != null)
          forget_wash(entry.key);
      end
      SUR_TID_BUCKET, SUR_TID_EXECID: begin
        write_cmd(table_id, address, '0, 0, cmd);
        status_is(cmd, 5'b00000, {name, ": write that reads nothing"});
      end
      default: ;
    endcase
    env.clear_lock(account);

    // checked as usual again
    alarm_log.delete();
    if (table_id == SUR_TID_EXECID) begin
      deliver(fill_with(resting, 10, 90, exec_id));
      expect_none({name, ": the fill applies after the EXECID write"});
    end
    expect_order(probe, SUR_RSN_NONE, {name, ": order after the recovery write"});
    if (table_id == SUR_TID_ORDER)
      expect_order(env.cancel_of(resting.fields), SUR_RSN_UNKNOWN_ORDER, {name, ": the retired order is gone"});
    else
      expect_order(env.cancel_of(resting.fields), SUR_RSN_NONE, {name, ": cancel of the resting order"});
    env.wait_quiet();
    $display("[%0d] %s recovered", env.vif.cycle, name);
  endtask

  task body();
    bit [3:0] kinds[$];
    kinds = '{SUR_TID_ACCOUNT, SUR_TID_LIMIT, SUR_TID_GROUP, SUR_TID_SYMBOL, SUR_TID_LOCK, SUR_TID_EXPOSURE,
              SUR_TID_POSITION, SUR_TID_INDEX, SUR_TID_ORDER, SUR_TID_WASH, SUR_TID_BUCKET, SUR_TID_EXECID};
    start_log();
    // a reset before each kind, so that a fault in one leaves the others alone
    foreach (kinds[i]) begin
      env.reset();
      env.wait_init();
      env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
      recover(i + 1, kinds[i]);
      read_tables();
      read_all_orders();
      env.check_registers();
    end
  endtask
endclass

// REASON_COUNT after every verdict reason, every event alarm and dropped alarms
class sur_test_reason_counts extends sur_recov_test;
  int alarm_base[256];

  function new(sur_env env);
    super.new(env);
  endfunction

  function bit [31:0] count_expect(int code);
    if (code < SUR_RSN_EV_GARBAGE)
      return env.model.reason_count[code];
    if (code <= SUR_RSN_EV_OVERFILL)
      return env.model.alarms_raised[code] - alarm_base[code];
    if (code == SUR_RSN_ECC_SINGLE)
      return env.model.ecc_singles;
    if (code == SUR_RSN_ECC_DOUBLE)
      return env.model.ecc_doubles;
    return '0;
  endfunction

  task check_counts(string what);
    int codes[$];
    for (int code = 0; code <= 8'h4F; code++)
      codes.push_back(code);
    codes.push_back(8'h80);
    codes.push_back(8'hFF);
    env.wait_quiet();
    foreach (codes[i]) begin
      bit [31:0] data;
      bit [1:0]  resp;
      env.axil.read(SUR_REG_REASON_COUNT + 16'(4 * codes[i]), data, resp);
      if (resp != 2'b00)
        error($sformatf("%s: REASON_COUNT[0x%02h] answered %0d", what, codes[i], resp));
      if (data != count_expect(codes[i]))
        error($sformatf("%s: REASON_COUNT[0x%02h] (%s) reads %0d, model %0d", what, codes[i],
                        sur_reason_name(codes[i]), data, count_expect(codes[i])));
    end
  endtask

  // field checks of the sanitizer
  task field_reasons(int session, int account, int symbol);
    sur_order_fields fields;
    put(truncated(env.order(session, account, symbol)));
    put(too_long(env.order(session, account, symbol), 3));
    put(tuser_bad(env.order(session, account, symbol), 0));
    put(flipped(env.order(session, account, symbol), 80));
    put(wrong_seq(env.order(session, account, symbol), 5));
    fields = env.order(session, account, symbol);
    fields.msg = 8'd0;
    expect_order(fields, SUR_RSN_MSG_TYPE, "message type 0");
    fields = env.order(session, account, symbol);
    fields.side = 0;
    expect_order(fields, SUR_RSN_SIDE, "side 0");
    fields = env.order(session, account, symbol);
    fields.otype = 0;
    expect_order(fields, SUR_RSN_ORDER_TYPE, "order type 0");
    expect_order(env.order(session, account, symbol, 1'b0, 0), SUR_RSN_QTY_ZERO, "quantity 0");
    expect_order(env.order(session, account, symbol, 1'b0, 32'h8000_0000), SUR_RSN_QTY_RANGE, "quantity 2^31");
    fields = env.order(session, account, symbol);
    fields.lot = 4;
    expect_order(fields, SUR_RSN_LOT, "lot code 4");
    fields = env.order(session, account, symbol);
    fields.tick = 5;
    expect_order(fields, SUR_RSN_TICK, "tick code 5");
    expect_order(env.order(session, account, symbol, 1'b0, 100, 0), SUR_RSN_PRICE, "limit price 0");
  endtask

  task check_reasons(int account, int symbol);
    sur_limit_info limit;
    bit            injected;

    // memory errors: a single in the account word, a double in the limit record
    flip(SUR_TID_ACCOUNT, 16'(account), 3, -1, injected);
    expect_order(env.order(1, account, symbol, 1'b0, 101, 10_000_000), SUR_RSN_NONE, "over a single-bit error");
    env.put_account(env.accounts[account]);
    limit = env.limits[env.accounts[account].limit];
    double_error(SUR_TID_LIMIT, 16'(limit.id), injected);
    expect_order(env.order(1, account, symbol, 1'b0, 102, 10_000_000), SUR_RSN_ECC, "over a double-bit error");
    env.wait_quiet();
    env.put_limit(limit);
    expect_order(env.order(1, account, symbol, 1'b0, 103, 10_000_000), SUR_RSN_ACCOUNT_LOCKED, "locked by the ECC reject");
    env.clear_lock(account);

    // throttles and the repeat window
    env.write_reg(SUR_REG_THR_SESS, 1);
    expect_order(env.order(2, account, symbol, 1'b0, 104, 10_000_000), SUR_RSN_NONE, "session token");
    expect_order(env.order(2, account, symbol, 1'b0, 105, 10_000_000), SUR_RSN_THROTTLE_SESS, "no session token");
    env.write_reg(SUR_REG_THR_SESS, 0);
    env.write_reg(SUR_REG_THR_ACCT, 1);
    expect_order(env.order(3, account, symbol, 1'b0, 106, 10_000_000), SUR_RSN_NONE, "account token");
    expect_order(env.order(3, account, symbol, 1'b0, 107, 10_000_000), SUR_RSN_THROTTLE_ACCT, "no account token");
    env.write_reg(SUR_REG_THR_ACCT, 0);
    env.write_reg(SUR_REG_REPEAT_NS_LO, 32'hFFFF_FFFF);
    expect_order(env.order(4, account, symbol, 1'b0, 108, 10_000_000), SUR_RSN_NONE, "fingerprint");
    expect_order(env.order(4, account, symbol, 1'b0, 108, 10_000_000), SUR_RSN_REPEAT, "the same order again");
    env.write_reg(SUR_REG_REPEAT_NS_LO, 0);
  endtask

  task wash_reasons();
    sur_evt_order resting;
    // group 41 cancels the old order, group 42 rejects the new one
    place(buy(201, 601, 100), SUR_RSN_NONE, "resting buy, CANCEL_OLD", resting);
    expect_order(sell(202, 601, 100), SUR_RSN_WASH_RETRY, "cross under CANCEL_OLD");
    expect_order(sell(202, 601, 100), SUR_RSN_WASH_PENDING, "cross of a slot with a gate cancel pending");
    place(buy(203, 602, 100), SUR_RSN_NONE, "resting buy, REJECT_NEW", resting);
    expect_order(sell(204, 602, 100), SUR_RSN_WASH_CROSS, "cross under REJECT_NEW");
    for (int i = 0; i < 16; i++)
      expect_order(buy(205, 603, 10 + i), SUR_RSN_NONE, "buy side of one wash entry");
    expect_order(buy(205, 603, 50), SUR_RSN_WASH_SIDE_FULL, "seventeenth buy");
  endtask

  task event_alarms();
    sur_evt_order first;
    sur_evt_order second;
    bit [255:0]   data;
    place(buy(206, 604, 100), SUR_RSN_NONE, "order for events", first);
    place(buy(206, 605, 100), SUR_RSN_NONE, "order to overfill", second);
    alarm_log.delete();
    data = report(SUR_EV_ACK, first, 100);
    data[SUR_E_TYPE +: 8] = 8'd0;
    deliver(data);
    deliver(beat(SUR_EV_ACK, first.fields.session, 32'h0000_7FFF, 0, 100));
    deliver(beat(SUR_EV_ACK, first.fields.session, {first.token[31:15] + 17'd1, first.token[14:0]},
                 first.fields.clordid[31:0], 100));
    deliver(beat(SUR_EV_ACK, first.fields.session + 4'd1, first.token, first.fields.clordid[31:0], 100));
    deliver(report(SUR_EV_ACK, first, 99));
    deliver(fill_with(first, 10, 90, 32'h6600_0001));
    deliver(beat(SUR_EV_ACK, first.fields.session, first.token, first.fields.clordid[31:0], 90));
    data = report(SUR_EV_CANCEL_REJ, first, 90);
    data[SUR_E_EXEC_ID +: 32] = 32'h6600_0001;
    deliver(data);
    deliver(fill(second, 200, 0));
    expect_alarms("one event per alarm code",
                  '{SUR_RSN_EV_GARBAGE, SUR_RSN_EV_UNKNOWN, SUR_RSN_EV_STALE, SUR_RSN_EV_MISMATCH, SUR_RSN_EV_LEAVES,
                    SUR_RSN_EV_STATE, SUR_RSN_EV_DUP_EXEC, SUR_RSN_EV_OVERFILL}, .check_detail(1'b0));
  endtask

  // The reject stream held while garbage events raise alarms: the notice queue fills, and the
  // alarms beyond it are dropped, counted in NOTICE_DROPS and still counted in REASON_COUNT.
  task dropped_alarms();
    bit [255:0] data;
    bit [31:0]  drops;
    int         missing;
    env.wait_quiet();
    env.write_reg(SUR_REG_NOTICE_DROPS, 0);
    env.rej_sink.hold = 1'b1;
    data = '0;
    for (int i = 0; i < 300; i++) begin
      data[SUR_E_EXEC_ID +: 32] = 32'h6700_0000 + i;
      post(data);
    end
    for (int waited = 0; waited < 5000 && env.edrv.queued > 0; waited++)
      env.wait_cycles(1);
    if (env.edrv.queued > 0)
      error($sformatf("the event port took no beat for 5000 cycles with %0d queued while the reject stream was held",
                      env.edrv.queued));
    env.wait_cycles(200);
    env.rej_sink.hold = 1'b0;
    env.wait_cycles(2000);
    settle();
    env.axil.read_ok(SUR_REG_NOTICE_DROPS, drops);
    missing = 0;
    for (int i = env.sb.notices_exp.size() - 1; i >= 0; i--)
      if (env.sb.notices_exp[i].beat[SUR_R_REASON +: 8] == SUR_RSN_EV_GARBAGE) begin
        missing++;
        env.sb.notices_exp.delete(i);
      end
    env.sb.alarm_matched = env.sb.alarm_seq;
    $display("[%0d] reject stream held: %0d of 300 alarms missing, NOTICE_DROPS %0d", env.vif.cycle, missing, drops);
    if (drops == 0)
      error("no alarm was dropped while the reject stream was held for 300 alarms");
    if (drops != missing)
      error($sformatf("NOTICE_DROPS reads %0d, but %0d alarms never came", drops, missing));
    if (drops != 0)
      env.model.irq_status[SUR_IRQ_NOTICE_DROP] = 1'b1;
    alarm_log.delete();
  endtask

  // fills the sets of one position key with POSITION writes, then an order on a ninth pair
  task position_full(int account, int symbol);
    sur_cmd    cmd;
    int        fillers[$];
    bit [27:0] key;
    int        sets[2];
    key = env.model.pos_key(account, symbol);
    for (int sub = 0; sub < 2; sub++)
      sets[sub] = env.model.pos_set(key, sub);
    for (int other = symbol + 1; other < SUR_SYMBOLS && fillers.size() < 2 * SUR_POS_WAYS; other++) begin
      bit [27:0] pair = env.model.pos_key(account, other);
      if (env.model.pos_set(pair, 0) == sets[0] && env.model.pos_set(pair, 1) == sets[1])
        fillers.push_back(other);
    end
    foreach (fillers[i])
      write_cmd(SUR_TID_POSITION, 16'(account), position_data(fillers[i], 0, 0, 0), 16, cmd);
    expect_order(buy(account, symbol, 100), SUR_RSN_POSITION_FULL, "both position sets full");
  endtask

  // nine client order IDs whose index sets are the same two
  task index_full(int account, int symbol);
    sur_order_fields fields;
    bit [63:0]       ids[$];
    int              sets[2];
    bit [63:0]       id;
    int              session;
    session = account % 16;
    id      = 64'h1D00_0000_0000_0001;
    for (int sub = 0; sub < 2; sub++)
      sets[sub] = env.model.index_set(env.model.index_key(session, id), sub);
    ids.push_back(id);
    for (int i = 1; i < 200000 && ids.size() < 2 * 4 + 1; i++) begin
      bit [67:0] key;
      id  = 64'h1D00_0000_0000_0001 + 64'(i) * 64'h0000_0001_0000_0F01;
      key = env.model.index_key(session, id);
      if (env.model.index_set(key, 0) == sets[0] && env.model.index_set(key, 1) == sets[1])
        ids.push_back(id);
    end
    foreach (ids[i]) begin
      fields = buy(account, symbol, 10 + i);
      fields.clordid = ids[i];
      expect_order(fields, i == ids.size() - 1 ? SUR_RSN_INDEX_FULL : -1, "into one pair of index sets");
    end
  endtask

  task orders_full(int account);
    int count;
    env.wait_quiet();
    count = 0;
    while (env.model.free_list.size() > 0 && count < 4 * env.cfg.orders) begin
      expect_order(buy(account, 610 + count / 16, 1 + count), -1, "filling the handles");
      env.wait_quiet();
      count++;
    end
    expect_order(buy(account, 609, 5), SUR_RSN_ORDERS_FULL, "every handle taken");
  endtask

  task body();
    sur_test_reasons reasons = new(env);
    sur_limit_info   limit;
    bit [31:0]       data;
    int              codes[$];

    foreach (alarm_base[code])
      alarm_base[code] = env.model.alarms_raised[code];
    reasons.body();

    env.axil.max_delay = 0;
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    env.put_group(41, SUR_POLICY_CANCEL_OLD);
    env.put_group(42, SUR_POLICY_REJECT_NEW);
    limit = new();
    env.simple_account(201, 41, 60, limit);
    env.simple_account(202, 41, 60);
    for (int account = 203; account < 210; account++)
      env.simple_account(account, 42, 60);
    for (int symbol = 600; symbol < 640; symbol++)
      env.simple_symbol(symbol, 0, 0, 10_000_000, 1000);
    env.axil.max_delay = 3;
    start_log();

    field_reasons(14, 203, 600);
    check_reasons(207, 600);
    wash_reasons();
    event_alarms();
    check_counts("after the verdicts and alarms");
    dropped_alarms();
    position_full(208, 606);
    index_full(209, 607);
    orders_full(208);
    check_counts("after the table-full reasons");

    // every code the gate can give has been driven
    for (int code = 0; code <= SUR_RSN_EV_OVERFILL; code++)
      if (!(code inside {8'h0E, 8'h0F, SUR_RSN_WASH_SET_FULL} || (code > SUR_RSN_WASH_RETRY && code < 8'h40)) &&
          count_expect(code) == 0)
        error($sformatf("REASON_COUNT[0x%02h] (%s) was never driven", code, sur_reason_name(code)));

    // a write clears, and 0x48 and 0x49 are ECC_SINGLES and ECC_DOUBLES
    codes = '{0, SUR_RSN_ECC, SUR_RSN_EV_UNKNOWN, SUR_RSN_ECC_SINGLE, SUR_RSN_ECC_DOUBLE};
    foreach (codes[i]) begin
      env.axil.write_ok(SUR_REG_REASON_COUNT + 16'(4 * codes[i]), 32'h1234);
      if (codes[i] >= SUR_RSN_EV_GARBAGE && codes[i] <= SUR_RSN_EV_OVERFILL)
        alarm_base[codes[i]] = env.model.alarms_raised[codes[i]];
    end
    env.model.reg_write(SUR_REG_ECC_SINGLES, 0, 4'hF);
    env.model.reg_write(SUR_REG_ECC_DOUBLES, 0, 4'hF);
    check_counts("after the clearing writes");
    env.axil.check_reg(SUR_REG_ECC_SINGLES, "ECC_SINGLES");
    env.axil.check_reg(SUR_REG_ECC_DOUBLES, "ECC_DOUBLES");

    // IRQ_STATUS.ALARM comes from an event alarm
    env.axil.write_ok(SUR_REG_IRQ_STATUS, 32'hF);
    env.axil.read_ok(SUR_REG_IRQ_STATUS, data);
    if (data[SUR_IRQ_ALARM])
      error("IRQ_STATUS.ALARM still set after the W1C write");
    deliver(beat(SUR_EV_ACK, 0, 32'h0000_7FFF, 0, 100));
    env.axil.read_ok(SUR_REG_IRQ_STATUS, data);
    if (!data[SUR_IRQ_ALARM])
      error("IRQ_STATUS.ALARM not set by an EV_UNKNOWN alarm");
    check_counts("after the last alarm");
    env.check_registers();
  endtask
endclass

// A double-bit error in the tag of the way that holds a wash entry. Five keys share both candidate
// sets, so the entry of group 9 and symbol 7 goes into way 2 of its set in sub-table 0, behind the
// entries of four other groups in ways 0 and 1 of both sets.
class sur_test_wash_tag_double extends sur_recov_test;
  localparam int PROBE = 95;

  bit [11:0] groups[5];
  int        symbols[5];
  bit [25:0] keys[5];
  bit        subs[5];
  int        ways[5];
  int        set0;
  bit [31:0] tag_word;
  bit [31:0] singles_mark;
  bit [31:0] doubles_mark;
  longint    tlast_cycles[$];

  function new(sur_env env);
    super.new(env);
    // Both hashes are linear, and at W = 12 each change of group and symbol below hashes to zero
    // in both sub-tables, so every key keeps sets 0x5A5 and 0x8F4 of group 9 and symbol 7. This
    // holds at full size only, which setup() checks.
    groups  = '{12'd9, 12'd9 ^ 12'h049, 12'd9 ^ 12'h092, 12'd9 ^ 12'hB0F, 12'd9 ^ 12'h0DB};
    symbols = '{7, 7 ^ 'h19A1, 7 ^ 'h3342, 7 ^ 'h168B, 7 ^ 'h2AE3};
    subs    = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b1};
    ways    = '{2, 0, 0, 1, 1};
  endfunction

  function int account_of(int key);
    return 90 + key;
  endfunction

  task watch_tlast();
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.rst_n === 1'b1 && env.vif.s_ord_tvalid === 1'b1 && env.vif.s_ord_tready === 1'b1 &&
          env.vif.s_ord_tlast === 1'b1)
        tlast_cycles.push_back(longint'(env.vif.cycle));
    end
  endtask

  // tables and one resting buy on each other key, placed in the order that fills ways 0 and 1
  task setup(output bit ok);
    sur_evt_order resting;
    ok = 1'b0;
    env.reset();
    env.wait_init();
    env.axil.max_delay = 0;
    foreach (groups[i]) begin
      env.put_group(groups[i], SUR_POLICY_REJECT_NEW);
      env.simple_account(account_of(i), groups[i], 1);
      env.simple_symbol(symbols[i], 0, 0, 10_000_000, 1000);
    end
    env.simple_account(PROBE, groups[0], 1);
    env.axil.max_delay = 3;
    env.write_reg(SUR_REG_IRQ_ENABLE, 32'hF);
    start_log();
    egress_log.delete();
    reject_log.delete();
    evt_cycles.delete();
    tlast_cycles.delete();
    singles_mark = '0;
    doubles_mark = '0;
    foreach (keys[i]) begin
      keys[i] = env.model.wash_key(groups[i], symbols[i]);
      if (env.model.wash_set(keys[i], 0) != env.model.wash_set(keys[0], 0) ||
          env.model.wash_set(keys[i], 1) != env.model.wash_set(keys[0], 1)) begin
        error($sformatf("group %0d and symbol %0d do not share the wash sets of group 9 and symbol 7", groups[i],
                        symbols[i]));
        return;
      end
    end
    set0     = env.model.wash_set(keys[0], 0);
    tag_word = {12'd0, SUR_TID_WASH, 16'(set0)};
    for (int i = 1; i < 5; i++)
      place(buy(account_of(i), symbols[i]), SUR_RSN_NONE, $sformatf("resting buy of group %0d", groups[i]), resting);
    ok = 1'b1;
    alarm_log.delete();
  endtask

  // The model's place of an entry, which the WASH read of its way then checks against the gate
  task entry_at(int key, bit sub, int way, output bit ok);
    sur_wash_entry went;
    sur_cmd        cmd;
    ok = 1'b0;
    env.wait_quiet();
    if (!env.model.wash.exists(keys[key])) begin
      error($sformatf("no wash entry for group %0d and symbol %0d", groups[key], symbols[key]));
      return;
    end
    went = env.model.wash[keys[key]];
    if (went.sub != sub || went.way != way) begin
      error($sformatf("the entry of group %0d and symbol %0d is in sub-table %0d, way %0d, not %0d and %0d",
                      groups[key], symbols[key], went.sub, went.way, sub, way));
      return;
    end
    env.table_read(SUR_TID_WASH, 16'(went.sub << 15 | went.set), cmd, 16'(went.way));
    ok = 1'b1;
  endtask

  task plant_tag(int way, int bit_a, int bit_b);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_wash(1'b0, 1'b0, set0, way, 1'b0, bit_a, bit_b, ok, bits);
    if (!ok || bits == 0) begin
      error("no RAM path for the wash tags");
      return;
    end
    env.model.inject_tag(1'b0, set0, way, bit_b < 0 ? 1 : 2);
  endtask

  // a single-bit error in the buy half of a payload word
  task plant_payload(int way, int bit_index);
    bit ok;
    int bits;
    env.wait_quiet();
    env.inject_wash(1'b1, 1'b0, set0, way, 1'b0, bit_index, -1, ok, bits);
    if (!ok || bits == 0) begin
      error("no RAM path for the wash payload");
      return;
    end
    env.model.inject_payload(1'b0, set0, way, 1);
  endtask

  // ECC_SINGLES and ECC_DOUBLES against hand-worked counts since the last call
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

  // alarms since the last check, in any order
  task alarms_are(string what, bit [7:0] codes[$]);
    bit [7:0] seen[$];
    settle();
    foreach (alarm_log[i])
      seen.push_back(alarm_log[i][SUR_R_REASON +: 8]);
    seen.sort();
    codes.sort();
    if (seen != codes)
      error($sformatf("%s: %0d alarms, expected %0d", what, seen.size(), codes.size()));
    alarm_log.delete();
  endtask

  function int verdict_of(sur_order_fields fields);
    for (int i = egress_log.size() - 1; i >= 0; i--)
      if (egress_log[i].data[SUR_G_MSG +: 8] != SUR_EGR_GATE_CANCEL &&
          egress_log[i].data[SUR_G_CLORDID_LO +: 32] == fields.clordid[31:0] && egress_log[i].dest == fields.session)
        return SUR_RSN_NONE;
    for (int i = reject_log.size() - 1; i >= 0; i--)
      if (reject_log[i][SUR_R_CLORDID +: 64] == fields.clordid && reject_log[i][SUR_R_SESSION +: 4] == fields.session)
        return reject_log[i][SUR_R_REASON +: 8];
    return -1;
  endfunction

  task orders_and_commands();
    sur_evt_order first;
    sur_evt_order second;
    sur_evt_order again;
    sur_cmd       cmd;
    bit [511:0]   data;
    bit           ok;

    setup(ok);
    if (!ok)
      return;
    place(buy(account_of(0), symbols[0], 100, 10_000_000), SUR_RSN_NONE, "first buy of group 9", first);
    place(buy(account_of(0), symbols[0], 100, 9_990_000), SUR_RSN_NONE, "second buy of group 9", second);
    foreach (keys[i]) begin
      entry_at(i, subs[i], ways[i], ok);
      if (!ok)
        return;
    end
    $display("[%0d] entry of group 9 and symbol 7 in way 2 of set 0x%03h of sub-table 0", env.vif.cycle, set0);

    // single-bit errors in the tag and in the payload word, each read once through the control port
    plant_tag(2, 8, -1);
    env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd2);
    status_is(cmd, 5'b00100, "WASH read of way 2 over a single-bit error in its tag");
    plant_tag(2, 8, -1);
    plant_payload(2, 100);
    env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd2);
    status_is(cmd, 5'b00100, "WASH read of way 2 over a single-bit error in its payload word");
    ecc_counts(2, 0, "single-bit errors read through the control port");

    plant_tag(2, 4, 5);
    plant_payload(0, 200);
    ecc_counts(0, 0, "after planting");

    // orders on the key: the entry is not found, and its payload error is not counted
    expect_order(buy(PROBE, symbols[0], 100, 10_000_000), SUR_RSN_ECC, "new order on the key behind the bad tag");
    expect_one("new order", SUR_RSN_ECC_DOUBLE, tag_word);
    ecc_counts(0, 1, "new order");
    lock_is(PROBE, 1'b1, "account of the new order");
    expect_order(env.replace_of(first.fields, 100, 10_010_000), SUR_RSN_ECC, "replace of the first buy");
    expect_one("replace", SUR_RSN_ECC_DOUBLE, tag_word);
    ecc_counts(0, 1, "replace");
    lock_is(account_of(0), 1'b1, "account of the replace");
    order_state(first, SUR_ST_SENT, "the first buy after its replace was refused");

    // other keys of the set find their own entries and count their own payload words
    expect_order(buy(account_of(1), symbols[1]), SUR_RSN_ECC, "order whose entry is in way 0 of the set");
    expect_one("order of way 0", SUR_RSN_ECC_DOUBLE, tag_word);
    ecc_counts(1, 1, "order of way 0, with a single-bit error in its own payload word");
    expect_order(buy(account_of(2), symbols[2]), SUR_RSN_ECC, "order whose entry is in sub-table 1");
    expect_one("order of sub-table 1", SUR_RSN_ECC_DOUBLE, tag_word);
    ecc_counts(0, 1, "order of sub-table 1");

    // WASH reads: the tag word of the set and the payload word of the named way
    env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd2);
    status_is(cmd, 5'b00110, "WASH read of way 2");
    env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd0);
    status_is(cmd, 5'b00110, "WASH read of way 0");
    alarms_are("WASH reads", '{SUR_RSN_ECC_DOUBLE, SUR_RSN_ECC_DOUBLE});
    ecc_counts(2, 2, "WASH reads");

    // a close reads the payload word that WASH_LOC names and no tag
    deliver(report(SUR_EV_CANCEL_ACK, first, 0));
    expect_none("CANCEL_ACK of the first buy");
    ecc_counts(1, 0, "CANCEL_ACK of the first buy");
    order_state(first, SUR_ST_FREE, "the first buy after its CANCEL_ACK");
    exposure_is(account_of(0), 999_000_000, 0, 0, 1, "after the CANCEL_ACK");

    // the retire of the last slot removes the entry and writes a zero tag over the bad one
    plant_payload(2, 300);
    retire(second, cmd);
    status_is(cmd, 5'b00100, "retire of the second buy");
    expect_none("retire");
    ecc_counts(1, 0, "retire");
    env.peek_mem(SUR_TID_ORDER, second.handle(), data, ok);
    if (ok && (data[SUR_ORD_STATE +: 3] != SUR_ST_FREE || data[SUR_ORD_GEN +: 17] != second.token[31:15] + 17'd1))
      error($sformatf("the retired record holds state %0d and generation %0d", data[SUR_ORD_STATE +: 3],
                      data[SUR_ORD_GEN +: 17]));
    env.peek_mem(SUR_TID_EXPOSURE, account_of(0), data, ok);
    if (ok && data[SUR_EXP_WORKING +: 16] != 1)
      error($sformatf("the retire changed the working count to %0d", data[SUR_EXP_WORKING +: 16]));
    if (env.model.fault_at(SUR_TID_WASH, 16'(set0)) != 0)
      error("the model still holds the tag error after the entry was removed");
    env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'd2);
    status_is(cmd, 5'b00000, "WASH read of way 2 after the retire");
    if (cmd.read_obs[SUR_WR_VALID])
      error("way 2 still holds an entry after the retire of its last slot");

    env.clear_lock(PROBE);
    env.clear_lock(account_of(0));
    place(buy(PROBE, symbols[0], 100, 10_000_000), SUR_RSN_NONE, "new order on the key after the retire", again);
    entry_at(0, 1'b0, 2, ok);
    ecc_counts(0, 0, "orders after the retire");

    // a WASH write over the bad tag empties every way of the set
    plant_tag(2, 26, 27);
    plant_payload(2, 400);
    write_cmd(SUR_TID_WASH, 16'(set0), 512'(2), 1, cmd);
    status_is(cmd, 5'b00110, "WASH write of way 2");
    expect_one("WASH write", SUR_RSN_ECC_DOUBLE, tag_word);
    ecc_counts(1, 1, "WASH write");
    for (int i = 0; i < 5; i++)
      if (!subs[i])
        forget_wash(keys[i]);
    for (int way = 0; way < 3; way++) begin
      env.table_read(SUR_TID_WASH, 16'(set0), cmd, 16'(way));
      if (cmd.read_obs[SUR_WR_VALID])
        error($sformatf("way %0d of the set still holds an entry after the WASH write", way));
    end
    env.clear_lock(account_of(1));
    expect_order(buy(PROBE, symbols[0], 100, 9_980_000), SUR_RSN_NONE, "order on the key after the WASH write");
    expect_order(buy(account_of(1), symbols[1]), SUR_RSN_NONE, "order of way 0 after the WASH write");
    entry_at(0, 1'b0, 0, ok);
    ecc_counts(0, 0, "orders after the WASH write");
    read_tables();
    read_all_orders();
    env.check_registers();
  endtask

  // The example of the specification: a fill that closes the entry's last slot, and a buy of the
  // key whose last beat follows the fill beat by gap cycles. The first gap at which the buy's stamp
  // counts the fill puts the fill one slot ahead of the buy. Each gap starts from a reset.
  task try_gap(int gap, bit commit, output bit counted);
    sur_evt_order    rest;
    sur_order_fields buy_fields;
    bit [255:0]      close;
    int              ops_before;
    int              evt_mark;
    int              ord_mark;
    longint          stamp;
    int              reason;
    string           what;
    bit              ok;

    counted = 1'b0;
    setup(ok);
    if (!ok)
      return;
    place(buy(account_of(0), symbols[0], 100, 10_000_000), SUR_RSN_NONE, "the only buy of group 9", rest);
    entry_at(0, 1'b0, 2, ok);
    if (!ok)
      return;
    what = $sformatf("buy %0d cycles after a %s", gap, commit ? "closing fill" : "fill that does not commit");
    plant_tag(2, 0, 30);
    ecc_counts(0, 0, {what, ": before"});
    buy_fields = buy(PROBE, symbols[0], 100, 10_000_000);
    close      = fill(rest, 100, commit ? 0 : 5);
    ops_before = env.sb.evt_ops_accepted;
    evt_mark   = evt_cycles.size();
    ord_mark   = tlast_cycles.size();
    if (gap >= 1) begin
      post(close);
      env.wait_cycles(gap - 1);
      expect_order(buy_fields, -1, what);
    end else begin
      expect_order(buy_fields, -1, what);
      env.wait_cycles(1);
      post(close);
    end
    settle();
    stamp   = stamp_of(buy_fields);
    counted = stamp >= 0 && stamp[15:0] != 16'(ops_before);
    reason  = verdict_of(buy_fields);
    if (evt_cycles.size() > evt_mark && tlast_cycles.size() > ord_mark)
      $display("[%0d] %s: last beat %0d cycles after the fill beat, fill %s, verdict %s", env.vif.cycle, what,
               tlast_cycles[ord_mark] - evt_cycles[evt_mark], counted ? "ahead" : "behind",
               reason < 0 ? "none" : sur_reason_name(reason));
    if (counted && commit && reason != SUR_RSN_NONE)
      error($sformatf("%s: the fill was ahead and freed the last slot, but the buy got %s", what,
                      sur_reason_name(reason)));
    if ((!counted || !commit) && reason != SUR_RSN_ECC)
      error($sformatf("%s: the bad tag was still in place, but the buy got %s", what, sur_reason_name(reason)));
    if (commit)
      alarms_are(what, '{SUR_RSN_ECC_DOUBLE});
    else
      alarms_are(what, '{SUR_RSN_ECC_DOUBLE, SUR_RSN_EV_LEAVES});
    ecc_counts(0, 1, what);
    read_books();
    env.check_registers();
  endtask

  task close_ahead_of_buy();
    bit counted;
    int first_ahead;
    first_ahead = -1;
    for (int gap = 0; gap <= 8 && (first_ahead < 0 || gap <= first_ahead + 3); gap++) begin
      try_gap(gap, 1'b1, counted);
      if (counted && first_ahead < 0)
        first_ahead = gap;
      if (!counted && first_ahead >= 0)
        error($sformatf("the fill was ahead of a buy %0d cycles after it but not of one %0d cycles after", first_ahead,
                        gap));
    end
    if (first_ahead <= 0) begin
      error($sformatf("no gap put the fill one slot ahead of the buy (first gap with the fill ahead: %0d)",
                      first_ahead));
      return;
    end
    $display("[%0d] the fill launches one slot ahead of a buy whose last beat comes %0d cycles after it",
             env.vif.cycle, first_ahead);
    try_gap(first_ahead, 1'b0, counted);
    if (!counted)
      error("the fill that does not commit was not ahead of the buy");
  endtask

  task body();
    fork
      watch_tlast();
    join_none
    orders_and_commands();
    close_ahead_of_buy();
  endtask
endclass

function automatic sur_test sur_make_recov_test(string name, sur_env env);
  case (name)
    "tbl_writes": begin
      sur_test_tbl_writes test = new(env);
      return test;
    end
    "dbe_recovery": begin
      sur_test_dbe_recovery test = new(env);
      return test;
    end
    "reason_counts": begin
      sur_test_reason_counts test = new(env);
      return test;
    end
    "wash_tag_double": begin
      sur_test_wash_tag_double test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction

`endif
