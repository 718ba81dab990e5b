// Control-port test

class sur_test_axil extends sur_evt_test;
  sur_axil_bound bound;
  int            exposure_accounts[2] = '{100, 102};

  function new(sur_env env);
    super.new(env);
    bound = new(env.vif, env.sb);
  endfunction

  // One write with the agent locked by the caller. The model sees it only when asked, because a
  // refused TBL_CMD must not count as a command.
  task put(bit [15:0] addr, bit [31:0] data, bit [1:0] expect_resp, string what, output sur_regwr wr,
           input bit [3:0] strb = 4'hF);
    wr = new();
    env.axil.write_raw(addr, data, strb, wr);
    if (wr.resp != expect_resp)
      error($sformatf("%s: write of 0x%08h to 0x%04h answered %0d, expected %0d", what, data, addr, wr.resp,
                      expect_resp));
  endtask

  task get(bit [15:0] addr, output bit [31:0] data, input bit [1:0] expect_resp, string what);
    bit [1:0] resp;
    longint   ar_cycle;
    longint   r_cycle;
    env.axil.read_raw(addr, data, resp, ar_cycle, r_cycle);
    if (resp != expect_resp)
      error($sformatf("%s: read of 0x%04h answered %0d, expected %0d", what, addr, resp, expect_resp));
  endtask

  task is_busy(string what, output bit busy);
    bit [31:0] status;
    get(SUR_REG_TBL_STATUS, status, 2'b00, what);
    busy = status[SUR_TBL_ST_BUSY];
    if (!busy)
      error($sformatf("%s: the command was no longer busy, so the case was not shown", what));
  endtask

  // Record and address written, then TBL_CMD, as software does
  task start_cmd(bit [3:0] table_id, bit write, bit [15:0] addr, bit [511:0] data, int words, int read_words,
                 output sur_cmd cmd);
    sur_regwr wr;
    cmd          = new();
    cmd.table_id = table_id;
    cmd.write    = write;
    cmd.addr     = addr;
    cmd.data     = data;
    cmd.words    = read_words;
    for (int w = 0; w < words; w++)
      put(SUR_REG_TBL_DATA + 16'(4 * w), data[32 * w +: 32], 2'b00, "record before the command", wr);
    put(SUR_REG_TBL_ADDR, {16'd0, addr}, 2'b00, "address before the command", wr);
    env.model.reg_write(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF);
    env.sb.cmd_issued(cmd);
    put(SUR_REG_TBL_CMD, {23'd0, write, 4'd0, table_id}, 2'b00, "TBL_CMD", wr);
    env.model.tbl_cmd_write({23'd0, write, 4'd0, table_id});
    cmd.aw_cycle = wr.aw_cycle;
    cmd.w_cycle  = wr.w_cycle;
  endtask

  // TBL_CMD written while a command is busy must be refused. One that is taken all the same is
  // handed to the model as a command of its own, so that the checks after it still hold.
  task refused_cmd(bit [3:0] table_id, bit write, bit [15:0] addr, bit [511:0] data, int read_words, string what,
                   output sur_cmd extra);
    sur_regwr wr;
    extra = null;
    put(SUR_REG_TBL_CMD, {23'd0, write, 4'd0, table_id}, 2'b10, what, wr);
    if (wr.resp != 2'b00)
      return;
    extra          = new();
    extra.table_id = table_id;
    extra.write    = write;
    extra.addr     = addr;
    extra.data     = data;
    extra.words    = read_words;
    extra.aw_cycle = wr.aw_cycle;
    extra.w_cycle  = wr.w_cycle;
    env.sb.cmd_issued(extra);
    env.model.tbl_cmd_write({23'd0, write, 4'd0, table_id});
  endtask

  task end_cmd(sur_cmd cmd);
    env.axil.poll_cmd(cmd);
    cmd.done = 1'b1;
    env.sb.cmd_finished(cmd);
  endtask

  function bit [511:0] account_record(int group, int limit);
    bit [511:0] data = '0;
    data[SUR_ACC_VALID]       = 1'b1;
    data[SUR_ACC_GROUP +: 12] = group;
    data[SUR_ACC_LIMIT +: 12] = limit;
    return data;
  endfunction

  // An ID read and an IRQ_ENABLE write offered as rst_n rises, so that they wait for the port
  task reset_with_transfers();
    sur_regwr  wr;
    bit [31:0] id;
    bit [1:0]  resp;
    longint    ar_cycle;
    longint    r_cycle;
    env.reset_assert();
    env.wait_cycles(7);
    env.reset_release();
    wr = new();
    fork
      env.axil.read_raw(SUR_REG_ID, id, resp, ar_cycle, r_cycle);
      env.axil.write_raw(SUR_REG_IRQ_ENABLE, 32'h5, 4'hF, wr);
    join
    env.sb.reg_written(wr);
    $display("[%0d] after rst_n rose at %0d: ID read taken at %0d, IRQ_ENABLE write taken at %0d", env.vif.cycle,
             env.reset_release_cycle, ar_cycle, wr.aw_cycle);
    if (id != SUR_ID_VALUE || resp != 2'b00)
      error($sformatf("ID read in the first cycle after reset gave 0x%08h, response %0d", id, resp));
    if (wr.resp != 2'b00)
      error($sformatf("IRQ_ENABLE write in the first cycle after reset answered %0d", wr.resp));
  endtask

  // A write command held busy by the init sweep. TBL_ADDR and TBL_DATA writes are taken at once and
  // TBL_CMD is refused, and the command writes what it captured.
  task write_while_busy(output longint sweep_cycles);
    sur_cmd     cmd;
    sur_cmd     extra;
    sur_cmd     check;
    sur_regwr   wr;
    bit [511:0] first;
    bit [511:0] second;
    bit [31:0]  word;
    bit         busy;
    longint     released;
    longint     seen;

    released = env.reset_release_cycle;
    seen = -1;
    fork
      begin
        while (env.vif.s_ord_tready !== 1'b1 && longint'(env.vif.cycle) - released < 40000)
          @(posedge env.vif.clk);
        seen = longint'(env.vif.cycle) - released;
      end
    join_none

    first  = account_record(5, 7);
    second = account_record(6, 8);
    env.axil.lock.get();
    start_cmd(SUR_TID_ACCOUNT, 1'b1, 16'd100, first, 1, 0, cmd);
    get(SUR_REG_STATUS, word, 2'b00, "STATUS with a command held by the sweep");
    if (word[SUR_STATUS_INIT_DONE] || !word[SUR_STATUS_TBL_BUSY])
      error($sformatf("STATUS reads 0x%08h during the sweep with a command written", word));

    put(SUR_REG_TBL_ADDR, 32'd101, 2'b00, "TBL_ADDR while a write command is busy", wr);
    env.model.reg_write(SUR_REG_TBL_ADDR, 32'd101, 4'hF);
    get(SUR_REG_TBL_ADDR, word, 2'b00, "TBL_ADDR after its write while busy");
    if (word != 32'd101)
      error($sformatf("TBL_ADDR reads %0d after a write of 101 while a command is busy", word));
    put(SUR_REG_TBL_DATA, second[31:0], 2'b00, "TBL_DATA[0] while a write command is busy", wr);
    get(SUR_REG_TBL_DATA, word, 2'b00, "TBL_DATA[0] after its write while busy");
    if (word != second[31:0])
      error($sformatf("TBL_DATA[0] reads 0x%08h after a write of 0x%08h while a write command is busy", word,
                      second[31:0]));
    refused_cmd(SUR_TID_ACCOUNT, 1'b1, 16'd101, {first[511:32], second[31:0]}, 0,
                "TBL_CMD while a write command is busy", extra);
    is_busy("writes while the sweep holds a write command", busy);

    end_cmd(cmd);
    if (extra != null)
      end_cmd(extra);
    get(SUR_REG_TBL_DATA, word, 2'b00, "TBL_DATA[0] after the write command");
    if (word != second[31:0])
      error($sformatf("TBL_DATA[0] reads 0x%08h after a write command, written 0x%08h", word, second[31:0]));
    env.axil.lock.put();
    env.wait_init();
    wait (seen >= 0);
    sweep_cycles = seen;
    $display("[%0d] init sweep of %0d cycles, s_ord_tready rose %0d cycles after rst_n", env.vif.cycle,
             env.init_cycles, sweep_cycles);

    // the command wrote the record it captured at the address it captured
    env.table_read(SUR_TID_ACCOUNT, 16'd100, check);
    env.table_read(SUR_TID_ACCOUNT, 16'd101, check);
  endtask

  // An EXPOSURE read, which takes a slot of its own, kept busy by event beats queued ahead of it.
  // TBL_DATA answers SLVERR and keeps its value, TBL_ADDR is taken, TBL_CMD is refused, and the
  // result of the captured account lands in TBL_DATA.
  task read_while_busy();
    sur_cmd     cmd;
    sur_cmd     extra;
    sur_regwr   wr;
    bit [511:0] record;
    bit [31:0]  word;
    bit         busy;

    foreach (exposure_accounts[i]) begin
      record = '0;
      record[SUR_EXP_OPEN_SELL +: 64] = 64'(777 + i);
      env.table_write(SUR_TID_EXPOSURE, 16'(exposure_accounts[i]), record, 7);
    end
    env.wait_quiet();
    env.axil.max_delay = 0;
    env.axil.lock.get();
    put(SUR_REG_TBL_DATA, 32'h1234_5678, 2'b00, "TBL_DATA[0] with no command busy", wr);
    for (int i = 0; i < 60; i++)
      post(ref_price(401, 10_000_000 + i));
    env.wait_cycles(4);
    start_cmd(SUR_TID_EXPOSURE, 1'b0, 16'(exposure_accounts[0]), '0, 0, 7, cmd);

    put(SUR_REG_TBL_DATA, 32'hDEAD_0002, 2'b10, "TBL_DATA[0] while a read command is busy", wr);
    put(SUR_REG_TBL_DATA + 16'd12, 32'hDEAD_0003, 2'b10, "TBL_DATA[3] while a read command is busy", wr);
    get(SUR_REG_TBL_DATA, word, 2'b00, "TBL_DATA[0] while a read command is busy");
    if (word != 32'h1234_5678)
      error($sformatf("TBL_DATA[0] reads 0x%08h after a refused write while a read is busy, expected 0x12345678",
                      word));
    put(SUR_REG_TBL_ADDR, exposure_accounts[1], 2'b00, "TBL_ADDR while a read command is busy", wr);
    env.model.reg_write(SUR_REG_TBL_ADDR, exposure_accounts[1], 4'hF);
    refused_cmd(SUR_TID_EXPOSURE, 1'b0, 16'(exposure_accounts[1]), '0, 7, "TBL_CMD while a read command is busy",
                extra);
    is_busy("writes while events hold a read command", busy);

    // the scoreboard compares the result in TBL_DATA with the first account's record
    end_cmd(cmd);
    if (extra != null)
      end_cmd(extra);
    env.axil.lock.put();
    events_taken();
    env.wait_quiet();
    env.axil.check_reg(SUR_REG_TBL_ADDR, "TBL_ADDR");
  endtask

  // A read and a write offered in the cycle in which the sweep of the same length ends
  task after_sweep(longint sweep_cycles);
    sur_regwr  wr;
    bit [31:0] version;
    bit [1:0]  resp;
    longint    ar_cycle;
    longint    r_cycle;
    env.reset_assert();
    env.wait_cycles(7);
    env.reset_release();
    while (longint'(env.vif.cycle) < env.reset_release_cycle + sweep_cycles - 1)
      @(posedge env.vif.clk);
    wr = new();
    fork
      env.axil.read_raw(SUR_REG_VERSION, version, resp, ar_cycle, r_cycle);
      env.axil.write_raw(SUR_REG_IRQ_ENABLE, 32'hA, 4'hF, wr);
    join
    env.sb.reg_written(wr);
    $display("[%0d] at the end of the sweep (%0d cycles): VERSION read taken at %0d, IRQ_ENABLE write at %0d",
             env.vif.cycle, sweep_cycles, ar_cycle, wr.aw_cycle);
    if (version != SUR_VERSION_VALUE || resp != 2'b00)
      error($sformatf("VERSION read at the end of the sweep gave 0x%08h, response %0d", version, resp));
    if (wr.resp != 2'b00)
      error($sformatf("IRQ_ENABLE write at the end of the sweep answered %0d", wr.resp));
    env.wait_init();
  endtask

  // OKAY and SLVERR of every kind of register, with the write ignored where it must be
  task responses();
    bit [15:0] unlisted[$] = '{16'h001C, 16'h0058, 16'h0064, 16'h00C0, 16'h010C, 16'h0180, 16'h0200, 16'hFFFC};
    bit [31:0] data;
    bit [1:0]  resp;
    bit        known;
    bit        slverr;
    foreach (unlisted[i]) begin
      void'(env.model.reg_expect(unlisted[i], known, slverr));
      if (!slverr)
        error($sformatf("the model lists offset 0x%04h", unlisted[i]));
      env.axil.write(unlisted[i], 32'hFFFF_FFFF, resp);
      if (resp != 2'b10)
        error($sformatf("write to the unlisted offset 0x%04h answered %0d", unlisted[i], resp));
      env.axil.check_reg(unlisted[i], $sformatf("unlisted 0x%04h", unlisted[i]));
    end

    // bits [1:0] of the address, partial strobes and read-only registers
    env.axil.read(SUR_REG_VERSION + 16'd3, data, resp);
    if (data != SUR_VERSION_VALUE || resp != 2'b00)
      error($sformatf("read of 0x%04h gave 0x%08h, response %0d", SUR_REG_VERSION + 16'd3, data, resp));
    env.axil.write(SUR_REG_CTRL, 32'h3, resp, 4'h3);
    if (resp != 2'b00)
      error($sformatf("CTRL write with wstrb 4'h3 answered %0d", resp));
    env.axil.write(SUR_REG_ID, 32'h0, resp);
    if (resp != 2'b00)
      error($sformatf("write to ID answered %0d", resp));
    env.axil.write(SUR_REG_STAMP, 32'hFFFF_FFFF, resp);
    if (resp != 2'b00)
      error($sformatf("write to STAMP answered %0d", resp));
    env.axil.write_ok(SUR_REG_STALE_NS_HI, 32'h0000_0007);
    env.axil.write_ok(SUR_REG_SEQ_EXPECT + 16'd20, 32'd99);
    env.axil.check_reg(SUR_REG_ID, "ID");
    env.axil.check_reg(SUR_REG_CTRL, "CTRL");
    env.axil.check_reg(SUR_REG_STAMP, "STAMP");
    env.axil.check_reg(SUR_REG_STALE_NS_HI, "STALE_NS_HI");
    env.axil.check_reg(SUR_REG_SEQ_EXPECT + 16'd20, "SEQ_EXPECT[5]");
    env.axil.check_reg(SUR_REG_REASON_COUNT + 16'd4 * 16'hFF, "REASON_COUNT[0xFF]");
    for (int w = 0; w < 16; w++)
      env.axil.check_reg(SUR_REG_TBL_DATA + 16'(4 * w), $sformatf("TBL_DATA[%0d]", w));
  endtask

  task body();
    longint sweep_cycles;
    env.axil.max_delay = 0;
    fork
      bound.run();
    join_none
    reset_with_transfers();
    write_while_busy(sweep_cycles);
    evt_setup(4);
    read_while_busy();
    env.axil.max_delay = 3;
    responses();
    env.axil.max_delay = 0;
    after_sweep(sweep_cycles);
    env.axil.max_delay = 3;
    responses();
    env.check_registers();
    bound.summary();
  endtask
endclass

function automatic sur_test sur_make_axil_test(string name, sur_env env);
  if (name == "axil") begin
    sur_test_axil test = new(env);
    return test;
  end
  return null;
endfunction
