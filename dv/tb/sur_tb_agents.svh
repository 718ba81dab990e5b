// Monitor, stream drivers, output sinks and the AXI4-Lite agent

class sur_monitor;
  virtual sur_tb_if vif;
  sur_scoreboard    sb;
  sur_stim          sent[$];
  sur_packet        current;
  bit               count_stalls;
  longint           offered;
  longint           stalled;
  longint           last_progress;

  function new(virtual sur_tb_if vif, sur_scoreboard sb);
    this.vif      = vif;
    this.sb       = sb;
    count_stalls  = 1'b0;
    last_progress = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample();
    end
  endtask

  function void sample();
    longint cycle;
    cycle = longint'(vif.cycle);
    sb.sample_cycle(cycle, vif.time_ns, vif.m_egr_tready === 1'b1, vif.m_rej_tready === 1'b1);
    if (vif.rst_n !== 1'b1) begin
      current = null;
      return;
    end
    if (vif.m_egr_tready !== 1'b1)
      sb.egr_stalled = 1'b1;
    if (vif.m_rej_tready !== 1'b1)
      sb.rej_stalled = 1'b1;

    // order ingress
    if ($isunknown({vif.s_ord_tvalid, vif.s_ord_tready, vif.m_egr_tvalid, vif.m_rej_tvalid, vif.s_evt_tready}))
      sb.error("a stream valid or ready is unknown");
    if (count_stalls && vif.s_ord_tvalid === 1'b1) begin
      offered++;
      if (vif.s_ord_tready !== 1'b1 && vif.m_egr_tready === 1'b1 && vif.m_rej_tready === 1'b1)
        stalled++;
    end
    if (vif.s_ord_tvalid === 1'b1 && vif.s_ord_tready === 1'b1) begin
      sur_ord_beat_t beat;
      beat.data = vif.s_ord_tdata;
      beat.last = vif.s_ord_tlast;
      beat.user = vif.s_ord_tuser;
      sb.ingress_beats++;
      last_progress = cycle;
      if (current == null) begin
        current = new();
        current.first_cycle = cycle;
      end
      current.beats.push_back(beat);
      if (beat.last) begin
        current.last_cycle = cycle;
        if (sent.size() > 0) begin
          current.stim = sent.pop_front();
          if (current.stim.beats.size() != current.beats.size())
            sb.error($sformatf("packet of %0d beats taken where the driver sent %0d", current.beats.size(),
                               current.stim.beats.size()));
        end
        sb.packet_in(current);
        current = null;
      end else begin
        sb.partial_in(current.first_cycle);
      end
    end

    // outputs
    if (vif.m_egr_tvalid === 1'b1 && vif.m_egr_tready === 1'b1) begin
      sur_egr_obs beat = new();
      if ($isunknown({vif.m_egr_tdata, vif.m_egr_tdest, vif.m_egr_tuser, vif.m_egr_tlast}))
        sb.error("egress beat with unknown bits");
      if (vif.m_egr_tlast !== 1'b1)
        sb.error("egress beat without tlast");
      beat.data  = vif.m_egr_tdata;
      beat.dest  = vif.m_egr_tdest;
      beat.stamp = vif.m_egr_tuser;
      beat.cycle = cycle;
      last_progress = cycle;
      sb.egress_in(beat);
    end
    if (vif.m_rej_tvalid === 1'b1 && vif.m_rej_tready === 1'b1) begin
      sur_rej_obs beat = new();
      if ($isunknown({vif.m_rej_tdata, vif.m_rej_tlast}))
        sb.error("reject stream beat with unknown bits");
      if (vif.m_rej_tlast !== 1'b1)
        sb.error("reject stream beat without tlast");
      beat.data  = vif.m_rej_tdata;
      beat.cycle = cycle;
      last_progress = cycle;
      sb.reject_in(beat);
    end
    if (vif.s_evt_tvalid === 1'b1 && vif.s_evt_tready === 1'b1) begin
      sur_evt_obs beat = new();
      beat.data  = vif.s_evt_tdata;
      beat.last  = vif.s_evt_tlast;
      beat.error = vif.s_evt_tuser[0];
      beat.cycle = cycle;
      last_progress = cycle;
      sb.event_in(beat);
    end
    if (vif.s_axil_bvalid === 1'b1 && vif.s_axil_bready === 1'b1)
      sb.cov.axil(1'b1, vif.s_axil_bresp);
    if (vif.s_axil_rvalid === 1'b1 && vif.s_axil_rready === 1'b1)
      sb.cov.axil(1'b0, vif.s_axil_rresp);
    sb.step();
  endfunction
endclass

// Presents order packets back to back
class sur_ord_driver;
  virtual sur_tb_if  vif;
  std::mailbox #(sur_stim) box;
  sur_monitor        mon;
  int                queued;
  int                epoch;

  function new(virtual sur_tb_if vif, sur_monitor mon);
    this.vif = vif;
    this.mon = mon;
    box      = new();
    queued   = 0;
    epoch    = 0;
  endfunction

  function void idle_port();
    vif.s_ord_tvalid <= 1'b0;
    vif.s_ord_tdata  <= '0;
    vif.s_ord_tlast  <= 1'b0;
    vif.s_ord_tuser  <= '0;
  endfunction

  task send(sur_stim stim);
    stim.epoch = epoch;
    queued++;
    box.put(stim);
  endtask

  // Packets queued before a reset are dropped with it, like those of a session engine that is reset.
  task run();
    sur_stim stim;
    idle_port();
    forever begin
      box.get(stim);
      if (stim.epoch != epoch) begin
        queued--;
        continue;
      end
      if (stim.gap > 0) begin
        idle_port();
        repeat (stim.gap) @(posedge vif.clk);
      end
      mon.sent.push_back(stim);
      foreach (stim.beats[i]) begin
        vif.s_ord_tvalid <= 1'b1;
        vif.s_ord_tdata  <= stim.beats[i].data;
        vif.s_ord_tlast  <= stim.beats[i].last;
        vif.s_ord_tuser  <= stim.beats[i].user;
        do
          @(posedge vif.clk);
        while (!(vif.rst_n === 1'b1 && vif.s_ord_tready === 1'b1) && stim.epoch == epoch);
        if (stim.epoch != epoch)
          break;
      end
      idle_port();
      queued--;
    end
  endtask

  function bit idle();
    return queued == 0;
  endfunction
endclass

// Presents event beats
class sur_evt_item;
  bit [255:0] data;
  bit         last;
  bit         error;
  int         epoch;
endclass

class sur_evt_driver;
  virtual sur_tb_if      vif;
  std::mailbox #(sur_evt_item) box;
  int                    queued;
  int                    epoch;

  function new(virtual sur_tb_if vif);
    this.vif = vif;
    box      = new();
    queued   = 0;
    epoch    = 0;
  endfunction

  function void idle_port();
    vif.s_evt_tvalid <= 1'b0;
    vif.s_evt_tdata  <= '0;
    vif.s_evt_tlast  <= 1'b0;
    vif.s_evt_tuser  <= '0;
  endfunction

  task send(sur_evt_item item);
    item.epoch = epoch;
    queued++;
    box.put(item);
  endtask

  task run();
    sur_evt_item item;
    idle_port();
    forever begin
      box.get(item);
      if (item.epoch == epoch) begin
        vif.s_evt_tvalid <= 1'b1;
        vif.s_evt_tdata  <= item.data;
        vif.s_evt_tlast  <= item.last;
        vif.s_evt_tuser  <= item.error;
        do
          @(posedge vif.clk);
        while (!(vif.rst_n === 1'b1 && vif.s_evt_tready === 1'b1) && item.epoch == epoch);
        idle_port();
      end
      queued--;
    end
  endtask
endclass

// Ready pattern of one output stream
class sur_sink;
  typedef enum {ALWAYS, RANDOM, BURSTY} mode_e;

  virtual sur_tb_if vif;
  bit               egress;
  mode_e            mode;
  int               ready_pct;
  int               stall_pct;
  int               stall_min;
  int               stall_max;
  int               stall_left;
  bit               hold;

  function new(virtual sur_tb_if vif, bit egress);
    this.vif    = vif;
    this.egress = egress;
    mode        = ALWAYS;
    ready_pct   = 70;
    stall_pct   = 1;
    stall_min   = 20;
    stall_max   = 400;
    stall_left  = 0;
    hold        = 1'b0;
  endfunction

  function void drive(bit ready);
    if (egress)
      vif.m_egr_tready <= ready;
    else
      vif.m_rej_tready <= ready;
  endfunction

  task run();
    drive(1'b1);
    forever begin
      @(posedge vif.clk);
      if (hold) begin
        drive(1'b0);
        continue;
      end
      case (mode)
        ALWAYS: drive(1'b1);
        RANDOM: drive($urandom_range(99) < ready_pct);
        BURSTY: begin
          if (stall_left > 0) begin
            stall_left--;
            drive(1'b0);
          end else if ($urandom_range(999) < stall_pct * 10) begin
            stall_left = $urandom_range(stall_max, stall_min);
            drive(1'b0);
          end else begin
            drive($urandom_range(99) < ready_pct);
          end
        end
        default: drive(1'b1);
      endcase
    end
  endtask
endclass

// AXI4-Lite master with random valid and ready timing
class sur_axil_agent;
  virtual sur_tb_if vif;
  sur_scoreboard    sb;
  sur_model         model;
  std::semaphore         lock;
  int               max_delay;
  int               busy_limit;
  bit               check_busy_time;
  int               poll_gap;
  longint           last_ar_cycle;
  longint           last_aw_cycle;
  bit               read_busy;

  function new(virtual sur_tb_if vif, sur_scoreboard sb, sur_model model);
    this.vif        = vif;
    this.sb         = sb;
    this.model      = model;
    lock            = new(1);
    max_delay       = 3;
    busy_limit      = 20000;
    check_busy_time = 1'b0;
    poll_gap        = 2;
  endfunction

  function void idle_port();
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_awaddr  <= '0;
    vif.s_axil_wvalid  <= 1'b0;
    vif.s_axil_wdata   <= '0;
    vif.s_axil_wstrb   <= '0;
    vif.s_axil_bready  <= 1'b0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_araddr  <= '0;
    vif.s_axil_rready  <= 1'b0;
  endfunction

  function int delay();
    return max_delay == 0 ? 0 : $urandom_range(max_delay);
  endfunction

  // one write; the cycles of its handshakes come back in the record
  task write_raw(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, sur_regwr wr);
    int aw_delay;
    int w_delay;
    int b_delay;
    aw_delay = delay();
    w_delay  = delay();
    b_delay  = delay();
    wr.addr  = addr;
    wr.data  = data;
    wr.strb  = strb;
    fork
      begin
        repeat (aw_delay) @(posedge vif.clk);
        vif.s_axil_awvalid <= 1'b1;
        vif.s_axil_awaddr  <= addr;
        do
          @(posedge vif.clk);
        while (vif.s_axil_awready !== 1'b1);
        wr.aw_cycle = longint'(vif.cycle);
        vif.s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge vif.clk);
        vif.s_axil_wvalid <= 1'b1;
        vif.s_axil_wdata  <= data;
        vif.s_axil_wstrb  <= strb;
        do
          @(posedge vif.clk);
        while (vif.s_axil_wready !== 1'b1);
        wr.w_cycle = longint'(vif.cycle);
        vif.s_axil_wvalid <= 1'b0;
      end
      begin
        repeat (b_delay) @(posedge vif.clk);
        vif.s_axil_bready <= 1'b1;
        do
          @(posedge vif.clk);
        while (vif.s_axil_bvalid !== 1'b1);
        wr.b_cycle = longint'(vif.cycle);
        wr.resp    = vif.s_axil_bresp;
        vif.s_axil_bready <= 1'b0;
      end
    join
    if ({addr[15:2], 2'b00} == SUR_REG_TBL_CMD && strb == 4'hF && wr.resp == 2'b00 && !data[8])
      read_busy = 1'b1;
    if (wr.b_cycle <= wr.aw_cycle || wr.b_cycle <= wr.w_cycle)
      sb.error($sformatf("write response to 0x%04h at %0d came before its address (%0d) or data (%0d)", addr,
                         wr.b_cycle, wr.aw_cycle, wr.w_cycle));
  endtask

  task read_raw(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp, output longint ar_cycle,
                output longint r_cycle);
    int ar_delay;
    int r_delay;
    ar_delay = delay();
    r_delay  = delay();
    fork
      begin
        repeat (ar_delay) @(posedge vif.clk);
        vif.s_axil_arvalid <= 1'b1;
        vif.s_axil_araddr  <= addr;
        do
          @(posedge vif.clk);
        while (vif.s_axil_arready !== 1'b1);
        ar_cycle = longint'(vif.cycle);
        vif.s_axil_arvalid <= 1'b0;
      end
      begin
        repeat (r_delay) @(posedge vif.clk);
        vif.s_axil_rready <= 1'b1;
        do
          @(posedge vif.clk);
        while (vif.s_axil_rvalid !== 1'b1);
        r_cycle = longint'(vif.cycle);
        data    = vif.s_axil_rdata;
        resp    = vif.s_axil_rresp;
        vif.s_axil_rready <= 1'b0;
      end
    join
    if (({addr[15:2], 2'b00} == SUR_REG_TBL_STATUS && !data[SUR_TBL_ST_BUSY]) ||
        ({addr[15:2], 2'b00} == SUR_REG_STATUS && !data[SUR_STATUS_TBL_BUSY]))
      read_busy = 1'b0;
    if (r_cycle <= ar_cycle)
      sb.error($sformatf("read data from 0x%04h at %0d came before its address at %0d", addr, r_cycle, ar_cycle));
    if ($isunknown(data))
      sb.error($sformatf("read of 0x%04h returned unknown bits", addr));
  endtask

  // register write seen by the model
  task write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strb = 4'hF);
    sur_regwr wr = new();
    lock.get();
    write_raw(addr, data, strb, wr);
    last_aw_cycle = wr.aw_cycle;
    lock.put();
    resp = wr.resp;
    sb.reg_written(wr);
  endtask

  task write_ok(bit [15:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != 2'b00)
      sb.error($sformatf("write of 0x%08h to 0x%04h answered %0d", data, addr, resp));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    longint ar_cycle;
    longint r_cycle;
    lock.get();
    read_raw(addr, data, resp, ar_cycle, r_cycle);
    last_ar_cycle = ar_cycle;
    lock.put();
  endtask

  task read_ok(bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != 2'b00)
      sb.error($sformatf("read of 0x%04h answered %0d", addr, resp));
  endtask

  // Reads a register and compares it with the model. Only while no traffic is in flight.
  task check_reg(bit [15:0] addr, string name);
    bit [31:0] data;
    bit [31:0] expect_data;
    bit [1:0]  resp;
    bit        known;
    bit        slverr;
    read(addr, data, resp);
    sb.settle_regs();
    expect_data = model.reg_expect(addr, known, slverr);
    if (resp != (slverr ? 2'b10 : 2'b00))
      sb.error($sformatf("read of %s (0x%04h) answered %0d, expected %0d", name, addr, resp, slverr ? 2 : 0));
    if (known && data != expect_data)
      sb.error($sformatf("%s (0x%04h) reads 0x%08h, model 0x%08h", name, addr, data, expect_data));
  endtask

  // One table command: data words, address, TBL_CMD, then BUSY polling and the read-back
  task table_cmd(bit [3:0] table_id, bit write, bit [15:0] addr, bit [511:0] data, int write_words,
                 int read_words, output sur_cmd cmd);
    sur_regwr  wr;

    cmd          = new();
    cmd.table_id = table_id;
    cmd.write    = write;
    cmd.addr     = addr;
    cmd.data     = data;
    cmd.words    = read_words;

    lock.get();
    if (write_words > 0)
      wait_read_done();
    for (int w = 0; w < write_words; w++) begin
      wr = new();
      write_raw(SUR_REG_TBL_DATA + 16'(4 * w), data[32 * w +: 32], 4'hF, wr);
      if (wr.resp != 2'b00)
        sb.error($sformatf("TBL_DATA[%0d] write answered %0d", w, wr.resp));
    end
    wr = new();
    write_raw(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF, wr);
    model.reg_write(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF);

    sb.cmd_issued(cmd);
    wr = new();
    write_raw(SUR_REG_TBL_CMD, {23'd0, write, 4'd0, table_id}, 4'hF, wr);
    model.tbl_cmd_write({23'd0, write, 4'd0, table_id});
    cmd.aw_cycle = wr.aw_cycle;
    cmd.w_cycle  = wr.w_cycle;
    if (wr.resp != 2'b00)
      sb.error($sformatf("TBL_CMD write answered %0d", wr.resp));

    wait_cmd(cmd);
  endtask

  // Table writes of one table with the next record and address written while the command before
  // is still busy. A command works on what it captured at its TBL_CMD write, so only TBL_CMD waits
  // for BUSY to clear. TBL_DATA answers SLVERR while a read command is busy, so a read left busy
  // is waited for first.
  task table_write_burst(bit [3:0] table_id, bit [15:0] addrs[$], bit [511:0] records[$], int words);
    sur_cmd   cmd;
    sur_cmd   previous;
    sur_regwr wr;
    lock.get();
    wait_read_done();
    foreach (addrs[i]) begin
      cmd          = new();
      cmd.table_id = table_id;
      cmd.write    = 1'b1;
      cmd.addr     = addrs[i];
      cmd.data     = records[i];
      cmd.words    = 0;
      for (int w = 0; w < words; w++) begin
        wr = new();
        write_raw(SUR_REG_TBL_DATA + 16'(4 * w), records[i][32 * w +: 32], 4'hF, wr);
        if (wr.resp != 2'b00)
          sb.error($sformatf("TBL_DATA[%0d] write answered %0d", w, wr.resp));
      end
      wr = new();
      write_raw(SUR_REG_TBL_ADDR, {16'd0, addrs[i]}, 4'hF, wr);
      model.reg_write(SUR_REG_TBL_ADDR, {16'd0, addrs[i]}, 4'hF);

      if (previous != null) begin
        poll_cmd(previous);
        previous.done = 1'b1;
        sb.cmd_finished(previous);
      end

      sb.cmd_issued(cmd);
      wr = new();
      write_raw(SUR_REG_TBL_CMD, {23'd0, 1'b1, 4'd0, table_id}, 4'hF, wr);
      model.tbl_cmd_write({23'd0, 1'b1, 4'd0, table_id});
      cmd.aw_cycle = wr.aw_cycle;
      cmd.w_cycle  = wr.w_cycle;
      if (wr.resp != 2'b00)
        sb.error($sformatf("TBL_CMD write answered %0d", wr.resp));
      previous = cmd;
    end
    if (previous != null) begin
      poll_cmd(previous);
      previous.done = 1'b1;
      sb.cmd_finished(previous);
    end
    lock.put();
  endtask

  // BUSY polled until clear while a read command of this agent may be busy. The agent is locked.
  task wait_read_done();
    bit [31:0] status;
    bit [1:0]  resp;
    longint    ar_cycle;
    longint    r_cycle;
    longint    started;
    started = longint'(vif.cycle);
    while (read_busy) begin
      repeat (poll_gap) @(posedge vif.clk);
      read_raw(SUR_REG_TBL_STATUS, status, resp, ar_cycle, r_cycle);
      if (r_cycle - started > busy_limit) begin
        sb.error($sformatf("read command still busy after %0d cycles", busy_limit));
        read_busy = 1'b0;
      end
    end
  endtask

  // Polls BUSY with the agent locked, reads the record back and hands the command to the scoreboard
  task wait_cmd(sur_cmd cmd);
    poll_cmd(cmd);
    lock.put();
    cmd.done = 1'b1;
    sb.cmd_finished(cmd);
  endtask

  task poll_cmd(sur_cmd cmd);
    bit [31:0] status;
    bit [31:0] word;
    bit [1:0]  resp;
    longint    ar_cycle;
    longint    r_cycle;
    int        polls;
    bit [3:0]  table_id;
    bit        write;
    int        read_words;
    table_id   = cmd.table_id;
    write      = cmd.write;
    read_words = cmd.words;

    // BUSY
    polls = 0;
    forever begin
      repeat (poll_gap) @(posedge vif.clk);
      read_raw(SUR_REG_TBL_STATUS, status, resp, ar_cycle, r_cycle);
      if (!status[SUR_TBL_ST_BUSY])
        break;
      cmd.last_busy_cycle = r_cycle;
      if (check_busy_time && ar_cycle - cmd.w_cycle > 300)
        sb.error($sformatf("table %0d command still busy %0d cycles after its TBL_CMD write", table_id,
                           r_cycle - cmd.w_cycle));
      if (r_cycle - cmd.w_cycle > busy_limit) begin
        sb.error($sformatf("table %0d command still busy after %0d cycles", table_id, busy_limit));
        break;
      end
      polls++;
    end
    cmd.busy_clear_cycle = r_cycle;
    cmd.status_obs       = status[4:0];
    if (r_cycle - cmd.w_cycle > sb.busy_max)
      sb.busy_max = r_cycle - cmd.w_cycle;

    if (!write && !status[SUR_TBL_ST_BAD_CMD]) begin
      for (int w = 0; w < read_words; w++) begin
        read_raw(SUR_REG_TBL_DATA + 16'(4 * w), word, resp, ar_cycle, r_cycle);
        cmd.read_obs[32 * w +: 32] = word;
      end
      cmd.read_seen = 1'b1;
    end
  endtask

  // A second TBL_CMD write while the first command is busy answers SLVERR and is ignored.
  task busy_check(bit [3:0] table_id, bit [15:0] addr);
    sur_cmd   first;
    sur_cmd   second;
    sur_regwr wr;
    sur_regwr again;
    int       saved_delay;
    first          = new();
    first.table_id = table_id;
    first.addr     = addr;
    first.words    = 1;
    lock.get();
    saved_delay = max_delay;
    max_delay   = 0;
    wr = new();
    write_raw(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF, wr);
    model.reg_write(SUR_REG_TBL_ADDR, {16'd0, addr}, 4'hF);
    sb.cmd_issued(first);
    wr = new();
    write_raw(SUR_REG_TBL_CMD, {28'd0, table_id}, 4'hF, wr);
    model.tbl_cmd_write({28'd0, table_id});
    first.aw_cycle = wr.aw_cycle;
    first.w_cycle  = wr.w_cycle;
    again = new();
    write_raw(SUR_REG_TBL_CMD, {28'd0, table_id}, 4'hF, again);
    max_delay = saved_delay;
    if (again.resp != 2'b10) begin
      if (again.w_cycle - wr.w_cycle < 11)
        sb.error($sformatf("TBL_CMD written %0d cycles after the one before answered %0d, expected SLVERR",
                           again.w_cycle - wr.w_cycle, again.resp));
      // it was taken, so it counts as a command of its own
      second          = new();
      second.table_id = table_id;
      second.addr     = addr;
      second.words    = 1;
      second.aw_cycle = again.aw_cycle;
      second.w_cycle  = again.w_cycle;
      sb.cmd_issued(second);
    end else begin
      $display("[%0d] TBL_CMD written %0d cycles after the one before answered SLVERR", vif.cycle,
               again.w_cycle - wr.w_cycle);
    end
    wait_cmd(first);
    if (second != null) begin
      lock.get();
      wait_cmd(second);
    end
  endtask
endclass

// Response bound of the control port, checked at the ports for every transfer. An address or
// data beat must be taken within the bound of its valid, counted from the first cycle after the
// internal reset, and the response must be valid within the bound of the later handshake.
class sur_axil_bound;
  virtual sur_tb_if vif;
  sur_scoreboard    sb;
  int               limit;
  longint           open_from;
  longint           aw_from;
  longint           w_from;
  longint           ar_from;
  longint           aw_done;
  longint           w_done;
  longint           ar_done;
  bit               b_seen;
  bit               r_seen;
  bit               was_low;
  int               writes;
  int               reads;
  int               worst_take;
  int               worst_answer;

  function new(virtual sur_tb_if vif, sur_scoreboard sb);
    this.vif  = vif;
    this.sb   = sb;
    limit     = SUR_AXIL_WAIT;
    open_from = 0;
    was_low   = 1'b0;
    clear();
  endfunction

  function void clear();
    aw_from = -1;
    w_from  = -1;
    ar_from = -1;
    aw_done = -1;
    w_done  = -1;
    ar_done = -1;
    b_seen  = 1'b0;
    r_seen  = 1'b0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      sample(longint'(vif.cycle));
    end
  endtask

  // a beat offered from cycle from and taken at cycle now
  function void taken(string channel, longint from, longint now);
    if (now - from > worst_take)
      worst_take = now - from;
    if (now - from > limit)
      sb.error($sformatf("AXI4-Lite %s taken at %0d, %0d cycles after it was offered or the port opened at %0d",
                         channel, now, now - from, from));
  endfunction

  // a beat or response still waited for, reported once when it passes the bound
  function void waits(string channel, longint from, longint now);
    if (now - from == limit + 1)
      sb.error($sformatf("AXI4-Lite %s still waited for at %0d, counted from %0d", channel, now, from));
  endfunction

  function void answered(string channel, longint from, longint now);
    if (now - from > worst_answer)
      worst_answer = now - from;
    if (now - from > limit)
      sb.error($sformatf("AXI4-Lite %s valid at %0d, %0d cycles after the handshake at %0d", channel, now,
                         now - from, from));
  endfunction

  function void sample(longint now);
    longint later;
    if (vif.rst_n !== 1'b1) begin
      was_low = 1'b1;
      clear();
      return;
    end
    // two synchronizer cycles after rst_n rises
    if (was_low) begin
      was_low   = 1'b0;
      open_from = now + 3;
    end

    if (vif.s_axil_awvalid === 1'b1 && aw_from < 0 && aw_done < 0)
      aw_from = now > open_from ? now : open_from;
    if (vif.s_axil_wvalid === 1'b1 && w_from < 0 && w_done < 0)
      w_from = now > open_from ? now : open_from;
    if (vif.s_axil_arvalid === 1'b1 && ar_from < 0 && ar_done < 0)
      ar_from = now > open_from ? now : open_from;

    if (aw_from >= 0 && vif.s_axil_awvalid === 1'b1 && vif.s_axil_awready === 1'b1) begin
      taken("write address", aw_from, now);
      aw_done = now;
      aw_from = -1;
    end else if (aw_from >= 0) begin
      waits("write address", aw_from, now);
    end
    if (w_from >= 0 && vif.s_axil_wvalid === 1'b1 && vif.s_axil_wready === 1'b1) begin
      taken("write data", w_from, now);
      w_done = now;
      w_from = -1;
    end else if (w_from >= 0) begin
      waits("write data", w_from, now);
    end
    if (ar_from >= 0 && vif.s_axil_arvalid === 1'b1 && vif.s_axil_arready === 1'b1) begin
      taken("read address", ar_from, now);
      ar_done = now;
      ar_from = -1;
    end else if (ar_from >= 0) begin
      waits("read address", ar_from, now);
    end

    if (aw_done >= 0 && w_done >= 0 && now > aw_done && now > w_done) begin
      later = aw_done > w_done ? aw_done : w_done;
      if (vif.s_axil_bvalid === 1'b1 && !b_seen) begin
        answered("write response", later, now);
        b_seen = 1'b1;
      end else if (!b_seen) begin
        waits("write response", later, now);
      end
      if (vif.s_axil_bvalid === 1'b1 && vif.s_axil_bready === 1'b1) begin
        aw_done = -1;
        w_done  = -1;
        b_seen  = 1'b0;
        writes++;
      end
    end
    if (ar_done >= 0 && now > ar_done) begin
      if (vif.s_axil_rvalid === 1'b1 && !r_seen) begin
        answered("read data", ar_done, now);
        r_seen = 1'b1;
      end else if (!r_seen) begin
        waits("read data", ar_done, now);
      end
      if (vif.s_axil_rvalid === 1'b1 && vif.s_axil_rready === 1'b1) begin
        ar_done = -1;
        r_seen  = 1'b0;
        reads++;
      end
    end
  endfunction

  function void summary();
    $display("control port: %0d writes and %0d reads, beats taken within %0d cycles, answers within %0d",
             writes, reads, worst_take, worst_answer);
  endfunction
endclass
