// Unit testbench of sur_map against a model of accounts, limits, groups and locks
module tb_sur_map;

`include "sur_defs.vh"

  localparam int ACCOUNTS = 1024;
  localparam int GROUPS = 64;
  localparam int LIMITS = 64;
  localparam int LOCK_WORDS = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RING = 32;

  // ---------------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        op_valid_p0 = 1'b0;
  logic [SUR_OP_W-1:0]         op_kind_p0 = '0;
  logic [SUR_SESSION_W-1:0]    op_session_p0 = '0;
  logic [SUR_DESC_KEEP_W-1:0]  op_desc_p0 = '0;
  logic                        ctl_valid_p0 = 1'b0;
  logic [SUR_TID_W-1:0]        ctl_table_p0 = '0;
  logic                        ctl_write_p0 = 1'b0;
  logic [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0 = '0;
  logic [SUR_CTL_DATA_W-1:0]   ctl_data_p0 = '0;
  logic                        wot_ev_valid_p4 = 1'b0;
  logic [SUR_ACCT_FIELD_W-1:0] wot_ev_account_p4 = '0;
  logic                        ari_dbe_p10 = 1'b0;
  logic                        wot_used_p10 = 1'b0;
  logic                        wot_dbe_p10 = 1'b0;
  logic                        exp_dbe_p10 = 1'b0;
  logic                        wsh_dbe_p10 = 1'b0;
  logic                        thr_dbe_p10 = 1'b0;
  logic                        vdt_commit_p11 = 1'b0;
  logic                        csr_scrub_en = 1'b0;
  wire  [SUR_GROUP_W-1:0]      map_group_p2;
  wire                         map_group_known_p2;
  wire                         map_account_kill_p3;
  wire  [SUR_GROUP_W-1:0]      map_group_p5;
  wire  [SUR_POLICY_W-1:0]     map_policy_p5;
  wire  [SUR_LIM_W-1:0]        map_limits_p5;
  wire                         map_long_sale_p5;
  wire                         map_fail_p10;
  wire  [SUR_REASON_W-1:0]     map_reason_p10;
  wire                         map_dbe_p10;
  wire                         map_stall;
  wire                         map_scrub_lap;
  wire                         map_init_done;
  wire                         map_ctl_done;
  wire  [SUR_CTL_DATA_W-1:0]   map_ctl_rdata;
  wire  [3:0]                  map_ctl_status;
  wire                         map_ecc_valid;
  wire                         map_ecc_double;
  wire  [SUR_TID_W-1:0]        map_ecc_table;
  wire  [15:0]                 map_ecc_addr;

  sur_map #(
    .ACCOUNTS(ACCOUNTS),
    .GROUPS(GROUPS),
    .LIMITS(LIMITS)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_p0(op_valid_p0),
    .op_kind_p0(op_kind_p0),
    .op_desc_p0(op_desc_p0),
    .ctl_valid_p0(ctl_valid_p0),
    .ctl_table_p0(ctl_table_p0),
    .ctl_write_p0(ctl_write_p0),
    .ctl_addr_p0(ctl_addr_p0),
    .ctl_data_p0(ctl_data_p0),
    .wot_ev_valid_p4(wot_ev_valid_p4),
    .wot_ev_account_p4(wot_ev_account_p4),
    .ari_dbe_p10(ari_dbe_p10),
    .wot_used_p10(wot_used_p10),
    .wot_dbe_p10(wot_dbe_p10),
    .exp_dbe_p10(exp_dbe_p10),
    .wsh_dbe_p10(wsh_dbe_p10),
    .thr_dbe_p10(thr_dbe_p10),
    .vdt_commit_p11(vdt_commit_p11),
    .csr_scrub_en(csr_scrub_en),
    .map_group_p2(map_group_p2),
    .map_group_known_p2(map_group_known_p2),
    .map_account_kill_p3(map_account_kill_p3),
    .map_group_p5(map_group_p5),
    .map_policy_p5(map_policy_p5),
    .map_limits_p5(map_limits_p5),
    .map_long_sale_p5(map_long_sale_p5),
    .map_fail_p10(map_fail_p10),
    .map_reason_p10(map_reason_p10),
    .map_dbe_p10(map_dbe_p10),
    .map_stall(map_stall),
    .map_scrub_lap(map_scrub_lap),
    .map_init_done(map_init_done),
    .map_ctl_done(map_ctl_done),
    .map_ctl_rdata(map_ctl_rdata),
    .map_ctl_status(map_ctl_status),
    .map_ecc_valid(map_ecc_valid),
    .map_ecc_double(map_ecc_double),
    .map_ecc_table(map_ecc_table),
    .map_ecc_addr(map_ecc_addr)
  );

  // ---------------------------------------------------------------------------
  // Requests and expectations

  typedef enum int {NOTHING, ORDER, SIDE_CTL, LOCK_CLEAR, LOCK_READ, OTHER, EVENT} what_t;

  typedef struct {
    what_t                     what;
    logic [SUR_OP_W-1:0]       kind;        // ORDER and OTHER
    int                        account;
    int                        session;
    bit                        ari_dbe;     // reported by the other units at P10
    bit                        wot_dbe;
    bit                        exp_dbe;
    bit                        wsh_dbe;
    bit                        thr_dbe;
    bit                        accept;      // the other units pass the order
    bit                        ev_valid;    // events: the handle is below ORDERS, account is the record's
    bit                        used;        // events: the record is live under the token
    bit                        commit;      // events: what the verdict unit decides
    logic [SUR_TID_W-1:0]      table_id;    // SIDE_CTL
    bit                        write;
    int                        addr;
    logic [SUR_LIM_W-1:0]      data;
    int                        want;        // hand-computed reason, -1 if none given
  } request_t;

  typedef struct {
    bit                        used;
    bit                        order;
    logic [7:0]                reason;
    bit                        dbe;
    bit                        other_dbe;
    bit                        commit;
    bit                        account_clean;  // P2: in range, record read without a double
    logic [SUR_GROUP_W-1:0]    account_group;
    bit                        kill_known;
    bit                        kill;
    bit                        group_known;
    logic [SUR_GROUP_W-1:0]    group;
    bit                        policy_known;
    logic [SUR_POLICY_W-1:0]   policy;
    bit                        limits_known;
    logic [SUR_LIM_W-1:0]      limits;
    bit                        long_sale_known;
    bit                        long_sale;
    int                        ctl_stage;   // 0 when no control result is due
    logic [SUR_LIM_W-1:0]      ctl_rdata;
    bit                        ctl_rdata_known;
    logic [3:0]                ctl_status;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Model

  logic [SUR_ACC_W-1:0] account_rec [ACCOUNTS];
  logic [SUR_LIM_W-1:0] limit_rec [LIMITS];
  logic [SUR_GRP_W-1:0] group_rec [GROUPS];
  logic [63:0]          lock_word [LOCK_WORDS];
  int                   account_bad [ACCOUNTS];   // 0 clean, 1 one bit, 2 two bits
  int                   limit_bad [LIMITS];
  int                   group_bad [GROUPS];
  int                   lock_bad [LOCK_WORDS];

  // reports due, by {double, table, address}
  int                   reports_due [logic [20:0]];
  // findings the scrub may report besides, and how many it did
  bit                   scrub_may [logic [20:0]];
  int                   scrub_reports [logic [20:0]];

  expect_t              pending [RING];
  int                   cycle = 0;
  int                   errors = 0;
  int                   reason_seen [256];
  int                   long_sale_seen [2];
  int                   ctl_busy_until = 0;
  bit                   stall_seen [RING];

  function automatic logic [SUR_ACC_W-1:0] make_account(bit valid, bit kill, int group, int limit,
                                                       bit long_sale = 0);
    logic [SUR_ACC_W-1:0] record = '0;
    record[SUR_ACC_VALID] = valid;
    record[SUR_ACC_KILL] = kill;
    record[SUR_ACC_LONG_SALE] = long_sale;
    record[SUR_ACC_GROUP +: SUR_GROUP_W] = group[SUR_GROUP_W-1:0];
    record[SUR_ACC_LIMIT +: SUR_LIMIT_W] = limit[SUR_LIMIT_W-1:0];
    return record;
  endfunction

  function automatic logic [SUR_LIM_W-1:0] random_limits();
    logic [SUR_LIM_W-1:0] record;
    for (int n = 0; n < SUR_LIM_W; n += 32)
      record[n +: 32] = $urandom;
    return record;
  endfunction

  function automatic void expect_report(bit double, logic [3:0] table_id, int addr);
    logic [20:0] key = {double, table_id, addr[15:0]};
    reports_due[key] = reports_due.exists(key) ? reports_due[key] + 1 : 1;
  endfunction

  int event_locks = 0;

  function automatic bit is_event(request_t r);
    return (r.what == EVENT || r.what == SIDE_CTL) && r.kind >= SUR_OP_EV_ACK && r.kind <= SUR_OP_EV_REPL_RESTORE;
  endfunction

  function automatic expect_t model(request_t r);
    expect_t e = '{default: '0};
    e.used = 1;
    case (r.what)
      ORDER: begin
        bit new_or_replace = (r.kind != SUR_OP_CANCEL);
        bit in_range = (r.account < ACCOUNTS);
        logic [SUR_ACC_W-1:0] record = '0;
        bit account_double = 0;
        bit limit_double = 0;
        bit group_double = 0;
        bit lock_double = 0;
        bit lock_word_double = 0;
        bit locked = 0;
        bit clean;
        int word = r.account / 64;
        int position = r.account % 64;
        e.order = 1;
        if (in_range) begin
          record = account_rec[r.account];
          account_double = (account_bad[r.account] == 2);
          if (account_bad[r.account] != 0)
            expect_report(account_double, SUR_TID_ACCOUNT, r.account);
        end
        // the record names its limit and group even when it is not valid
        clean = in_range && !account_double;
        e.account_clean = clean;
        e.account_group = record[SUR_ACC_GROUP +: SUR_GROUP_W];
        e.kill_known = clean && new_or_replace;
        e.kill = record[SUR_ACC_KILL];
        e.long_sale_known = clean;
        e.long_sale = record[SUR_ACC_LONG_SALE];
        if (clean) begin
          e.group_known = new_or_replace;
          e.group = record[SUR_ACC_GROUP +: SUR_GROUP_W];
        end
        if (clean && new_or_replace) begin
          int limit = record[SUR_ACC_LIMIT +: SUR_LIMIT_W] % LIMITS;
          int group = record[SUR_ACC_GROUP +: SUR_GROUP_W] % GROUPS;
          limit_double = (limit_bad[limit] == 2);
          group_double = (group_bad[group] == 2);
          if (limit_bad[limit] != 0)
            expect_report(limit_double, SUR_TID_LIMIT, limit);
          if (group_bad[group] != 0)
            expect_report(group_double, SUR_TID_GROUP, group);
          e.limits_known = !limit_double;
          e.limits = limit_rec[limit];
          e.policy_known = !group_double;
          e.policy = group_rec[group][SUR_GRP_POLICY +: SUR_POLICY_W];
        end
        // a cancel does not use its lock word
        if (in_range) begin
          lock_word_double = (lock_bad[word] == 2);
          if (new_or_replace) begin
            lock_double = lock_word_double;
            if (lock_bad[word] != 0)
              expect_report(lock_double, SUR_TID_LOCK, word);
            locked = lock_double | lock_word[word][position];
          end
        end

        e.dbe = account_double | limit_double | group_double | lock_double;
        if (e.dbe)
          e.reason = SUR_RSN_ECC;
        else if (!in_range || !record[SUR_ACC_VALID])
          e.reason = SUR_RSN_ACCOUNT_UNKNOWN;
        else if (new_or_replace) begin
          if (locked)
            e.reason = SUR_RSN_ACCOUNT_LOCKED;
        end
        e.other_dbe = r.ari_dbe | r.wot_dbe | r.exp_dbe | r.wsh_dbe | r.thr_dbe;
        e.commit = (e.reason == 0) && r.accept && !e.other_dbe;

        // an order that met a double-bit error anywhere locks its account, accepted or not
        if (in_range && (e.dbe || e.other_dbe)) begin
          lock_word[word] = lock_word_double ? '1 : (lock_word[word] | (64'd1 << position));
          lock_bad[word] = 0;
        end
      end

      SIDE_CTL: begin
        int size = (r.table_id == SUR_TID_ACCOUNT) ? ACCOUNTS
                 : (r.table_id == SUR_TID_LIMIT) ? LIMITS : GROUPS;
        int bad = 0;
        e.ctl_stage = (r.table_id == SUR_TID_ACCOUNT) ? 3 : 5;
        e.ctl_rdata = '0;
        e.ctl_rdata_known = 1;
        if (r.addr >= size) begin
          e.ctl_status = 4'b1000;
        end else if (r.write) begin
          case (r.table_id)
            SUR_TID_ACCOUNT: begin
              account_rec[r.addr] = r.data[SUR_ACC_W-1:0];
              account_bad[r.addr] = 0;
            end
            SUR_TID_LIMIT: begin
              limit_rec[r.addr] = r.data;
              limit_bad[r.addr] = 0;
            end
            default: begin
              group_rec[r.addr] = r.data[SUR_GRP_W-1:0];
              group_bad[r.addr] = 0;
            end
          endcase
        end else begin
          case (r.table_id)
            SUR_TID_ACCOUNT: begin
              e.ctl_rdata = {{(SUR_LIM_W - SUR_ACC_W){1'b0}}, account_rec[r.addr]};
              bad = account_bad[r.addr];
            end
            SUR_TID_LIMIT: begin
              e.ctl_rdata = limit_rec[r.addr];
              bad = limit_bad[r.addr];
            end
            default: begin
              e.ctl_rdata = {{(SUR_LIM_W - SUR_GRP_W){1'b0}}, group_rec[r.addr]};
              bad = group_bad[r.addr];
            end
          endcase
          if (bad != 0)
            expect_report(bad == 2, r.table_id, r.addr);
          e.ctl_status = (bad == 2) ? 4'b0001 : (bad == 1) ? 4'b0010 : 4'b0000;
          e.ctl_rdata_known = (bad != 2);
        end
      end

      LOCK_CLEAR, LOCK_READ: begin
        int word = r.addr / 64;
        int position = r.addr % 64;
        e.ctl_stage = 11;
        e.ctl_rdata = '0;
        e.ctl_rdata_known = 1;
        e.commit = 1;
        if (r.addr >= ACCOUNTS) begin
          e.ctl_status = 4'b1000;
        end else begin
          bit double = (lock_bad[word] == 2);
          if (lock_bad[word] != 0)
            expect_report(double, SUR_TID_LOCK, word);
          e.ctl_status = double ? 4'b0001 : (lock_bad[word] == 1) ? 4'b0010 : 4'b0000;
          if (r.what == LOCK_READ) begin
            e.ctl_rdata[0] = double | lock_word[word][position];
          end else begin
            lock_word[word] = (double ? '1 : lock_word[word]) & ~(64'd1 << position);
            lock_bad[word] = 0;
          end
        end
      end

      default: ;
    endcase

    // An execution report locks the account of its record when a word it uses had a
    // double-bit error, applied or not. It does not use the lock word itself.
    if (is_event(r)) begin
      int word = r.account / 64;
      int position = r.account % 64;
      e.commit = r.commit;
      if (r.ev_valid && r.account < ACCOUNTS && r.used && (r.wot_dbe || r.exp_dbe || r.wsh_dbe)) begin
        lock_word[word] = (lock_bad[word] == 2) ? '1 : (lock_word[word] | (64'd1 << position));
        lock_bad[word] = 0;
        event_locks++;
      end
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks, one call per falling edge before new inputs are driven

  function automatic int slot(int stage_cycle);
    return ((stage_cycle % RING) + RING) % RING;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_outputs();
    expect_t at2 = pending[slot(cycle - 2)];
    expect_t at3 = pending[slot(cycle - 3)];
    expect_t at5 = pending[slot(cycle - 5)];
    expect_t at10 = pending[slot(cycle - 10)];
    bit done_due = 0;
    expect_t done_op;

    if (map_fail_p10 !== (at10.reason != 0) || map_reason_p10 !== at10.reason)
      fail($sformatf("reason %02h fail %b, want %02h", map_reason_p10, map_fail_p10, at10.reason));
    if (map_dbe_p10 !== at10.dbe)
      fail($sformatf("dbe %b, want %b", map_dbe_p10, at10.dbe));
    if (at10.used && at10.order)
      reason_seen[at10.reason]++;

    if (at2.used && at2.order) begin
      if (map_group_known_p2 !== at2.account_clean)
        fail($sformatf("group known at P2 %b, want %b", map_group_known_p2, at2.account_clean));
      if (at2.account_clean && map_group_p2 !== at2.account_group)
        fail($sformatf("group at P2 %0d, want %0d", map_group_p2, at2.account_group));
    end

    if (at3.used && at3.order) begin
      if (at3.kill_known && map_account_kill_p3 !== at3.kill)
        fail($sformatf("account kill at P3 %b, want %b", map_account_kill_p3, at3.kill));
    end

    if (at5.group_known && map_group_p5 !== at5.group)
      fail($sformatf("group %0d, want %0d", map_group_p5, at5.group));
    if (at5.policy_known && map_policy_p5 !== at5.policy)
      fail($sformatf("policy %0d, want %0d", map_policy_p5, at5.policy));
    if (at5.limits_known && map_limits_p5 !== at5.limits)
      fail($sformatf("limits %h, want %h", map_limits_p5, at5.limits));
    if (at5.long_sale_known) begin
      if (map_long_sale_p5 !== at5.long_sale)
        fail($sformatf("long-sale flag %b, want %b", map_long_sale_p5, at5.long_sale));
      long_sale_seen[at5.long_sale]++;
    end

    foreach (pending[n]) begin
      int age = slot(cycle - n);
      if (pending[n].used && pending[n].ctl_stage != 0 && pending[n].ctl_stage == age) begin
        done_due = 1;
        done_op = pending[n];
      end
    end
    if (map_ctl_done !== done_due)
      fail($sformatf("ctl_done %b, want %b", map_ctl_done, done_due));
    else if (done_due) begin
      if (map_ctl_status !== done_op.ctl_status)
        fail($sformatf("ctl status %b, want %b", map_ctl_status, done_op.ctl_status));
      if (done_op.ctl_rdata_known
          && map_ctl_rdata !== {{(SUR_CTL_DATA_W - SUR_LIM_W){1'b0}}, done_op.ctl_rdata})
        fail($sformatf("ctl rdata %h, want %h", map_ctl_rdata[SUR_LIM_W-1:0], done_op.ctl_rdata));
    end

    if (map_ecc_valid === 1'b1) begin
      logic [20:0] key = {map_ecc_double, map_ecc_table, map_ecc_addr};
      if (!reports_due.exists(key) && scrub_may.exists(key)) begin
        scrub_reports[key] = scrub_reports.exists(key) ? scrub_reports[key] + 1 : 1;
      end else if (!reports_due.exists(key)) begin
        fail($sformatf("unexpected report %b %0d %0d", map_ecc_double, map_ecc_table, map_ecc_addr));
      end else begin
        reports_due[key]--;
        if (reports_due[key] == 0)
          reports_due.delete(key);
      end
    end else if (map_ecc_valid !== 1'b0) begin
      fail("ecc_valid unknown");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver

  function automatic request_t nothing();
    request_t r = '{what: NOTHING, default: '0};
    r.want = -1;
    r.accept = 1;
    return r;
  endfunction

  function automatic logic [SUR_DESC_KEEP_W-1:0] descriptor(request_t r);
    logic [SUR_DESC_KEEP_W-1:0] d;
    for (int n = 0; n < SUR_DESC_KEEP_W; n += 32)
      d[n +: 32] = $urandom;
    d[SUR_D_MSG +: 8] = (r.kind == SUR_OP_CANCEL) ? SUR_MSG_CANCEL
                      : (r.kind == SUR_OP_REPLACE) ? SUR_MSG_REPLACE : SUR_MSG_NEW;
    d[SUR_D_ACCOUNT +: 16] = r.account[15:0];
    return d;
  endfunction

  request_t order_source [RING];

  // every control operation waits for the one before to finish, as the
  // register block issues them
  function automatic bit is_control(request_t r);
    return r.what inside {SIDE_CTL, LOCK_CLEAR, LOCK_READ};
  endfunction

  task automatic step(request_t r);
    expect_t e;
    expect_t at10;
    expect_t at11;
    if (is_control(r))
      while (cycle < ctl_busy_until) begin
        request_t wait_slot = nothing();
        step(wait_slot);
      end
    @(negedge clk);
    if (rst_n)
      check_outputs();
    stall_seen[slot(cycle)] = (map_stall === 1'b1);
    apply_inject();

    op_valid_p0 = (r.what inside {ORDER, LOCK_CLEAR, LOCK_READ, OTHER, EVENT})
                || (r.what == SIDE_CTL && r.kind != SUR_OP_NONE);
    op_kind_p0 = (r.what == LOCK_CLEAR) ? SUR_OP_CTL_LOCK_CLEAR
               : (r.what == LOCK_READ) ? SUR_OP_CTL_LOCK_READ : r.kind;
    op_session_p0 = r.session[3:0];
    op_desc_p0 = descriptor(r);
    ctl_valid_p0 = (r.what == SIDE_CTL);
    ctl_table_p0 = r.table_id;
    ctl_write_p0 = r.write;
    ctl_addr_p0 = r.addr[15:0];
    ctl_data_p0 = {$urandom, $urandom, $urandom};
    ctl_data_p0[SUR_LIM_W-1:0] = r.data;

    e = rst_n ? model(r) : '{default: '0};
    if (r.want >= 0 && e.reason !== r.want[7:0])
      fail($sformatf("model gives %02h where the case was worked out as %02h", e.reason, r.want));
    pending[slot(cycle)] = e;
    if (is_control(r))
      ctl_busy_until = cycle + e.ctl_stage + 1;

    // an event's record keys at P4, noise for every other operation
    begin
      request_t source = order_source[slot(cycle - 4)];
      wot_ev_valid_p4 = 1'($urandom);
      wot_ev_account_p4 = 16'($urandom);
      if (pending[slot(cycle - 4)].used && is_event(source)) begin
        wot_ev_valid_p4 = source.ev_valid;
        wot_ev_account_p4 = source.ev_valid ? source.account[15:0] : 16'($urandom);
      end
    end

    // other units at P10, the verdict at P11
    at10 = pending[slot(cycle - 10)];
    at11 = pending[slot(cycle - 11)];
    {ari_dbe_p10, wot_dbe_p10, exp_dbe_p10, wsh_dbe_p10, thr_dbe_p10} = at10.used ? 5'b00000 : 5'($urandom);
    wot_used_p10 = 1'($urandom);
    if (at10.order || (at10.used && is_event(order_source[slot(cycle - 10)]))) begin
      request_t source = order_source[slot(cycle - 10)];
      {ari_dbe_p10, wot_dbe_p10, exp_dbe_p10, wsh_dbe_p10, thr_dbe_p10} =
        {source.ari_dbe, source.wot_dbe, source.exp_dbe, source.wsh_dbe, source.thr_dbe};
      if (!at10.order)
        wot_used_p10 = source.used;
    end else if (at10.used && !at10.order) begin
      // control operations and failed packets may see errors of their own, which lock nothing here
      {ari_dbe_p10, wot_dbe_p10, exp_dbe_p10, wsh_dbe_p10, thr_dbe_p10} =
        5'($urandom) & {5{$urandom_range(0, 3) == 0}};
    end
    vdt_commit_p11 = at11.used ? at11.commit : 1'($urandom);
    order_source[slot(cycle)] = r;
    cycle++;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) step(nothing());
  endtask

  function automatic request_t order(int account, int want = -1, logic [SUR_OP_W-1:0] kind = SUR_OP_NEW);
    request_t r = nothing();
    r.what = ORDER;
    r.kind = kind;
    r.account = account;
    r.session = $urandom_range(0, 15);
    r.want = want;
    return r;
  endfunction

  function automatic request_t side(logic [SUR_TID_W-1:0] table_id, bit write, int addr,
                                    logic [SUR_LIM_W-1:0] data = '0);
    request_t r = nothing();
    r.what = SIDE_CTL;
    r.table_id = table_id;
    r.write = write;
    r.addr = addr;
    r.data = data;
    return r;
  endfunction

  // An execution report whose record names the account. Double-bit errors in its
  // record (used clear) or in the words of the arithmetic and throttle units lock nothing.
  function automatic request_t event_op(int account, bit used, bit wot_dbe = 0, bit exp_dbe = 0,
                                        bit wsh_dbe = 0, bit commit = 1);
    request_t r = nothing();
    r.what = EVENT;
    r.kind = SUR_OP_EV_FILL;
    r.account = account;
    r.ev_valid = 1;
    r.used = used;
    r.wot_dbe = wot_dbe;
    r.exp_dbe = exp_dbe;
    r.wsh_dbe = wsh_dbe;
    r.commit = commit;
    return r;
  endfunction

  function automatic request_t lock_op(what_t what, int account);
    request_t r = nothing();
    r.what = what;
    r.addr = account;
    return r;
  endfunction

  // Bit flips wait until every write in flight has drained, then are made
  // between two launches.
  typedef struct {
    logic [3:0] table_id;
    int         addr;
    bit         two;
  } flip_t;

  flip_t flips [$];

  task automatic inject(logic [3:0] table_id, int addr, bit two);
    flip_t f;
    f.table_id = table_id;
    f.addr = addr;
    f.two = two;
    idle_cycles(24);
    flips.push_back(f);
    idle_cycles(1);
  endtask

  function automatic int lock_bank(int word);
    int bank = 0;
    for (int n = word; n != 0; n = n >> 2)
      bank = bank ^ (n & 3);
    return bank;
  endfunction

  task automatic apply_inject();
    while (flips.size() != 0) begin
      flip_t f = flips.pop_front();
      int data_w;
      int lanes;
      int lane;
      int bit_a;
      int bit_b;
      data_w = (f.table_id == SUR_TID_ACCOUNT) ? SUR_ACC_W
             : (f.table_id == SUR_TID_LIMIT) ? SUR_LIM_W
             : (f.table_id == SUR_TID_GROUP) ? SUR_GRP_W : 64;
      lanes = (data_w + 63) / 64;
      lane = $urandom_range(0, lanes - 1);
      bit_a = $urandom_range(64 * lane, (64 * lane + 63 < data_w) ? 64 * lane + 63 : data_w - 1);
      bit_b = f.two ? data_w + 8 * lane + $urandom_range(0, 7) : -1;
      case (f.table_id)
        SUR_TID_ACCOUNT: begin
          if (account_bad[f.addr] != 0) continue;
          dut.u_account.gen_bank[0].ram.inject(f.addr, bit_a, bit_b);
          account_bad[f.addr] = f.two ? 2 : 1;
        end
        SUR_TID_LIMIT: begin
          if (limit_bad[f.addr] != 0) continue;
          dut.u_limit.gen_bank[0].ram.inject(f.addr, bit_a, bit_b);
          limit_bad[f.addr] = f.two ? 2 : 1;
        end
        SUR_TID_GROUP: begin
          if (group_bad[f.addr] != 0) continue;
          dut.u_group.gen_bank[0].ram.inject(f.addr, bit_a, bit_b);
          group_bad[f.addr] = f.two ? 2 : 1;
        end
        default: begin
          if (lock_bad[f.addr] != 0) continue;
          case (lock_bank(f.addr))
            0: dut.u_lock.gen_bank[0].ram.inject(f.addr >> 2, bit_a, bit_b);
            1: dut.u_lock.gen_bank[1].ram.inject(f.addr >> 2, bit_a, bit_b);
            2: dut.u_lock.gen_bank[2].ram.inject(f.addr >> 2, bit_a, bit_b);
            default: dut.u_lock.gen_bank[3].ram.inject(f.addr >> 2, bit_a, bit_b);
          endcase
          lock_bad[f.addr] = f.two ? 2 : 1;
        end
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic setup_accounts();
    for (int n = 0; n < LIMITS; n++)
      step(side(SUR_TID_LIMIT, 1, n, random_limits()));
    for (int n = 0; n < GROUPS; n++)
      step(side(SUR_TID_GROUP, 1, n, SUR_LIM_W'($urandom_range(0, 2))));
    for (int n = 0; n < ACCOUNTS; n++)
      step(side(SUR_TID_ACCOUNT, 1, n,
                SUR_LIM_W'(make_account($urandom_range(0, 15) != 0, $urandom_range(0, 15) == 0,
                                        $urandom_range(0, 4095), $urandom_range(0, 4095),
                                        $urandom_range(0, 3) == 0))));
    idle_cycles(12);
  endtask

  // An order launched in the cycle before a limit update sees the old
  // record, one launched after sees the new.
  task automatic limit_updates();
    logic [SUR_LIM_W-1:0] old_limits;
    logic [SUR_LIM_W-1:0] new_limits;
    expect_t e;
    step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7, 9))));
    step(side(SUR_TID_GROUP, 1, 7, SUR_LIM_W'(SUR_POLICY_CANCEL_OLD)));
    for (int round = 0; round < 20; round++) begin
      old_limits = random_limits();
      new_limits = random_limits();
      step(side(SUR_TID_LIMIT, 1, 9, old_limits));
      idle_cycles(round % 3);
      step(order(100, SUR_RSN_NONE));
      e = pending[slot(cycle - 1)];
      if (e.limits !== old_limits)
        fail("order before the update does not expect the old limits");
      step(side(SUR_TID_LIMIT, 1, 9, new_limits));
      step(order(100, SUR_RSN_NONE, (round % 2 == 0) ? SUR_OP_NEW : SUR_OP_REPLACE));
      e = pending[slot(cycle - 1)];
      if (e.limits !== new_limits)
        fail("order after the update does not expect the new limits");
      // the group policy and the account record behave the same way
      step(side(SUR_TID_GROUP, 1, 7, SUR_LIM_W'(round % 3)));
      step(order(100, SUR_RSN_NONE));
      step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7 + round % 2, 9 - round % 2))));
      step(order(100, SUR_RSN_NONE));
      step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7, 9))));
    end
    // The long-sale flag changes between two orders exactly as the limits do,
    // and an ACCOUNT read returns it.
    for (int round = 0; round < 8; round++) begin
      bit flag = round % 2;
      step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7, 9, !flag))));
      idle_cycles(round % 3);
      step(order(100, SUR_RSN_NONE, (round % 4 < 2) ? SUR_OP_NEW : SUR_OP_REPLACE));
      e = pending[slot(cycle - 1)];
      if (e.long_sale !== !flag)
        fail("order before the ACCOUNT write does not expect the old long-sale flag");
      step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7, 9, flag))));
      step(order(100, SUR_RSN_NONE));
      e = pending[slot(cycle - 1)];
      if (e.long_sale !== flag)
        fail("order after the ACCOUNT write does not expect the new long-sale flag");
      step(side(SUR_TID_ACCOUNT, 0, 100));
    end
    step(side(SUR_TID_ACCOUNT, 1, 100, SUR_LIM_W'(make_account(1, 0, 7, 9))));
    // reads of each table, and addresses beyond them
    step(side(SUR_TID_LIMIT, 0, 9));
    step(side(SUR_TID_GROUP, 0, 7));
    step(side(SUR_TID_ACCOUNT, 0, 100));
    step(side(SUR_TID_ACCOUNT, 0, ACCOUNTS));
    step(side(SUR_TID_LIMIT, 1, LIMITS, '1));
    step(side(SUR_TID_GROUP, 0, 16'hFFFF));
    idle_cycles(12);
  endtask

  task automatic lock_by_error();
    request_t r;
    step(side(SUR_TID_ACCOUNT, 1, 200, SUR_LIM_W'(make_account(1, 0, 1, 1))));
    step(side(SUR_TID_ACCOUNT, 1, 201, SUR_LIM_W'(make_account(1, 0, 1, 1))));
    step(side(SUR_TID_ACCOUNT, 1, 202, SUR_LIM_W'(make_account(1, 0, 1, 1))));
    idle_cycles(4);
    for (int round = 0; round < 6; round++) begin
      // a double-bit error elsewhere locks the account, accepted or not
      r = order(200, SUR_RSN_NONE);
      case (round % 5)
        0: r.wot_dbe = 1;
        1: r.exp_dbe = 1;
        2: r.wsh_dbe = 1;
        3: r.thr_dbe = 1;
        default: r.ari_dbe = 1;
      endcase
      step(r);
      // the next order slot on the same account is already locked
      step(nothing());
      step(order(200, SUR_RSN_ACCOUNT_LOCKED));
      // cancels pass locks, another account of the word is not locked
      step(order(200, SUR_RSN_NONE, SUR_OP_CANCEL));
      step(order(201, SUR_RSN_NONE));
      step(lock_op(LOCK_READ, 200));
      step(lock_op(LOCK_CLEAR, 200));
      // the slot right after the clear sees it
      step(order(200, SUR_RSN_NONE));
      step(lock_op(LOCK_READ, 200));
      // an order one cycle behind the error
      r = order(202, SUR_RSN_NONE);
      r.exp_dbe = 1;
      step(r);
      step(order(202, SUR_RSN_ACCOUNT_LOCKED, SUR_OP_REPLACE));
      step(lock_op(LOCK_CLEAR, 202));
      step(order(202, SUR_RSN_NONE));
      idle_cycles(round % 2);
    end
    // clear and read right behind each other, and out of range
    step(lock_op(LOCK_CLEAR, 201));
    step(lock_op(LOCK_READ, 201));
    step(lock_op(LOCK_READ, ACCOUNTS));
    step(lock_op(LOCK_CLEAR, 16'hFFFF));
    step(order(ACCOUNTS, SUR_RSN_ACCOUNT_UNKNOWN));
    idle_cycles(12);
  endtask

  task automatic lock_word_errors();
    int word;
    for (int round = 0; round < 6; round++) begin
      word = 2 + round;
      for (int n = 0; n < 4; n++)
        step(side(SUR_TID_ACCOUNT, 1, 64 * word + n, SUR_LIM_W'(make_account(1, 0, 2, 2))));
      step(lock_op(LOCK_CLEAR, 64 * word));
      inject(SUR_TID_LOCK, word, 1);
      if (round % 3 == 2) begin
        // a control read reports the error and locks nothing
        step(lock_op(LOCK_READ, 64 * word + 1));
        step(lock_op(LOCK_READ, 64 * word + 2));
      end
      if (round % 3 == 1) begin
        // a clear rewrites the word locked except for its own bit
        step(lock_op(LOCK_CLEAR, 64 * word + 1));
        step(order(64 * word + 1, SUR_RSN_NONE));
        step(order(64 * word + 2, SUR_RSN_ACCOUNT_LOCKED));
      end else begin
        // a cancel does not use the word: no error, no report, no rewrite
        step(order(64 * word + 2, SUR_RSN_NONE, SUR_OP_CANCEL));
        if (round == 3) begin
          // unless another unit's error locks its account, which rewrites the word locked
          request_t r = order(64 * word + 2, SUR_RSN_NONE, SUR_OP_CANCEL);
          r.wot_dbe = 1;
          step(r);
          step(order(64 * word, SUR_RSN_ACCOUNT_LOCKED));
        end else begin
          step(order(64 * word, SUR_RSN_ECC));
        end
        step(order(64 * word + 1, SUR_RSN_ACCOUNT_LOCKED));
        step(order(64 * word + 2, SUR_RSN_NONE, SUR_OP_CANCEL));
        step(order(64 * word + 3, SUR_RSN_ACCOUNT_LOCKED, SUR_OP_REPLACE));
      end
      step(lock_op(LOCK_READ, 64 * word + 3));
      for (int n = 0; n < 4; n++)
        step(lock_op(LOCK_CLEAR, 64 * word + n));
      step(order(64 * word + 3, SUR_RSN_NONE));
    end
    // an invalid account record still names its limit and group
    step(side(SUR_TID_ACCOUNT, 1, 500, SUR_LIM_W'(make_account(0, 0, 40, 40))));
    step(lock_op(LOCK_CLEAR, 500));
    inject(SUR_TID_LIMIT, 40, 1);
    step(order(500, SUR_RSN_ECC));
    step(order(500, SUR_RSN_ACCOUNT_UNKNOWN, SUR_OP_CANCEL));
    step(side(SUR_TID_LIMIT, 1, 40, random_limits()));
    step(order(500, SUR_RSN_ACCOUNT_UNKNOWN));
    // one bit is corrected and changes nothing
    inject(SUR_TID_LOCK, 9, 0);
    step(order(64 * 9 + 5));
    step(lock_op(LOCK_READ, 64 * 9 + 5));
    idle_cycles(12);
  endtask

  task automatic record_errors();
    for (int round = 0; round < 8; round++) begin
      int account = 300 + round;
      int limit = 20 + round;
      int group = 30 + round;
      step(side(SUR_TID_ACCOUNT, 1, account, SUR_LIM_W'(make_account(1, 0, group, limit))));
      step(side(SUR_TID_LIMIT, 1, limit, random_limits()));
      step(side(SUR_TID_GROUP, 1, group, SUR_LIM_W'(1)));
      step(lock_op(LOCK_CLEAR, account));
      case (round % 4)
        0: inject(SUR_TID_ACCOUNT, account, round >= 4);
        1: inject(SUR_TID_LIMIT, limit, round >= 4);
        2: inject(SUR_TID_GROUP, group, round >= 4);
        default: inject(SUR_TID_ACCOUNT, account, 1);
      endcase
      step(order(account, -1, (round % 4 == 1) ? SUR_OP_CANCEL : SUR_OP_NEW));
      step(order(account));
      step(side(SUR_TID_ACCOUNT, 0, account));
      step(side(SUR_TID_LIMIT, 0, limit));
      step(side(SUR_TID_GROUP, 0, group));
      step(lock_op(LOCK_READ, account));
      step(side(SUR_TID_ACCOUNT, 1, account, SUR_LIM_W'(make_account(1, 0, group, limit))));
      step(side(SUR_TID_LIMIT, 1, limit, random_limits()));
      step(side(SUR_TID_GROUP, 1, group, SUR_LIM_W'(2)));
    end
    idle_cycles(12);
  endtask

  // Execution reports lock the account of their record on a double-bit error in a word
  // they use, committed or not, and the slot right behind sees the lock.
  task automatic event_lock_cases();
    request_t r;
    for (int n = 0; n < 4; n++)
      step(side(SUR_TID_ACCOUNT, 1, 704 + n, SUR_LIM_W'(make_account(1, 0, 5, 5))));
    for (int n = 0; n < 4; n++)
      step(lock_op(LOCK_CLEAR, 704 + n));
    idle_cycles(2);
    for (int round = 0; round < 3; round++) begin
      // each kind of error, the event failed or applied, then an order right behind
      step(event_op(704, 1, round == 0, round == 1, round == 2, round[0]));
      step(order(704, SUR_RSN_ACCOUNT_LOCKED));
      step(order(705, SUR_RSN_NONE));
      step(lock_op(LOCK_READ, 704));
      // the clear takes it away again, and the slot right behind the clear sees that
      step(lock_op(LOCK_CLEAR, 704));
      step(order(704, SUR_RSN_NONE));
      idle_cycles(round);
    end

    // errors that lock nothing: the record not live, the arithmetic and throttle words
    step(event_op(704, 0, 1, 1, 1));
    step(order(704, SUR_RSN_NONE));
    r = event_op(704, 1);
    r.ari_dbe = 1;
    r.thr_dbe = 1;
    step(r);
    step(order(704, SUR_RSN_NONE));
    r = event_op(704, 1, 1);
    r.ev_valid = 0;
    r.used = 0;
    step(r);
    step(order(704, SUR_RSN_NONE));
    step(event_op(ACCOUNTS + 5, 1, 0, 1));
    step(order(704, SUR_RSN_NONE));
    step(lock_op(LOCK_READ, 704));

    // an order and an event locking two accounts of one word in adjacent slots
    r = order(705, SUR_RSN_NONE);
    r.exp_dbe = 1;
    step(r);
    step(event_op(706, 1, 0, 0, 1));
    step(order(705, SUR_RSN_ACCOUNT_LOCKED));
    step(order(706, SUR_RSN_ACCOUNT_LOCKED, SUR_OP_REPLACE));
    step(order(707, SUR_RSN_NONE));
    step(lock_op(LOCK_READ, 705));
    step(lock_op(LOCK_READ, 706));
    // an event right behind a clear of its own account, and a clear right behind the event
    step(lock_op(LOCK_CLEAR, 706));
    step(event_op(706, 1, 1));
    step(lock_op(LOCK_CLEAR, 706));
    step(order(706, SUR_RSN_NONE));
    step(lock_op(LOCK_CLEAR, 705));
    step(event_op(705, 1, 0, 0, 1, 0));
    step(event_op(707, 1, 0, 1, 0, 1));
    step(order(705, SUR_RSN_ACCOUNT_LOCKED));
    step(order(707, SUR_RSN_ACCOUNT_LOCKED));
    step(lock_op(LOCK_CLEAR, 705));
    step(lock_op(LOCK_CLEAR, 707));
    step(order(705, SUR_RSN_NONE));
    step(order(707, SUR_RSN_NONE));

    // an event does not use its lock word: a double-bit error there is not reported, and
    // a locking event rewrites the word with every bit set
    for (int locks = 0; locks < 2; locks++) begin
      inject(SUR_TID_LOCK, 11, 1);
      step(event_op(704, 1, 0, 0, 0));
      if (locks) begin
        step(event_op(704, 1, 1));
        step(order(705, SUR_RSN_ACCOUNT_LOCKED));
        step(order(707, SUR_RSN_ACCOUNT_LOCKED));
      end else begin
        step(order(705, SUR_RSN_ECC));
      end
      for (int n = 0; n < 4; n++)
        step(lock_op(LOCK_CLEAR, 704 + n));
      step(order(704, SUR_RSN_NONE));
    end
    // a single-bit error is neither reported nor in the way
    inject(SUR_TID_LOCK, 11, 0);
    step(event_op(706, 1, 0, 1));
    step(order(706, SUR_RSN_ACCOUNT_LOCKED));
    step(lock_op(LOCK_CLEAR, 706));
    step(order(704, SUR_RSN_NONE));
    idle_cycles(12);
    if (event_locks == 0)
      fail("no event locked an account");
  endtask

  // The kill switches are decided by the throttle unit. The mapper only
  // passes the account's kill flag on at P3, and its orders pass here.
  task automatic kill_switches();
    step(side(SUR_TID_ACCOUNT, 1, 400, SUR_LIM_W'(make_account(1, 0, 3, 3))));
    step(side(SUR_TID_ACCOUNT, 1, 401, SUR_LIM_W'(make_account(1, 1, 3, 3))));
    step(side(SUR_TID_ACCOUNT, 1, 402, SUR_LIM_W'(make_account(0, 1, 3, 3))));
    step(lock_op(LOCK_CLEAR, 400));
    step(lock_op(LOCK_CLEAR, 401));
    step(order(400, SUR_RSN_NONE));
    step(order(401, SUR_RSN_NONE));
    step(order(401, SUR_RSN_NONE, SUR_OP_REPLACE));
    step(order(401, SUR_RSN_NONE, SUR_OP_CANCEL));
    step(order(402, SUR_RSN_ACCOUNT_UNKNOWN, SUR_OP_CANCEL));
    idle_cycles(12);
  endtask

  // The arbiter sees map_stall one cycle late and may still launch in the
  // cycle after that, so we hold an order only when the stall was seen two
  // cycles ago. Every order of the burst finds four single-bit errors, one in
  // each table, which is four reports a cycle against one drained.
  task automatic report_burst(int orders);
    int account = 600;
    int limit = 50;
    int group = 50;
    int word = account / 64;
    int held = 0;
    bit stalled = 0;
    step(side(SUR_TID_ACCOUNT, 1, account, SUR_LIM_W'(make_account(1, 0, group, limit))));
    step(side(SUR_TID_LIMIT, 1, limit, random_limits()));
    step(side(SUR_TID_GROUP, 1, group, SUR_LIM_W'(1)));
    step(lock_op(LOCK_CLEAR, account));
    inject(SUR_TID_ACCOUNT, account, 0);
    inject(SUR_TID_LIMIT, limit, 0);
    inject(SUR_TID_GROUP, group, 0);
    inject(SUR_TID_LOCK, word, 0);

    for (int n = 0; n < orders; n++) begin
      while (stall_seen[slot(cycle - 2)]) begin
        stalled = 1;
        held++;
        step(nothing());
      end
      step(order(account, SUR_RSN_NONE, (n % 3 == 2) ? SUR_OP_REPLACE : SUR_OP_NEW));
    end
    idle_cycles(12);
    $display("report burst: %0d orders, held for %0d cycles", orders, held);
    if (!stalled)
      fail("four reports a cycle never raised map_stall");

    // a clean account afterwards reports nothing
    step(side(SUR_TID_ACCOUNT, 1, account, SUR_LIM_W'(make_account(1, 0, group, limit))));
    step(side(SUR_TID_LIMIT, 1, limit, random_limits()));
    step(side(SUR_TID_GROUP, 1, group, SUR_LIM_W'(1)));
    step(lock_op(LOCK_CLEAR, account));
    step(order(account, SUR_RSN_NONE));
    idle_cycles(12);
  endtask


  // ---------------------------------------------------------------------------
  // Scrub

  function automatic logic [20:0] report_key(bit double, logic [3:0] table_id, int addr);
    return {double, table_id, addr[15:0]};
  endfunction

  // The three record tables' laps, forced from here so that the lap rule is
  // tested whatever the record tables' own walks do.
  logic [2:0] record_laps = '0;
  bit         laps_forced = 0;
  logic [3:0] laps_seen = '0;
  int         unit_laps = 0;
  int         lock_laps = 0;
  logic       laps_expected = 1'b0;

  always @(negedge clk) begin
    if (rst_n && laps_forced) begin
      logic [3:0] seen_next;
      seen_next = laps_seen | {dut.lock_scrub_lap, dut.group_scrub_lap, dut.limit_scrub_lap,
                               dut.account_scrub_lap};
      lock_laps += dut.lock_scrub_lap;
      laps_seen <= (&seen_next) ? 4'd0 : seen_next;
      if (map_scrub_lap !== laps_expected)
        fail($sformatf("map_scrub_lap %b, want %b", map_scrub_lap, laps_expected));
      unit_laps += map_scrub_lap;
      laps_expected <= &seen_next;
    end
  end

  task automatic force_laps();
    force dut.account_scrub_lap = record_laps[0];
    force dut.limit_scrub_lap = record_laps[1];
    force dut.group_scrub_lap = record_laps[2];
    laps_forced = 1;
  endtask

  task automatic release_laps();
    laps_forced = 0;
    release dut.account_scrub_lap;
    release dut.limit_scrub_lap;
    release dut.group_scrub_lap;
  endtask

  // A single-bit lock word is corrected once and reported once, a double is
  // reported on every lap and never written back, and the unit laps only once
  // every table has.
  task automatic scrub_lock_words();
    int single_word = 3;
    int double_word = 9;
    logic [20:0] single_key = report_key(0, SUR_TID_LOCK, single_word);
    logic [20:0] double_key = report_key(1, SUR_TID_LOCK, double_word);
    int laps_before;

    csr_scrub_en = 1'b0;
    force_laps();
    idle_cycles(4);
    inject(SUR_TID_LOCK, single_word, 0);
    inject(SUR_TID_LOCK, double_word, 1);
    scrub_may[single_key] = 1;
    scrub_may[double_key] = 1;

    csr_scrub_en = 1'b1;
    idle_cycles(200);
    if (lock_laps < 4)
      fail($sformatf("the lock table lapped %0d times in 200 cycles", lock_laps));
    if (unit_laps != 0)
      fail("map_scrub_lap pulsed before the record tables lapped");
    if (!scrub_reports.exists(single_key) || scrub_reports[single_key] != 1)
      fail($sformatf("single-bit lock word reported %0d times by the scrub, want once",
                     scrub_reports.exists(single_key) ? scrub_reports[single_key] : 0));
    if (!scrub_reports.exists(double_key) || scrub_reports[double_key] < lock_laps - 1)
      fail($sformatf("double-bit lock word reported %0d times in %0d laps",
                     scrub_reports.exists(double_key) ? scrub_reports[double_key] : 0, lock_laps));
    lock_bad[single_word] = 0;

    // the corrected word reads clean, the double still double
    step(lock_op(LOCK_READ, 64 * single_word + 5));
    step(lock_op(LOCK_READ, 64 * double_word + 5));
    idle_cycles(20);

    // record table laps one at a time, then all in one cycle
    laps_before = unit_laps;
    for (int n = 0; n < 3; n++) begin
      record_laps = 3'b001 << n;
      idle_cycles(1);
      record_laps = '0;
      idle_cycles(3);
    end
    idle_cycles(40);
    if (unit_laps != laps_before + 1)
      fail($sformatf("map_scrub_lap pulsed %0d times after one lap of every table", unit_laps - laps_before));
    record_laps = 3'b111;
    idle_cycles(60);
    record_laps = '0;
    if (unit_laps < laps_before + 3)
      fail("map_scrub_lap did not follow the lock table's laps");

    // clearing the enable stops the walk where it is
    csr_scrub_en = 1'b0;
    idle_cycles(4);
    laps_before = lock_laps;
    begin
      int stopped_at = dut.u_lock.scrub_addr;
      idle_cycles(50);
      if (lock_laps != laps_before || dut.u_lock.scrub_addr != stopped_at)
        fail("the lock table walked with csr_scrub_en low");
    end

    // rewrite the double word through a clear, which the scrub then leaves alone
    step(lock_op(LOCK_CLEAR, 64 * double_word + 5));
    idle_cycles(20);
    scrub_reports.delete();
    csr_scrub_en = 1'b1;
    idle_cycles(100);
    if (scrub_reports.size() != 0)
      fail("the scrub reported a word after it was rewritten");
    csr_scrub_en = 1'b0;
    release_laps();
    scrub_may.delete();
    scrub_reports.delete();
    idle_cycles(12);
  endtask

  // A lock write that lands after the scrub read of its word wins over the
  // scrub's write-back. The single-bit error is found by the order or by the
  // scrub, whichever reads it first, so its report may come from either.
  task automatic scrub_write_race();
    for (int offset = 0; offset < 16; offset++) begin
      int walk_at;
      int word;
      int account;
      logic [20:0] key;
      csr_scrub_en = 1'b0;
      idle_cycles(2);
      walk_at = dut.u_lock.scrub_addr;
      word = (walk_at + 1) % LOCK_WORDS;
      account = 64 * word + offset;
      key = report_key(0, SUR_TID_LOCK, word);
      step(lock_op(LOCK_CLEAR, account));
      idle_cycles(12);
      inject(SUR_TID_LOCK, word, 0);
      scrub_may[key] = 1;
      begin
        request_t r = order(account);
        r.thr_dbe = 1;
        step(r);
      end
      // the walk resumes a few cycles into the order, so it reads the word
      // somewhere between the order's read and a few cycles after its write
      idle_cycles(offset);
      csr_scrub_en = 1'b1;
      idle_cycles(30);
      csr_scrub_en = 1'b0;
      if (reports_due.exists(key)) begin
        if (scrub_reports.exists(key)) begin
          reports_due[key]--;
          if (reports_due[key] == 0)
            reports_due.delete(key);
        end
      end
      scrub_may.delete(key);
      scrub_reports.delete(key);
      step(lock_op(LOCK_READ, account));
      idle_cycles(12);
    end
  endtask

  // Scrub findings behind a burst of operation findings: the queue holds the
  // walk back and loses nothing.
  task automatic scrub_behind_burst(int orders);
    int held = 0;
    int hold_cycles = 0;
    int account = 600;
    int limit = 50;
    int group = 50;
    csr_scrub_en = 1'b0;
    step(side(SUR_TID_ACCOUNT, 1, account, SUR_LIM_W'(make_account(1, 0, group, limit))));
    step(side(SUR_TID_LIMIT, 1, limit, random_limits()));
    step(side(SUR_TID_GROUP, 1, group, SUR_LIM_W'(1)));
    step(lock_op(LOCK_CLEAR, account));
    inject(SUR_TID_ACCOUNT, account, 0);
    inject(SUR_TID_LIMIT, limit, 0);
    inject(SUR_TID_GROUP, group, 0);
    for (int word = 0; word < LOCK_WORDS; word++)
      if (word != account / 64) begin
        inject(SUR_TID_LOCK, word, 1);
        scrub_may[report_key(1, SUR_TID_LOCK, word)] = 1;
      end
    csr_scrub_en = 1'b1;
    for (int n = 0; n < orders; n++) begin
      while (stall_seen[slot(cycle - 2)]) begin
        held++;
        step(nothing());
      end
      step(order(account, SUR_RSN_NONE));
      hold_cycles += (dut.scrub_hold === 1'b1);
    end
    csr_scrub_en = 1'b0;
    idle_cycles(60);
    $display("scrub behind a burst: held orders %0d cycles, scrub held %0d cycles", held, hold_cycles);
    if (hold_cycles == 0)
      fail("the report queue never held the scrub back");
    scrub_may.delete();
    scrub_reports.delete();
  endtask

  task automatic random_traffic(int operations);
    for (int n = 0; n < operations; n++) begin
      request_t r = nothing();
      int pick = $urandom_range(0, 999);
      int account = ($urandom_range(0, 49) == 0) ? $urandom_range(ACCOUNTS, 65535)
                  : ($urandom_range(0, 1) == 0) ? $urandom_range(0, 31) : $urandom_range(0, ACCOUNTS - 1);
      if (pick < 450) begin
        r = order(account, -1, ($urandom_range(0, 3) == 0) ? SUR_OP_CANCEL
                              : ($urandom_range(0, 2) == 0) ? SUR_OP_REPLACE : SUR_OP_NEW);
        r.accept = ($urandom_range(0, 3) != 0);
        r.ari_dbe = ($urandom_range(0, 59) == 0);
        r.wot_dbe = ($urandom_range(0, 59) == 0);
        r.exp_dbe = ($urandom_range(0, 59) == 0);
        r.wsh_dbe = ($urandom_range(0, 59) == 0);
        r.thr_dbe = ($urandom_range(0, 59) == 0);
      end else if (pick < 560) begin
        int table_pick = $urandom_range(0, 2);
        logic [SUR_TID_W-1:0] table_id = (table_pick == 0) ? SUR_TID_ACCOUNT
                                       : (table_pick == 1) ? SUR_TID_LIMIT : SUR_TID_GROUP;
        int size = (table_pick == 0) ? ACCOUNTS : (table_pick == 1) ? LIMITS : GROUPS;
        int addr = ($urandom_range(0, 29) == 0) ? $urandom_range(size, 65535)
                 : (table_pick == 0) ? account : $urandom_range(0, size - 1);
        logic [SUR_LIM_W-1:0] data = (table_pick == 0)
          ? SUR_LIM_W'(make_account($urandom_range(0, 9) != 0, $urandom_range(0, 9) == 0,
                                    $urandom_range(0, 4095), $urandom_range(0, 4095),
                                    $urandom_range(0, 1)))
          : (table_pick == 1) ? random_limits() : SUR_LIM_W'($urandom_range(0, 3));
        r = side(table_id, $urandom_range(0, 2) != 0, addr, data);
        // a one-stage control operation may share its slot with an event
        if ($urandom_range(0, 1) == 1) begin
          r.kind = SUR_OP_EV_FILL;
          r.account = $urandom_range(0, ACCOUNTS - 1);
          r.ev_valid = 1;
          r.used = 1;
          r.exp_dbe = ($urandom_range(0, 9) == 0);
          r.commit = 1;
        end
      end else if (pick < 640) begin
        r = lock_op(LOCK_CLEAR, ($urandom_range(0, 29) == 0) ? $urandom_range(ACCOUNTS, 65535) : account);
      end else if (pick < 690) begin
        r = lock_op(LOCK_READ, account);
      end else if (pick < 760) begin
        r.what = OTHER;
        r.kind = ($urandom_range(0, 1) == 0) ? SUR_OP_BAD : SUR_OP_CTL_EXP_READ;
        r.account = account;
      end else if (pick >= 762 && pick < 900) begin
        r = event_op(account, $urandom_range(0, 3) != 0, $urandom_range(0, 19) == 0,
                     $urandom_range(0, 19) == 0, $urandom_range(0, 19) == 0, $urandom_range(0, 1));
        r.kind = 5'($urandom_range(SUR_OP_EV_ACK, SUR_OP_EV_REPL_RESTORE));
        r.ari_dbe = ($urandom_range(0, 9) == 0);
        r.thr_dbe = ($urandom_range(0, 9) == 0);
        // garbage and reference prices have no record
        if (r.kind inside {SUR_OP_EV_BAD, SUR_OP_EV_REF_PRICE} || $urandom_range(0, 19) == 0) begin
          r.ev_valid = 0;
          r.used = 0;
        end
      end else if (pick < 762) begin
        int table_pick = $urandom_range(0, 3);
        int two = $urandom_range(0, 1);
        case (table_pick)
          0: inject(SUR_TID_ACCOUNT, $urandom_range(0, 31), two);
          1: inject(SUR_TID_LIMIT, $urandom_range(0, LIMITS - 1), two);
          2: inject(SUR_TID_GROUP, $urandom_range(0, GROUPS - 1), two);
          default: inject(SUR_TID_LOCK, $urandom_range(0, LOCK_WORDS - 1), two);
        endcase
        continue;
      end
      step(r);
    end
    idle_cycles(30);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    string scenario;
    int operations;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "directed";
    if (!$value$plusargs("operations=%d", operations))
      operations = 20000;
    for (int n = 0; n < RING; n++) begin
      pending[n] = '{default: '0};
      order_source[n] = nothing();
      stall_seen[n] = 0;
    end
    foreach (account_rec[n]) begin
      account_rec[n] = '0;
      account_bad[n] = 0;
    end
    foreach (limit_rec[n]) begin
      limit_rec[n] = '0;
      limit_bad[n] = 0;
    end
    foreach (group_rec[n]) begin
      group_rec[n] = '0;
      group_bad[n] = 0;
    end
    foreach (lock_word[n]) begin
      lock_word[n] = '0;
      lock_bad[n] = 0;
    end

    idle_cycles(4);
    rst_n = 1'b1;
    while (!map_init_done)
      idle_cycles(1);
    idle_cycles(2);

    setup_accounts();
    if (scenario == "directed") begin
      limit_updates();
      lock_by_error();
      lock_word_errors();
      record_errors();
      kill_switches();
      event_lock_cases();
    end else if (scenario == "random") begin
      random_traffic(operations);
    end else if (scenario == "report_burst") begin
      report_burst(operations);
    end else if (scenario == "scrub") begin
      scrub_lock_words();
      scrub_write_race();
      scrub_behind_burst(operations);
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end
    idle_cycles(40);

    foreach (reports_due[key])
      fail($sformatf("%0d reports of %b %0d %0d never came", reports_due[key], key[20], key[19:16],
                     key[15:0]));

    if (scenario inside {"directed", "random"} && (long_sale_seen[0] == 0 || long_sale_seen[1] == 0))
      fail($sformatf("long-sale flag seen clear %0d and set %0d times", long_sale_seen[0], long_sale_seen[1]));

    $display("reasons seen:");
    for (int n = 0; n < 256; n++)
      if (reason_seen[n] != 0)
        $display("  %02h: %0d", n, reason_seen[n]);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
