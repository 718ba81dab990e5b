// Throttle unit test: kill switches, token buckets and repeated orders against a serial model

`ifndef THR_ACCOUNTS
`define THR_ACCOUNTS 64
`endif

// instance of the BUCKET table inside sur_thr, for error injection
`ifndef THR_BUCKET_TABLE
`define THR_BUCKET_TABLE dut.u_table
`endif

module tb_sur_thr;

`include "sur_defs.vh"

  localparam int ACCOUNTS    = `THR_ACCOUNTS;
  localparam int SYMBOLS     = 1 << SUR_SYM_W;
  localparam int READ_STAGE  = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam int LAST_STAGE  = SUR_P_COMMIT;
  localparam int MAX_CYCLES  = 3_000_000;
  localparam int MAX_ERRORS  = 20;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                        clk;
  logic                        rst_n;
  logic                        op_valid_p0;
  logic [SUR_OP_W-1:0]         op_kind_p0;
  logic [SUR_SESSION_W-1:0]    op_session_p0;
  logic [SUR_DESC_KEEP_W-1:0]  op_desc_p0;
  logic [SUR_TIME_W-1:0]       op_time_p0;
  logic [SUR_TIME_W-1:0]       time_ns;
  logic                        evt_init_done;
  logic                        csr_global_kill;
  logic [SUR_SESSIONS-1:0]     csr_session_kill;
  logic [31:0]                 csr_thr_interval;
  logic                        csr_thr_interval_we;
  logic [31:0]                 csr_thr_sess;
  logic [31:0]                 csr_thr_acct;
  logic [63:0]                 csr_repeat_ns;
  logic                        map_account_kill_p3;
  logic                        vdt_commit_p11;
  logic [SUR_REASON_W-1:0]     vdt_reason_p11;
  logic                        thr_fail_p10;
  logic [SUR_REASON_W-1:0]     thr_reason_p10;
  logic                        thr_dbe_p10;
  logic                        thr_stall;
  logic                        thr_init_done;
  logic                        thr_ecc_valid;
  logic                        thr_ecc_double;
  logic [SUR_TID_W-1:0]        thr_ecc_table;
  logic [15:0]                 thr_ecc_addr;
  logic [SUR_TID_W-1:0]        ctl_table_p0;
  logic [15:0]                 ctl_addr_p0;
  logic                        csr_scrub_en;
  logic                        thr_ctl_done;
  logic [3:0]                  thr_ctl_status;
  logic                        thr_scrub_lap;

  sur_thr #(
    .ACCOUNTS (ACCOUNTS)
  ) dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .op_valid_p0         (op_valid_p0),
    .op_kind_p0          (op_kind_p0),
    .op_session_p0       (op_session_p0),
    .op_desc_p0          (op_desc_p0),
    .op_time_p0          (op_time_p0),
    .ctl_table_p0        (ctl_table_p0),
    .ctl_addr_p0         (ctl_addr_p0),
    .time_ns             (time_ns),
    .evt_init_done       (evt_init_done),
    .csr_global_kill     (csr_global_kill),
    .csr_session_kill    (csr_session_kill),
    .csr_thr_interval    (csr_thr_interval),
    .csr_thr_interval_we (csr_thr_interval_we),
    .csr_thr_sess        (csr_thr_sess),
    .csr_thr_acct        (csr_thr_acct),
    .csr_repeat_ns       (csr_repeat_ns),
    .map_account_kill_p3 (map_account_kill_p3),
    .csr_scrub_en        (csr_scrub_en),
    .vdt_commit_p11      (vdt_commit_p11),
    .vdt_reason_p11      (vdt_reason_p11),
    .thr_fail_p10        (thr_fail_p10),
    .thr_reason_p10      (thr_reason_p10),
    .thr_dbe_p10         (thr_dbe_p10),
    .thr_stall           (thr_stall),
    .thr_init_done       (thr_init_done),
    .thr_ecc_valid       (thr_ecc_valid),
    .thr_ecc_double      (thr_ecc_double),
    .thr_ecc_table       (thr_ecc_table),
    .thr_ecc_addr        (thr_ecc_addr),
    .thr_ctl_done        (thr_ctl_done),
    .thr_ctl_status      (thr_ctl_status),
    .thr_scrub_lap       (thr_scrub_lap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int progress;

  mem_watchdog #(
    .STALL_CYCLES (50000),
    .MAX_CYCLES   (MAX_CYCLES)
  ) u_watchdog (
    .clk      (clk),
    .progress (progress)
  );

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [SUR_OP_W-1:0] kind;
    logic [3:0]          session;
    logic [15:0]         account;
    logic [15:0]         symbol;
    logic [7:0]          side;
    bit                  market;
    logic [31:0]         qty;
    logic [63:0]         price;
    bit                  account_kill;
    logic [7:0]          other;
    bit                  fixed_time;
    logic [63:0]         time_value;
    // table named by a slot clear
    logic [3:0]          table_id;
    // filled in on the way down the pipeline
    logic [63:0]         launch_time;
    int                  launch_cycle;
    logic [31:0]         refills;
    bit [1:0]            seen_global;
    bit [1:0]            seen_session;
    logic [7:0]          final_reason;
    bit                  commit;
  } op_t;

  op_t ops [$];
  int  pending [$];
  int  stage [0:LAST_STAGE+1];
  bit  stall_history [$];
  int  stall_lag;
  bit  hold;
  bit  in_reset;
  int  cycle;
  int  errors;
  int  launched;
  int  orders;
  int  stall_cycles;
  int  reason_count [256];
  int  final_count [256];
  bit  trace;

  // the throttle class of the top-level model, run beside the unit with exact write cycles
  sur_thr_cross_pkg::sur_thr_model class_model;
  bit           cross_on;
  bit           cross_done_before;
  int           cross_checks;
  int           cross_window;
  int  taken_by_rejected;
  int  cancels_under_kill;
  int  interval_writes;
  int  resets;
  int  wraps;
  int  singles_seen;
  int  doubles_seen;
  int  clears_done;
  int  clears_refused;
  int  clears_ignored;
  int  doubles_cleared;
  int  accepted_after_clear;
  int  scrub_laps;
  int  last_clear [ACCOUNTS];

  // refill counter jumps and pokes of session buckets, applied at the next falling edge
  logic [31:0] jump_by;
  bit          jump_set;
  logic [31:0] jump_value;
  bit          poke_session;
  logic [3:0]  poke_index;
  logic [63:0] poke_bucket;
  bit          age_model;
  int          walk_checked;
  int          walk_rewrites;
  int          saturated_tokens;
  int          wrap_tokens;
  bit          watch_poke;
  logic [31:0] poked_mark;
  bit          watch_wrap;
  int          wrap_account;
  int          wrap_session;
  int          walk_laps;
  int          walk_lap_start;
  int          walk_lap_longest;

  // ---------------------------------------------------------------------------
  // Registers as sur_csr drives them
  // ---------------------------------------------------------------------------

  bit          reg_global_kill;
  logic [15:0] reg_session_kill;
  logic [31:0] reg_interval;
  bit          reg_interval_write;
  logic [31:0] reg_sess_depth;
  logic [31:0] reg_acct_depth;
  logic [63:0] reg_repeat_ns;
  bit          account_kill [ACCOUNTS];

  // time of the cycle: 0 follows the clock, 1 wanders, 2 also jumps and steps back
  int          time_mode;
  logic [63:0] now;
  int          time_slot;

  // init done as sur_evt registers it, some cycles after the unit's own
  int          done_cycles;
  int          done_delay;

  // ---------------------------------------------------------------------------
  // Model, written from the throttle rules
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] deficit;
    logic [31:0] mark;
  } bucket_t;

  typedef struct {
    logic [15:0] symbol;
    logic [7:0]  side;
    logic [31:0] qty;
    logic [63:0] price;
    logic [63:0] time_value;
  } print_t;

  bucket_t     m_session [SUR_SESSIONS];
  bucket_t     m_account [ACCOUNTS];
  print_t      m_print [ACCOUNTS];
  logic [31:0] m_refills;
  logic [63:0] m_next;
  logic [63:0] m_time_before;
  bit          m_started;
  bit          m_done_before;
  int          m_refill_total;

  // buckets the model wrote full as 2^31 old, with what they held before
  bit          aged_session [SUR_SESSIONS];
  bit          aged_account [ACCOUNTS];
  bucket_t     aged_from_session [SUR_SESSIONS];
  bucket_t     aged_from_account [ACCOUNTS];

  // BUCKET words holding an injected error: 0 clean, 1 single, 2 double
  int          bad_word [ACCOUNTS];

  // expected and seen ECC reports, {double, table, address}
  int          ecc_expected [$];
  int          ecc_seen [$];

  function automatic bit is_order(logic [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_REPLACE;
  endfunction

  function automatic bit is_packet(logic [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_REPLACE || kind == SUR_OP_CANCEL;
  endfunction

  function automatic bit known(op_t op);
    return op.account < ACCOUNTS;
  endfunction

  // a mark 2^31 or more refills old reads as a full bucket
  function automatic logic [31:0] deficit_now(bucket_t b, logic [31:0] refills);
    logic [31:0] gained;
    gained = refills - b.mark;
    if (gained[31])
      return 32'd0;
    return b.deficit > gained ? b.deficit - gained : 32'd0;
  endfunction

  // A bucket stays full from the refill that makes its mark 2^31 old until
  // its next take, however long that is. The model writes it full a little
  // later, when every operation in flight sees it full as well, so that its
  // own 32-bit marks never wrap.
  localparam logic [31:0] MODEL_AGE = 32'h8000_0000 + 32'd64;

  function automatic void model_age();
    foreach (m_session[s])
      if (m_session[s].deficit != 0 && m_refills - m_session[s].mark >= MODEL_AGE) begin
        aged_session[s] = 1'b1;
        aged_from_session[s] = m_session[s];
        m_session[s] = '{deficit: 0, mark: m_refills};
      end
    foreach (m_account[a])
      if (m_account[a].deficit != 0 && m_refills - m_account[a].mark >= MODEL_AGE) begin
        aged_account[a] = 1'b1;
        aged_from_account[a] = m_account[a];
        m_account[a] = '{deficit: 0, mark: m_refills};
      end
  endfunction

  function automatic bit has_token(bucket_t b, logic [31:0] refills, logic [31:0] depth);
    return deficit_now(b, refills) < depth;
  endfunction

  function automatic bucket_t take(bucket_t b, logic [31:0] refills);
    bucket_t result;
    result.deficit = deficit_now(b, refills) + 1;
    result.mark    = refills;
    return result;
  endfunction

  function automatic bit repeats(op_t op);
    print_t p;
    p = m_print[op.account];
    if (reg_repeat_ns == 0)
      return 1'b0;
    return p.symbol == op.symbol && p.side == op.side && p.qty == op.qty && p.price == op.price
        && (op.launch_time - p.time_value) < reg_repeat_ns;
  endfunction

  // the unit's own reason with the given kill switches
  function automatic logic [7:0] own_reason(op_t op, bit global_kill, bit session_kill);
    if (!is_order(op.kind))
      return SUR_RSN_NONE;
    if (known(op) && bad_word[op.account] == 2)
      return SUR_RSN_ECC;
    if (global_kill)
      return SUR_RSN_KILL_GLOBAL;
    if (session_kill)
      return SUR_RSN_KILL_SESSION;
    if (op.account_kill)
      return SUR_RSN_KILL_ACCOUNT;
    if (reg_sess_depth != 0 && !has_token(m_session[op.session], op.refills, reg_sess_depth))
      return SUR_RSN_THROTTLE_SESS;
    if (!known(op))
      return SUR_RSN_NONE;
    if (reg_acct_depth != 0 && !has_token(m_account[op.account], op.refills, reg_acct_depth))
      return SUR_RSN_THROTTLE_ACCT;
    if (repeats(op))
      return SUR_RSN_REPEAT;
    return SUR_RSN_NONE;
  endfunction

  // Every reason the unit may give. The kill switches may be taken at any
  // stage up to the decision. Past the session bucket, an order of an
  // unknown account or symbol is rejected by another unit with a lower code,
  // so its own reason there is not checked.
  function automatic void allowed_reasons(op_t op, ref logic [7:0] allowed [$]);
    logic [7:0] reason;
    allowed.delete();
    for (int g = 0; g < 2; g++)
      for (int s = 0; s < 2; s++)
        if (op.seen_global[g] && op.seen_session[s]) begin
          reason = own_reason(op, g[0], s[0]);
          allowed.push_back(reason);
          if (is_order(op.kind) && reason != SUR_RSN_ECC && (reason == SUR_RSN_NONE || reason > SUR_RSN_THROTTLE_SESS)) begin
            if (!known(op)) begin
              allowed.push_back(SUR_RSN_NONE);
              allowed.push_back(SUR_RSN_THROTTLE_ACCT);
              allowed.push_back(SUR_RSN_REPEAT);
            end else if (op.symbol >= SYMBOLS && (reason == SUR_RSN_NONE || reason == SUR_RSN_REPEAT)) begin
              allowed.push_back(SUR_RSN_NONE);
              allowed.push_back(SUR_RSN_REPEAT);
            end
          end
        end
  endfunction

  function automatic bit is_bucket_clear(op_t op);
    return op.kind == SUR_OP_CTL_CLEAR && op.table_id == SUR_TID_BUCKET;
  endfunction

  // commit of the order at P11 by its final reason, or of a BUCKET clear,
  // which leaves the word as the init sweep does
  function automatic bit apply(op_t op);
    bit wrote;
    wrote = 1'b0;
    if (is_bucket_clear(op) && known(op)) begin
      if (bad_word[op.account] == 2)
        doubles_cleared++;
      m_account[op.account] = '{deficit: 0, mark: 0};
      m_print[op.account] = '{symbol: 0, side: 0, qty: 0, price: 0, time_value: 0};
      aged_account[op.account] = 1'b0;
      last_clear[op.account] = cycle;
      return 1'b1;
    end
    if (!is_order(op.kind))
      return 1'b0;
    if (reg_sess_depth != 0
        && (op.final_reason == SUR_RSN_NONE || op.final_reason > SUR_RSN_THROTTLE_SESS)) begin
      m_session[op.session] = take(m_session[op.session], op.refills);
      aged_session[op.session] = 1'b0;
      if (op.final_reason != SUR_RSN_NONE)
        taken_by_rejected++;
    end
    if (!known(op))
      return 1'b0;
    if (reg_acct_depth != 0
        && (op.final_reason == SUR_RSN_NONE || op.final_reason > SUR_RSN_THROTTLE_ACCT)) begin
      m_account[op.account] = take(m_account[op.account], op.refills);
      aged_account[op.account] = 1'b0;
      wrote = 1'b1;
    end
    if (op.final_reason == SUR_RSN_NONE) begin
      m_print[op.account].symbol     = op.symbol;
      m_print[op.account].side       = op.side;
      m_print[op.account].qty        = op.qty;
      m_print[op.account].price      = op.price;
      m_print[op.account].time_value = op.launch_time;
      wrote = 1'b1;
    end
    return wrote;
  endfunction

  // Refill counter at the clock edge that ends the cycle. time_value is the
  // time_ns of the cycle before, which is what the refill sees.
  function automatic void refill_edge(logic [63:0] time_value, logic [31:0] interval, bit written,
                                      bit done);
    bit due;
    if (done && !m_done_before) begin
      m_refills = 0;
      m_next = time_value + interval;
      m_started = 1'b1;
      m_done_before = done;
      return;
    end
    m_done_before = done;
    if (!m_started)
      return;
    // A write sets N in its own cycle from the same time value, and the refill
    // compares against that N, so the write cycle never refills.
    if (written) begin
      m_next = time_value + interval;
      return;
    end
    due = interval != 0 && !((time_value - m_next) >> 63);
    if (due) begin
      m_refills++;
      m_refill_total++;
      m_next = m_next + interval;
    end
  endfunction

  function automatic void model_reset();
    foreach (m_session[s]) begin
      m_session[s] = '{deficit: 0, mark: 0};
      aged_session[s] = 1'b0;
    end
    foreach (m_account[a]) begin
      m_account[a] = '{deficit: 0, mark: 0};
      aged_account[a] = 1'b0;
      m_print[a] = '{symbol: 0, side: 0, qty: 0, price: 0, time_value: 0};
      bad_word[a] = 0;
    end
    m_refills = 0;
    m_next = 0;
    m_time_before = 0;
    m_started = 1'b0;
    m_done_before = 1'b0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS)
      $fatal(1, "%0d errors, stopping", errors);
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline driver, playing sur_evt, sur_map, sur_csr and sur_vdt
  // ---------------------------------------------------------------------------

  function automatic logic [SUR_DESC_KEEP_W-1:0] descriptor_of(op_t op);
    logic [SUR_DESC_KEEP_W-1:0] desc;
    for (int w = 0; w < SUR_DESC_KEEP_W / 32; w++)
      desc[w*32 +: 32] = $urandom;
    if (!is_packet(op.kind))
      return desc;
    desc[SUR_D_MSG +: 8]      = op.kind == SUR_OP_CANCEL ? SUR_MSG_CANCEL
                              : op.kind == SUR_OP_REPLACE ? SUR_MSG_REPLACE : SUR_MSG_NEW;
    desc[SUR_D_SIDE +: 8]     = op.side;
    desc[SUR_D_ORD_TYPE +: 8] = op.market ? SUR_ORD_MARKET : SUR_ORD_LIMIT;
    desc[SUR_D_ACCOUNT +: 16] = op.account;
    desc[SUR_D_SYMBOL +: 16]  = op.symbol;
    desc[SUR_D_QTY +: 32]     = op.qty;
    desc[SUR_D_PRICE +: 64]   = op.price;
    return desc;
  endfunction

  task automatic drive_idle_launch();
    op_valid_p0   = 1'b0;
    op_kind_p0    = SUR_OP_NONE;
    op_session_p0 = $urandom;
    op_desc_p0    = {SUR_DESC_KEEP_W{1'bx}};
    op_time_p0    = {$urandom, $urandom};
  endtask

  task automatic drive_launch(int id);
    if (id < 0) begin
      drive_idle_launch();
      return;
    end
    ops[id].launch_time = ops[id].fixed_time ? ops[id].time_value : now;
    ops[id].launch_cycle = cycle;
    ops[id].refills     = m_refills;
    op_valid_p0   = 1'b1;
    op_kind_p0    = ops[id].kind;
    op_session_p0 = ops[id].session;
    op_desc_p0    = descriptor_of(ops[id]);
    op_time_p0    = ops[id].launch_time;
    // sur_csr holds these from the launch of a table command until it is done
    if (ops[id].kind >= SUR_OP_CTL_FIRST) begin
      ctl_table_p0 = ops[id].table_id;
      ctl_addr_p0  = ops[id].account;
    end
  endtask

  function automatic logic [63:0] time_step();
    time_slot++;
    case (time_mode)
      0: return time_slot % 8 == 0 ? 64'd4 : 64'd3;
      1: return $urandom_range(0, 12);
      default: begin
        if ($urandom_range(0, 199) == 0)
          return -64'($urandom_range(1, 200));
        if ($urandom_range(0, 99) == 0)
          return $urandom_range(100, 3000);
        return $urandom_range(2, 5);
      end
    endcase
  endfunction

  function automatic int report_of(bit double, logic [3:0] table_id, int address);
    return (int'(double) << 24) | (int'(table_id) << 16) | address;
  endfunction

  // the BUCKET read of an order, with the writes issued in earlier cycles
  function automatic void note_read(int id);
    if (id < 0 || !is_order(ops[id].kind) || !known(ops[id]))
      return;
    if (bad_word[ops[id].account] != 0)
      ecc_expected.push_back(report_of(bad_word[ops[id].account] == 2, SUR_TID_BUCKET,
                                       ops[id].account));
  endfunction

  function automatic void check_decision(int id);
    logic [7:0] allowed [$];
    logic [7:0] seen;
    logic [7:0] own;
    bit         match;
    if (id < 0 || !is_order(ops[id].kind)) begin
      if (thr_fail_p10 !== 1'b0 || thr_dbe_p10 !== 1'b0)
        fail($sformatf("fail %b dbe %b without an order at P10 (op %0d)", thr_fail_p10,
                       thr_dbe_p10, id));
      if (id >= 0 && ops[id].kind == SUR_OP_CANCEL
          && (reg_global_kill || reg_session_kill[ops[id].session] || ops[id].account_kill))
        cancels_under_kill++;
      if (id >= 0) begin
        ops[id].final_reason = ops[id].other;
        ops[id].commit = ops[id].kind == SUR_OP_CANCEL ? ops[id].other == SUR_RSN_NONE
                       : ops[id].kind == SUR_OP_BAD ? 1'b0 : ops[id].kind >= SUR_OP_CTL_FIRST || $urandom_range(0, 1);
      end
      return;
    end
    allowed_reasons(ops[id], allowed);
    seen = thr_fail_p10 === 1'b1 ? thr_reason_p10 : SUR_RSN_NONE;
    match = 1'b0;
    foreach (allowed[i])
      if (allowed[i] == seen)
        match = 1'b1;
    if (thr_fail_p10 === 1'b1 && thr_reason_p10 == SUR_RSN_NONE)
      match = 1'b0;
    if (thr_fail_p10 !== 1'b1 && thr_fail_p10 !== 1'b0)
      match = 1'b0;
    own = match ? seen : allowed[0];
    if (!match)
      fail($sformatf("op %0d kind %0d session %0d account %0d symbol %0d qty %0d: fail %b reason %02h, expected %p (refills %0d, session deficit %0d mark %0d, account deficit %0d mark %0d)",
                     id, ops[id].kind, ops[id].session, ops[id].account, ops[id].symbol,
                     ops[id].qty, thr_fail_p10, thr_reason_p10, allowed, ops[id].refills,
                     m_session[ops[id].session].deficit, m_session[ops[id].session].mark,
                     known(ops[id]) ? m_account[ops[id].account].deficit : 0,
                     known(ops[id]) ? m_account[ops[id].account].mark : 0));
    if (thr_dbe_p10 !== (own == SUR_RSN_ECC))
      fail($sformatf("op %0d account %0d: dbe %b, expected %b", id, ops[id].account, thr_dbe_p10,
                     own == SUR_RSN_ECC));
    reason_count[own]++;
    if (watch_poke && ops[id].session == poke_index && own != SUR_RSN_THROTTLE_SESS
        && ops[id].refills - poked_mark >= 32'h8000_0000 && ops[id].refills - poked_mark <= 32'h8000_000A)
      saturated_tokens++;
    if (watch_wrap && ops[id].session == wrap_session && ops[id].account == wrap_account && own == SUR_RSN_NONE)
      wrap_tokens++;
    if (known(ops[id]) && cycle - last_clear[ops[id].account] < 6 && own == SUR_RSN_NONE)
      accepted_after_clear++;
    ops[id].final_reason = own != SUR_RSN_NONE && (ops[id].other == SUR_RSN_NONE || own < ops[id].other)
                         ? own : ops[id].other;
    ops[id].commit = ops[id].final_reason == SUR_RSN_NONE;
    final_count[ops[id].final_reason]++;
    if (cross_on)
      cross_check(id, own);
  endfunction

  // An order that no reason below THROTTLE_SESS stops reaches the class, which must give the
  // unit's own reason and leave the same buckets.
  function automatic void cross_check(int id, logic [7:0] own);
    bit [511:0] desc;
    op_t        op;
    op = ops[id];
    if (!known(op) || op.symbol >= SYMBOLS || own == SUR_RSN_ECC || (own >= SUR_RSN_KILL_GLOBAL && own <= SUR_RSN_KILL_ACCOUNT)
        || (op.other != SUR_RSN_NONE && op.other < SUR_RSN_THROTTLE_SESS))
      return;
    desc = '0;
    desc[SUR_DESC_KEEP_W-1:0] = descriptor_of(op);
    class_model.check(op.session, op.account, desc, op.launch_cycle, op.launch_time, reg_sess_depth, reg_acct_depth,
                reg_repeat_ns, op.final_reason);
    cross_checks++;
    if (class_model.reason != own)
      fail($sformatf("op %0d: the top-level throttle class gives %02h, the unit %02h", id, class_model.reason, own));
    if (op.final_reason == SUR_RSN_NONE)
      class_model.accept(op.account, desc, op.launch_time);
  endfunction

  // result of a BUCKET clear at P11
  function automatic void check_clear(int id);
    bit expected;
    expected = id >= 0 && is_bucket_clear(ops[id]);
    if (thr_ctl_done !== expected) begin
      fail($sformatf("thr_ctl_done %b, expected %b (op %0d)", thr_ctl_done, expected, id));
      return;
    end
    if (id >= 0 && ops[id].kind == SUR_OP_CTL_CLEAR && !expected)
      clears_ignored++;
    if (!expected)
      return;
    if (thr_ctl_status !== {!known(ops[id]), 3'b000})
      fail($sformatf("op %0d clear of account %0d: status %b, expected %b", id, ops[id].account,
                     thr_ctl_status, {!known(ops[id]), 3'b000}));
    if (known(ops[id]))
      clears_done++;
    else
      clears_refused++;
  endfunction

  // one cycle, at the falling edge
  task automatic step();
    int          id;
    bit          wrote;
    logic [63:0] time_value;
    // The refill counter and the session buckets are registers, so a
    // write between the clock edges moves them as a jump of time would.
    if (jump_set) begin
      jump_by  = jump_value - m_refills;
      jump_set = 1'b0;
    end
    if (jump_by != 0 || poke_session) begin
      $assertkill(0, dut.u_thr_chk);
      if (jump_by != 0) begin
        dut.count_q = dut.count_q + jump_by;
        m_refills   = m_refills + jump_by;
      end
      if (poke_session) begin
        dut.session_q[poke_index] = poke_bucket;
        m_session[poke_index] = '{deficit: poke_bucket[31:0], mark: poke_bucket[63:32]};
      end
      jump_by = 0;
      poke_session = 1'b0;
      fork
        begin
          repeat (2)
            @(negedge clk);
          $asserton(0, dut.u_thr_chk);
        end
      join_none
    end
    if (age_model) begin
      model_age();
      if (evt_init_done && dut.count_q !== m_refills)
        fail($sformatf("refill counter %0h, model %0h", dut.count_q, m_refills));
    end

    for (int k = LAST_STAGE + 1; k > 0; k--)
      stage[k] = stage[k-1];
    stage[0] = -1;
    if (!stall_history[0] && !hold && evt_init_done && pending.size() > 0) begin
      id = pending.pop_front();
      stage[0] = id;
      if (id >= 0)
        launched++;
    end
    void'(stall_history.pop_front());
    stall_history.push_back(thr_stall === 1'b1);
    if (thr_stall === 1'b1)
      stall_cycles++;

    // time, registers and init done of this cycle
    time_value = now + time_step();
    if (time_mode != 2 && time_value < now)
      wraps++;
    now = time_value;
    time_ns = now;
    done_cycles = thr_init_done === 1'b1 ? done_cycles + 1 : 0;
    evt_init_done = done_cycles > done_delay;
    csr_global_kill     = reg_global_kill;
    csr_session_kill    = reg_session_kill;
    csr_thr_interval    = reg_interval;
    csr_thr_interval_we = reg_interval_write;
    reg_interval_write  = 1'b0;
    csr_thr_sess        = reg_sess_depth;
    csr_thr_acct        = reg_acct_depth;
    csr_repeat_ns       = reg_repeat_ns;

    if (cross_on) begin
      class_model.sample_cycle(cycle, now);
      // with +cross_window the class is told only a window around the write cycle, as at the top
      if (csr_thr_interval_we && cross_window > 0)
        class_model.interval_written(csr_thr_interval, cycle - $urandom_range(0, cross_window),
                                     cycle - $urandom_range(0, cross_window), cycle + $urandom_range(0, cross_window) - 2);
      else if (csr_thr_interval_we || (evt_init_done && !cross_done_before))
        class_model.interval_written(csr_thr_interval, cycle, cycle, cycle - 2);
      cross_done_before = evt_init_done;
    end

    drive_launch(stage[0]);
    for (int k = 0; k < SUR_P_DECIDE; k++)
      if (stage[k] >= 0) begin
        ops[stage[k]].seen_global[reg_global_kill] = 1'b1;
        ops[stage[k]].seen_session[reg_session_kill[ops[stage[k]].session]] = 1'b1;
      end

    id = stage[3];
    map_account_kill_p3 = id >= 0 ? ops[id].account_kill : 1'($urandom);

    id = stage[LAST_STAGE];
    if (id >= 0) begin
      vdt_commit_p11 = ops[id].commit;
      vdt_reason_p11 = ops[id].final_reason;
    end else begin
      vdt_commit_p11 = 1'b0;
      vdt_reason_p11 = $urandom;
    end

    note_read(stage[READ_STAGE]);
    if (id >= 0) begin
      wrote = apply(ops[id]);
      if (wrote)
        bad_word[ops[id].account] = 0;
    end

    #1;
    check_decision(stage[SUR_P_DECIDE]);
    check_clear(stage[LAST_STAGE]);
    if (thr_scrub_lap === 1'b1)
      scrub_laps++;
    if (thr_ecc_valid === 1'b1) begin
      ecc_seen.push_back(report_of(thr_ecc_double, thr_ecc_table, thr_ecc_addr));
      if (thr_ecc_double === 1'b1)
        doubles_seen++;
      else
        singles_seen++;
    end
    else if (thr_ecc_valid !== 1'b0)
      fail("thr_ecc_valid unknown");
    if (trace)
      $display("trace cycle %0d time %0d interval %0d we %b refills %0d next %0d launch %0d",
               cycle, now, csr_thr_interval, csr_thr_interval_we, m_refills, m_next, stage[0]);
    refill_edge(m_time_before, csr_thr_interval, csr_thr_interval_we, evt_init_done);
    m_time_before = now;
    cycle++;
    progress++;
  endtask

  function automatic bit pipeline_empty();
    for (int k = 0; k <= LAST_STAGE + 1; k++)
      if (stage[k] >= 0)
        return 1'b0;
    return pending.size() == 0;
  endfunction

  task automatic drain();
    while (!pipeline_empty())
      @(posedge clk);
    repeat (SUR_TBL_BUF + 8)
      @(posedge clk);
  endtask

  task automatic wait_room();
    while (pending.size() > 4)
      @(posedge clk);
  endtask

  task automatic wait_cycles(int count);
    repeat (count)
      @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef struct {
    int sessions;
    int accounts;
    int symbols;
    int cancel_pct;
    int replace_pct;
    int filler_pct;
    int lower_pct;
    int higher_pct;
    int unknown_pct;
    int account_kill_pct;
    int gap_max;
    int qty_values;
    int price_values;
  } mix_t;

  mix_t mix;

  function automatic void default_mix();
    mix.sessions = SUR_SESSIONS;
    mix.accounts = ACCOUNTS;
    mix.symbols = 4;
    mix.cancel_pct = 10;
    mix.replace_pct = 15;
    mix.filler_pct = 20;
    mix.lower_pct = 10;
    mix.higher_pct = 20;
    mix.unknown_pct = 2;
    mix.account_kill_pct = 0;
    mix.gap_max = 6;
    mix.qty_values = 4;
    mix.price_values = 4;
  endfunction

  // reasons of the other units: lower than the unit's, or higher
  function automatic logic [7:0] other_reason(op_t op);
    logic [7:0] lower [$] = '{8'h10, 8'h11, 8'h12, 8'h16, 8'h17, 8'h18, 8'h19, 8'h1A, 8'h1B, 8'h1C};
    int roll;
    if (!known(op))
      return $urandom_range(0, 3) == 0 ? SUR_RSN_ECC : SUR_RSN_ACCOUNT_UNKNOWN;
    if (op.symbol >= SYMBOLS && op.kind != SUR_OP_CANCEL)
      return $urandom_range(0, 3) == 0 ? SUR_RSN_ACCOUNT_LOCKED : SUR_RSN_SYMBOL_UNKNOWN;
    roll = $urandom_range(0, 99);
    if (roll < mix.lower_pct)
      return lower[$urandom_range(0, lower.size() - 1)];
    if (roll < mix.lower_pct + mix.higher_pct)
      return $urandom_range(SUR_RSN_REF_MISSING, SUR_RSN_WASH_RETRY);
    return SUR_RSN_NONE;
  endfunction

  function automatic op_t new_op(logic [SUR_OP_W-1:0] kind);
    op_t op;
    op.kind         = kind;
    op.session      = $urandom_range(0, mix.sessions - 1);
    op.account      = $urandom_range(0, mix.accounts - 1);
    op.symbol       = $urandom_range(0, mix.symbols - 1);
    op.side         = $urandom_range(SUR_SIDE_BUY, SUR_SIDE_SHORT);
    op.market       = $urandom_range(0, 4) == 0;
    op.qty          = 100 * $urandom_range(1, mix.qty_values);
    op.price        = op.market ? 64'd0 : 64'd1_000_000 * $urandom_range(1, mix.price_values);
    op.account_kill = 1'b0;
    op.fixed_time   = 1'b0;
    op.time_value   = 0;
    op.launch_time  = 'x;
    op.refills      = 'x;
    op.seen_global  = 2'b00;
    op.seen_session = 2'b00;
    op.final_reason = 'x;
    op.commit       = 1'b0;
    op.table_id     = SUR_TID_BUCKET;
    if ($urandom_range(0, 99) < mix.unknown_pct)
      op.account = $urandom_range(ACCOUNTS, 16'hFFFF);
    if ($urandom_range(0, 99) < mix.unknown_pct)
      op.symbol = $urandom_range(SYMBOLS, 16'hFFFF);
    if (known(op))
      op.account_kill = account_kill[op.account];
    op.other = other_reason(op);
    return op;
  endfunction

  function automatic op_t filler_op();
    logic [SUR_OP_W-1:0] kinds [$] = '{SUR_OP_BAD, SUR_OP_EV_ACK, SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK,
                                      SUR_OP_EV_REPL_CLOSE, SUR_OP_EV_REPL_SET, SUR_OP_EV_REF_PRICE,
                                      SUR_OP_CTL_LOCK_CLEAR, SUR_OP_CTL_EXP_READ, SUR_OP_CTL_ORDER_READ};
    op_t op;
    op = new_op(kinds[$urandom_range(0, kinds.size() - 1)]);
    op.other = $urandom_range(0, 8'h32);
    return op;
  endfunction

  task automatic push_op(op_t op);
    ops.push_back(op);
    pending.push_back(ops.size() - 1);
    if (is_order(op.kind))
      orders++;
  endtask

  task automatic push_idle();
    pending.push_back(-1);
  endtask

  // Orders are at least two cycles apart. The cycle after one carries
  // nothing or an operation that is not a packet.
  task automatic push_gap();
    int gap;
    gap = $urandom_range(1, mix.gap_max);
    for (int g = 0; g < gap; g++)
      if ($urandom_range(0, 99) < mix.filler_pct)
        push_op(filler_op());
      else
        push_idle();
  endtask

  function automatic logic [SUR_OP_W-1:0] random_kind();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < mix.cancel_pct)
      return SUR_OP_CANCEL;
    if (roll < mix.cancel_pct + mix.replace_pct)
      return SUR_OP_REPLACE;
    return SUR_OP_NEW;
  endfunction

  task automatic push_order(op_t op);
    wait_room();
    push_op(op);
    push_gap();
  endtask

  task automatic run_orders(int count);
    for (int i = 0; i < count; i++)
      push_order(new_op(random_kind()));
  endtask

  task automatic write_interval(logic [31:0] value);
    @(negedge clk);
    reg_interval = value;
    reg_interval_write = 1'b1;
    interval_writes++;
  endtask

  // depths and REPEAT_NS change only with no order in flight
  task automatic set_quiet(logic [31:0] sess_depth, logic [31:0] acct_depth, logic [63:0] repeat_ns);
    drain();
    reg_sess_depth = sess_depth;
    reg_acct_depth = acct_depth;
    reg_repeat_ns = repeat_ns;
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // session buckets alone, exhausted and refilled
  task automatic run_session(int count);
    mix.accounts = 8;
    mix.sessions = 4;
    write_interval(60);
    set_quiet(3, 0, 0);
    for (int round = 0; round < 4; round++) begin
      run_orders(count / 8);
      // a burst on one session empties its bucket
      for (int i = 0; i < 8; i++) begin
        op_t op;
        op = new_op(SUR_OP_NEW);
        op.session = round;
        push_order(op);
      end
      run_orders(count / 8);
      set_quiet(round + 1, 0, 0);
    end
  endtask

  // account buckets alone, exhausted and refilled
  task automatic run_account(int count);
    mix.accounts = 6;
    write_interval(45);
    set_quiet(0, 2, 0);
    for (int round = 0; round < 4; round++) begin
      run_orders(count / 8);
      for (int i = 0; i < 8; i++) begin
        op_t op;
        op = new_op(SUR_OP_NEW);
        op.account = round;
        op.account_kill = account_kill[round];
        op.other = other_reason(op);
        push_order(op);
      end
      run_orders(count / 8);
      set_quiet(0, round + 1, 0);
    end
  endtask

  // both buckets, with many lower and higher reasons from the other units
  task automatic run_final_reason(int count);
    mix.accounts = 5;
    mix.sessions = 3;
    mix.lower_pct = 30;
    mix.higher_pct = 40;
    write_interval(40);
    set_quiet(3, 2, 0);
    run_orders(count);
  endtask

  // cancels in every state of the buckets and switches
  task automatic run_cancels(int count);
    mix.accounts = 4;
    mix.sessions = 2;
    mix.cancel_pct = 50;
    mix.account_kill_pct = 20;
    write_interval(200);
    set_quiet(1, 1, 1000);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(0, 19) == 0)
        reg_global_kill = !reg_global_kill;
      if ($urandom_range(0, 19) == 0)
        reg_session_kill[$urandom_range(0, 1)] ^= 1'b1;
      if ($urandom_range(0, 19) == 0)
        account_kill[$urandom_range(0, 3)] ^= 1'b1;
      push_order(new_op(random_kind()));
    end
  endtask

  // repeated orders around the window, with launch times that hit its edge
  task automatic run_repeat(int count);
    op_t op;
    op_t first;
    logic [63:0] window;
    mix.accounts = 4;
    mix.symbols = 2;
    mix.qty_values = 2;
    mix.price_values = 2;
    mix.lower_pct = 5;
    mix.higher_pct = 10;
    set_quiet(0, 0, 80);
    run_orders(count / 4);
    set_quiet(0, 0, 64'd1 << 40);
    run_orders(count / 4);
    set_quiet(0, 0, 30);
    run_orders(count / 4);
    // the edge of the window: t + REPEAT_NS - 1 repeats, t + REPEAT_NS does not
    for (int round = 0; round < 20; round++) begin
      window = $urandom_range(1, 5000);
      if (round == 0)
        window = 1;
      set_quiet(0, 0, window);
      first = new_op(SUR_OP_NEW);
      first.account = $urandom_range(0, mix.accounts - 1);
      first.symbol = $urandom_range(0, mix.symbols - 1);
      first.qty = 100 * (10 + round);
      first.other = SUR_RSN_NONE;
      first.account_kill = 1'b0;
      push_order(first);
      drain();
      if (m_print[first.account].qty != first.qty) begin
        fail($sformatf("round %0d: first order not accepted by the model", round));
        continue;
      end
      for (int k = 0; k < 6; k++) begin
        op = first;
        op.kind = k % 2 ? SUR_OP_REPLACE : SUR_OP_NEW;
        op.session = $urandom_range(0, SUR_SESSIONS - 1);
        op.fixed_time = 1'b1;
        op.other = SUR_RSN_NONE;
        case (k)
          0: op.time_value = m_print[first.account].time_value;
          1: op.time_value = m_print[first.account].time_value + window - 1;
          2: op.time_value = m_print[first.account].time_value - 1;
          3: op.time_value = m_print[first.account].time_value + window;
          4: op.time_value = m_print[first.account].time_value + 1;
          default: begin
            op.qty = op.qty + 100;
            op.time_value = m_print[first.account].time_value + 1;
          end
        endcase
        push_order(op);
      end
    end
    // The fingerprint keeps the side code, so a short sale repeats only a
    // short sale: of the sides 3, 2, 3, 3, 2, 2 a nanosecond apart, the
    // fourth and the sixth repeat.
    set_quiet(0, 0, 64'd1 << 20);
    for (int round = 0; round < 4; round++) begin
      int repeats_before;
      logic [7:0] sides [6] = '{SUR_SIDE_SHORT, SUR_SIDE_SELL, SUR_SIDE_SHORT, SUR_SIDE_SHORT, SUR_SIDE_SELL,
                                SUR_SIDE_SELL};
      first = new_op(SUR_OP_NEW);
      first.account = round;
      first.qty = 100 * (40 + round);
      first.other = SUR_RSN_NONE;
      first.account_kill = 1'b0;
      first.fixed_time = 1'b1;
      first.time_value = 64'd1_000_000 * (round + 1);
      drain();
      repeats_before = final_count[SUR_RSN_REPEAT];
      foreach (sides[k]) begin
        op = first;
        op.kind = k % 2 ? SUR_OP_REPLACE : SUR_OP_NEW;
        op.side = sides[k];
        op.time_value = first.time_value + k;
        push_order(op);
      end
      drain();
      if (final_count[SUR_RSN_REPEAT] - repeats_before != 2)
        fail($sformatf("side codes, round %0d: %0d repeats, expected 2", round,
                       final_count[SUR_RSN_REPEAT] - repeats_before));
      if (m_print[first.account].side != SUR_SIDE_SELL)
        fail($sformatf("side codes, round %0d: fingerprint side %0d in the model", round,
                       m_print[first.account].side));
      check_buckets('{first.account});
    end

    set_quiet(0, 0, 0);
    run_orders(count / 8);
  endtask

  // the three kill switches set and cleared under traffic
  task automatic run_kill(int count);
    mix.accounts = 8;
    mix.sessions = 4;
    write_interval(80);
    set_quiet(4, 3, 500);
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(0, 29))
        0: reg_global_kill = !reg_global_kill;
        1, 2: reg_session_kill[$urandom_range(0, 3)] ^= 1'b1;
        3, 4: account_kill[$urandom_range(0, 7)] ^= 1'b1;
        default: ;
      endcase
      push_order(new_op(random_kind()));
    end
    reg_global_kill = 1'b0;
    reg_session_kill = '0;
    foreach (account_kill[a])
      account_kill[a] = 1'b0;
    run_orders(count / 8);
  endtask

  // THR_INTERVAL written under traffic, stopped with 0, and time jumps
  task automatic run_interval(int count);
    mix.accounts = 6;
    mix.sessions = 3;
    time_mode = 2;
    set_quiet(2, 2, 0);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(0, 24) == 0)
        case ($urandom_range(0, 4))
          0: write_interval(0);
          1: write_interval(reg_interval);
          2: write_interval($urandom_range(1, 8));
          default: write_interval($urandom_range(10, 300));
        endcase
      push_order(new_op(random_kind()));
    end
  endtask

  // depth 0 turns a bucket off, and a depth below the deficit
  task automatic run_depth(int count);
    mix.accounts = 4;
    mix.sessions = 2;
    write_interval(150);
    for (int round = 0; round < 12; round++) begin
      case (round % 4)
        0: set_quiet(0, 0, 0);
        1: set_quiet($urandom_range(1, 4), 0, 0);
        2: set_quiet(0, $urandom_range(1, 4), 0);
        default: set_quiet($urandom_range(1, 6), $urandom_range(1, 6), 0);
      endcase
      run_orders(count / 12);
    end
  endtask

  // every order on one account and session, two cycles apart
  task automatic run_one_account(int count);
    op_t op;
    mix.accounts = 1;
    mix.sessions = 1;
    mix.symbols = 1;
    mix.qty_values = 2;
    mix.price_values = 1;
    mix.filler_pct = 0;
    mix.unknown_pct = 0;
    mix.cancel_pct = 5;
    write_interval(7);
    set_quiet(3, 2, 20);
    for (int i = 0; i < count; i++) begin
      if (i % 500 == 250)
        set_quiet($urandom_range(1, 4), $urandom_range(1, 4), $urandom_range(0, 60));
      wait_room();
      op = new_op(random_kind());
      push_op(op);
      if ($urandom_range(0, 9) == 0)
        push_gap();
      else
        push_idle();
    end
  endtask

  `include "ecc_lane_pick.svh"

  task automatic inject_bucket(int account, bit double);
    int bit_a;
    int bit_b;
    pick_bits(SUR_BK_W, bit_a, bit_b);
    if (!double)
      bit_b = -1;
    `THR_BUCKET_TABLE.inject(account, bit_a, bit_b);
    bad_word[account] = double ? 2 : 1;
  endtask

  // single and double errors in BUCKET words, then orders that use them
  task automatic run_ecc(int rounds);
    op_t op;
    int account;
    mix.accounts = ACCOUNTS;
    write_interval(90);
    set_quiet(4, 2, 200);
    run_orders(100);
    for (int r = 0; r < rounds; r++) begin
      drain();
      hold = 1'b1;
      // a second flip in a word that already holds one could make a double
      // that the model does not know of, so only clean words are hit
      do
        account = $urandom_range(0, ACCOUNTS - 1);
      while (bad_word[account] != 0);
      inject_bucket(account, r % 3 == 2);
      @(posedge clk);
      hold = 1'b0;
      for (int i = 0; i < 10; i++) begin
        op = new_op(random_kind());
        if ($urandom_range(0, 3) != 0) begin
          op.account = account;
          op.account_kill = account_kill[account];
          op.other = other_reason(op);
        end
        push_order(op);
      end
    end
  endtask

  // a slot command that clears the BUCKET word of an account, or names another
  // table and is not ours
  function automatic op_t clear_op(int account);
    op_t op;
    op = new_op(SUR_OP_CTL_CLEAR);
    op.account = account;
    op.other = SUR_RSN_NONE;
    case ($urandom_range(0, 9))
      0: op.account = $urandom_range(ACCOUNTS, 16'hFFFF);
      1: op.table_id = $urandom_range(0, 1) ? SUR_TID_INDEX : SUR_TID_EXECID;
      default: ;
    endcase
    return op;
  endfunction

  // BUCKET clears on accounts with empty buckets and live fingerprints, with
  // an order on the account zero to three cycles behind the clear, and
  // clears of words that hold a double-bit error
  task automatic run_clear(int count);
    op_t op;
    int account;
    mix.accounts = 4;
    mix.sessions = 2;
    mix.symbols = 1;
    mix.qty_values = 1;
    mix.price_values = 1;
    mix.unknown_pct = 0;
    write_interval(400);
    set_quiet(0, 2, 100000);
    for (int i = 0; i < count; i++) begin
      if (i % 50 == 25) begin
        drain();
        hold = 1'b1;
        do
          account = $urandom_range(0, mix.accounts - 1);
        while (bad_word[account] != 0);
        inject_bucket(account, 1'b1);
        @(posedge clk);
        hold = 1'b0;
        wait_room();
        push_op(clear_op(account));
        repeat ($urandom_range(0, 3))
          push_idle();
        op = new_op(SUR_OP_NEW);
        op.account = account;
        op.account_kill = account_kill[account];
        op.other = other_reason(op);
        push_order(op);
        continue;
      end
      op = new_op(random_kind());
      // an order, the clear right behind it and an order right behind that,
      // all on one account
      if ($urandom_range(0, 5) == 0) begin
        wait_room();
        push_op(op);
        push_op(clear_op(op.account));
        op = new_op(random_kind());
        op.account = ops[ops.size() - 1].account;
        op.account_kill = known(op) ? account_kill[op.account] : 1'b0;
        op.other = other_reason(op);
        push_order(op);
        continue;
      end
      if ($urandom_range(0, 2) == 0) begin
        wait_room();
        push_op(clear_op(op.account));
        repeat ($urandom_range(0, 3))
          push_idle();
      end
      push_order(op);
    end
  endtask

  // Scrub of words no order uses, with traffic on other accounts: a single is
  // reported once and written back, a double on every pass and never written
  // back. Orders on those words then see the result.
  task automatic run_scrub(int count);
    op_t op;
    int picked [$];
    int account;
    int laps;
    int limit;
    mix.accounts = 8;
    write_interval(90);
    set_quiet(4, 2, 200);
    run_orders(50);
    drain();
    hold = 1'b1;
    for (int k = 0; k < 8; k++) begin
      do
        account = $urandom_range(8, ACCOUNTS - 1);
      while (account inside {picked});
      picked.push_back(account);
      inject_bucket(account, k % 2 == 1);
    end
    @(posedge clk);
    hold = 1'b0;
    @(negedge clk);
    scrub_laps = 0;
    csr_scrub_en = 1'b1;
    limit = cycle + 200 * ACCOUNTS;
    while (scrub_laps < 2 && cycle < limit) begin
      wait_room();
      push_order(new_op(random_kind()));
    end
    while (scrub_laps < 2 && cycle < limit)
      @(negedge clk);
    // The order loop can end at a rising edge, and a blocking write there
    // races the table's walk, so the enable drops a falling edge later.
    @(negedge clk);
    csr_scrub_en = 1'b0;
    if (scrub_laps != 2)
      fail($sformatf("%0d scrub passes seen, expected 2", scrub_laps));
    laps = scrub_laps;
    drain();
    foreach (picked[k]) begin
      account = picked[k];
      if (bad_word[account] == 1) begin
        ecc_expected.push_back(report_of(1'b0, SUR_TID_BUCKET, account));
        bad_word[account] = 0;
      end else begin
        repeat (laps)
          ecc_expected.push_back(report_of(1'b1, SUR_TID_BUCKET, account));
      end
    end
    mix.accounts = ACCOUNTS;
    foreach (picked[k]) begin
      op = new_op(SUR_OP_NEW);
      op.account = picked[k];
      op.account_kill = account_kill[op.account];
      op.other = other_reason(op);
      push_order(op);
    end
    run_orders(count);
  endtask

  // reset with orders in flight, then traffic again
  task automatic run_reset(int count);
    mix.accounts = 6;
    mix.sessions = 4;
    for (int round = 0; round < 5; round++) begin
      write_interval($urandom_range(20, 120));
      set_quiet($urandom_range(1, 3), $urandom_range(1, 3), $urandom_range(0, 400));
      run_orders(count / 5);
      wait_cycles($urandom_range(0, 12));
      apply_reset();
    end
    write_interval(50);
    set_quiet(2, 2, 100);
    run_orders(count / 5);
  endtask

  // time and the window across the wrap of time_ns
  task automatic run_wrap(int count);
    mix.accounts = 4;
    mix.sessions = 2;
    mix.symbols = 1;
    mix.qty_values = 2;
    mix.price_values = 1;
    drain();
    now = 64'hFFFF_FFFF_FFFF_FFFF - 64'd2000;
    write_interval(25);
    set_quiet(2, 2, 300);
    run_orders(count);
  endtask

  // set the refill counter at the next falling edge
  task automatic set_refills(logic [31:0] value);
    jump_value = value;
    jump_set = 1'b1;
    wait (!jump_set && jump_by == 0);
    @(negedge clk);
  endtask

  function automatic logic [SUR_BK_W-SUR_BK_SYMBOL-1:0] print_word(print_t p);
    return {p.time_value, p.price, p.qty, p.side[SUR_BK_SIDE_W-1:0], p.symbol[SUR_SYM_W-1:0]};
  endfunction

  // A bucket the model has not aged holds what the model holds. An aged one
  // holds what it held before until its mark is 3 x 2^30 old, and once the
  // walk has passed since then it is full.
  function automatic void check_bucket(string name, logic [63:0] seen, bucket_t model, bit aged,
                                       bucket_t earlier, bit walked);
    walk_checked++;
    if (!aged) begin
      if (seen !== {model.mark, model.deficit})
        fail($sformatf("%s: bucket deficit %0d mark %0h, expected deficit %0d mark %0h", name, seen[31:0],
                       seen[63:32], model.deficit, model.mark));
      return;
    end
    if (m_refills - earlier.mark >= 32'hC000_0000 && walked) begin
      if (seen[31:0] !== 32'd0)
        fail($sformatf("%s: old bucket deficit %0d mark %0h not rewritten (refills %0h)", name, seen[31:0],
                       seen[63:32], m_refills));
      else
        walk_rewrites++;
    end else if (m_refills - earlier.mark < 32'hC000_0000 && seen !== {earlier.mark, earlier.deficit})
      fail($sformatf("%s: bucket deficit %0d mark %0h rewritten before its mark was 3 x 2^30 old", name,
                     seen[31:0], seen[63:32]));
  endfunction

  task automatic check_buckets(int accounts [$]);
    logic [SUR_BK_W-1:0] data;
    bit single;
    bit double;
    foreach (accounts[k]) begin
      int a;
      a = accounts[k];
      `THR_BUCKET_TABLE.peek(a, data, single, double);
      if (bad_word[a] == 2) begin
        if (!double)
          fail($sformatf("account %0d: the double-bit error is gone", a));
        continue;
      end
      if (single !== (bad_word[a] == 1) || double)
        fail($sformatf("account %0d: single %b double %b, expected an error %0d", a, single, double, bad_word[a]));
      check_bucket($sformatf("account %0d", a), data[63:0], m_account[a], aged_account[a], aged_from_account[a],
                   1'b1);
      if (data[SUR_BK_W-1:SUR_BK_SYMBOL] !== print_word(m_print[a]))
        fail($sformatf("account %0d: fingerprint changed", a));
    end
    foreach (m_session[s])
      check_bucket($sformatf("session %0d", s), dut.session_q[s], m_session[s], aged_session[s],
                   aged_from_session[s], 1'b1);
  endtask

  // Marks pushed past 3 x 2^30 and round to the wrap by setting the refill
  // counter, once under the scrub walk and once under the second walk with
  // ECC errors in old words. Buckets that take tokens after the first jump
  // must be left alone. Then a session bucket with a deficit above 2^31 shows
  // the read turning full at exactly 2^31.
  task automatic run_old_marks(int count);
    op_t op;
    int used [$];
    int target;
    int single_account;
    int double_account;
    logic [31:0] mark;
    mix.sessions = 4;
    mix.symbols = 2;
    mix.qty_values = 2;
    mix.price_values = 2;
    mix.unknown_pct = 0;
    mix.lower_pct = 5;
    mix.higher_pct = 10;
    age_model = 1'b1;
    target = ACCOUNTS - 1;
    for (int a = 0; a < 12; a++)
      used.push_back(a);
    used.push_back(target);
    for (int round = 0; round < 2; round++) begin
      // traffic on accounts 0 to 7 leaves deficits and fingerprints
      write_interval(9);
      set_quiet(3, 2, 0);
      @(negedge clk);
      csr_scrub_en = round == 0;
      mix.accounts = 8;
      run_orders(count / 4);
      // With no refill for a while, two orders on the last account and session 3 empty
      // its bucket and leave every mark they write at one value of R.
      write_interval(2000);
      drain();
      for (int k = 0; k < 3; k++) begin
        op = new_op(SUR_OP_NEW);
        op.account = target;
        op.session = 3;
        op.other = SUR_RSN_NONE;
        push_order(op);
      end
      drain();
      mark = m_account[target].mark;
      if (m_account[target].deficit != 2 || m_session[3].deficit != 3 || m_session[3].mark != mark)
        fail($sformatf("round %0d: target buckets not empty (account %0d, session %0d)", round,
                       m_account[target].deficit, m_session[3].deficit));
      single_account = -1;
      double_account = -1;
      if (round == 1) begin
        hold = 1'b1;
        foreach (used[k])
          if (used[k] < 8 && m_account[used[k]].deficit != 0 && bad_word[used[k]] == 0) begin
            if (single_account < 0)
              single_account = used[k];
            else if (double_account < 0)
              double_account = used[k];
          end
        if (single_account >= 0)
          inject_bucket(single_account, 1'b0);
        if (double_account >= 0)
          inject_bucket(double_account, 1'b1);
        @(posedge clk);
        hold = 1'b0;
      end

      // every mark 3 x 2^30 or more refills old
      set_refills(m_refills + 32'hC000_0000 + $urandom_range(0, 1000));
      // fresh tokens on accounts 8 to 11 while the walk goes round
      for (int k = 0; k < 12; k++) begin
        op = new_op(SUR_OP_NEW);
        op.account = 8 + k % 4;
        op.session = k % 3;
        op.other = SUR_RSN_NONE;
        push_order(op);
      end
      wait_cycles(4 * ACCOUNTS);
      drain();
      check_buckets(used);

      // the target's mark comes round to 0 refills old
      set_refills(mark);
      watch_wrap = 1'b1;
      wrap_account = target;
      wrap_session = 3;
      for (int k = 0; k < 3; k++) begin
        op = new_op(SUR_OP_NEW);
        op.account = target;
        op.session = 3;
        op.other = SUR_RSN_NONE;
        push_order(op);
      end
      drain();
      watch_wrap = 1'b0;
      write_interval(9);
      mix.accounts = 12;
      run_orders(count / 4);
      drain();
    end

    // a session deficit above 2^31 with its mark just short of 2^31 refills old
    set_quiet(40, 0, 0);
    poked_mark = m_refills - 32'h7FFF_FFF8;
    poke_index = 0;
    poke_bucket = {poked_mark, 32'h8000_0032};
    poke_session = 1'b1;
    wait (!poke_session);
    watch_poke = 1'b1;
    for (int k = 0; k < 40; k++) begin
      op = new_op(SUR_OP_NEW);
      op.session = 0;
      op.account = $urandom_range(0, 7);
      op.other = SUR_RSN_NONE;
      push_order(op);
    end
    drain();
    watch_poke = 1'b0;
  endtask

  task automatic run_random(int count);
    write_interval($urandom_range(20, 100));
    set_quiet($urandom_range(1, 5), $urandom_range(1, 4), $urandom_range(50, 800));
    mix.accounts = 12;
    mix.sessions = 6;
    mix.qty_values = 2;
    mix.price_values = 2;
    time_mode = 1;
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(0, 99))
        0: reg_global_kill = $urandom_range(0, 3) == 0;
        1: reg_session_kill[$urandom_range(0, 5)] = $urandom_range(0, 2) == 0;
        2: account_kill[$urandom_range(0, 11)] = $urandom_range(0, 2) == 0;
        3: write_interval($urandom_range(0, 4) == 0 ? 0 : $urandom_range(5, 150));
        4: if (i % 7 == 0)
             set_quiet($urandom_range(0, 5), $urandom_range(0, 4), $urandom_range(0, 800));
        default: ;
      endcase
      push_order(new_op(random_kind()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and the final checks
  // ---------------------------------------------------------------------------

  task automatic apply_reset();
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    resets++;
    pending.delete();
    foreach (stage[k])
      stage[k] = -1;
    stall_history.delete();
    for (int k = 0; k <= stall_lag; k++)
      stall_history.push_back(1'b0);
    model_reset();
    class_model.reset();
    cross_done_before = 1'b0;
    ecc_expected.delete();
    ecc_seen.delete();
    done_cycles = 0;
    evt_init_done = 1'b0;
    drive_idle_launch();
    vdt_commit_p11 = 1'b0;
    reg_interval_write = 1'b0;
    csr_thr_interval_we = 1'b0;
    repeat ($urandom_range(1, 4))
      @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    while (evt_init_done !== 1'b1)
      @(posedge clk);
  endtask

  // a scenario that did not reach what it is for fails
  function automatic void require(bit condition, string what);
    if (!condition)
      fail($sformatf("scenario did not reach: %s", what));
  endfunction

  function automatic void check_reach(string scenario);
    require(final_count[SUR_RSN_NONE] > 0, "accepted orders");
    case (scenario)
      "session": require(final_count[SUR_RSN_THROTTLE_SESS] > 0 && m_refill_total > 0,
                         "empty session buckets and refills");
      "account": require(final_count[SUR_RSN_THROTTLE_ACCT] > 0 && m_refill_total > 0,
                         "empty account buckets and refills");
      "final_reason": require(taken_by_rejected > 0 && final_count[SUR_RSN_THROTTLE_SESS] > 0
                              && final_count[SUR_RSN_THROTTLE_ACCT] > 0,
                              "tokens taken by rejected orders, both buckets empty");
      "cancels": require(cancels_under_kill > 0, "cancels under a kill switch");
      "repeat": require(final_count[SUR_RSN_REPEAT] > 0, "repeated orders");
      "kill": require(reason_count[SUR_RSN_KILL_GLOBAL] > 0 && reason_count[SUR_RSN_KILL_SESSION] > 0
                      && reason_count[SUR_RSN_KILL_ACCOUNT] > 0, "all three kill switches");
      "interval": require(interval_writes > 10 && m_refill_total > 0
                          && final_count[SUR_RSN_THROTTLE_SESS] > 0, "interval writes under traffic");
      "depth": require(final_count[SUR_RSN_THROTTLE_SESS] > 0 && final_count[SUR_RSN_THROTTLE_ACCT] > 0,
                       "both buckets empty");
      "one_account": require(final_count[SUR_RSN_THROTTLE_SESS] > 0
                             && final_count[SUR_RSN_THROTTLE_ACCT] > 0
                             && final_count[SUR_RSN_REPEAT] > 0, "throttles and repeats on one account");
      "ecc": require(reason_count[SUR_RSN_ECC] > 0 && singles_seen > 0 && doubles_seen > 0,
                     "single and double errors");
      "clear": require(clears_done > 20 && clears_refused > 0 && clears_ignored > 0 && doubles_cleared > 0
                       && accepted_after_clear > 0 && final_count[SUR_RSN_THROTTLE_ACCT] > 0
                       && final_count[SUR_RSN_REPEAT] > 0,
                       "clears of empty buckets and fingerprints, of bad words, refused and ignored clears");
      "scrub": require(singles_seen > 0 && doubles_seen > 0 && reason_count[SUR_RSN_ECC] > 0,
                       "scrub reports and orders on the scrubbed words");
      "reset": require(resets > 0 && final_count[SUR_RSN_THROTTLE_SESS] > 0, "resets under traffic");
      "old_marks": require(walk_rewrites > 4 && wrap_tokens >= 2 && saturated_tokens > 0
                           && final_count[SUR_RSN_THROTTLE_SESS] > 0,
                           "old buckets rewritten, tokens across the wrap and at 2^31");
      "wrap": require(wraps > 0 && m_refill_total > 0 && final_count[SUR_RSN_REPEAT] > 0,
                      "time wrap with refills and repeats");
      "random": require(final_count[SUR_RSN_THROTTLE_SESS] > 0 && final_count[SUR_RSN_THROTTLE_ACCT] > 0
                        && final_count[SUR_RSN_REPEAT] > 0 && reason_count[SUR_RSN_KILL_GLOBAL] > 0,
                        "every reason of the unit");
      default: ;
    endcase
  endfunction

  task automatic check_reports();
    ecc_expected.sort();
    ecc_seen.sort();
    if (ecc_expected.size() != ecc_seen.size())
      fail($sformatf("%0d ECC reports, expected %0d", ecc_seen.size(), ecc_expected.size()));
    else
      foreach (ecc_expected[i])
        if (ecc_expected[i] != ecc_seen[i])
          fail($sformatf("ECC report %07h, expected %07h", ecc_seen[i], ecc_expected[i]));
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !in_reset)
        step();
    end
  end

  // laps of the second walk of BUCKET, for the walk time the specification gives
  always @(posedge clk)
    if (rst_n && `THR_BUCKET_TABLE.scrub_take && !`THR_BUCKET_TABLE.scrub_mode_q
        && `THR_BUCKET_TABLE.scrub_addr == ACCOUNTS - 1) begin
      if (walk_laps > 0 && cycle - walk_lap_start > walk_lap_longest)
        walk_lap_longest = cycle - walk_lap_start;
      walk_laps++;
      walk_lap_start = cycle;
    end

  initial begin
    string scenario;
    int count;
    errors = 0;
    cycle = 0;
    launched = 0;
    orders = 0;
    stall_cycles = 0;
    progress = 0;
    hold = 1'b0;
    in_reset = 1'b0;
    time_mode = 0;
    time_slot = 0;
    now = {$urandom, $urandom} >> 2;
    done_cycles = 0;
    done_delay = $urandom_range(1, 6);
    if (!$value$plusargs("stall_lag=%d", stall_lag))
      stall_lag = SUR_TBL_LATE - SUR_P_COMMIT;
    for (int k = 0; k <= stall_lag; k++)
      stall_history.push_back(1'b0);
    foreach (stage[k])
      stage[k] = -1;
    foreach (reason_count[r]) begin
      reason_count[r] = 0;
      final_count[r] = 0;
    end
    foreach (account_kill[a])
      account_kill[a] = 1'b0;
    model_reset();
    class_model = new();
    cross_done_before = 1'b0;
    cross_checks = 0;
    m_refill_total = 0;
    taken_by_rejected = 0;
    cancels_under_kill = 0;
    interval_writes = 0;
    resets = 0;
    wraps = 0;
    singles_seen = 0;
    doubles_seen = 0;
    clears_done = 0;
    clears_refused = 0;
    clears_ignored = 0;
    doubles_cleared = 0;
    accepted_after_clear = 0;
    scrub_laps = 0;
    jump_by = 0;
    jump_set = 1'b0;
    poke_session = 1'b0;
    age_model = 1'b0;
    walk_checked = 0;
    walk_rewrites = 0;
    saturated_tokens = 0;
    wrap_tokens = 0;
    watch_poke = 1'b0;
    watch_wrap = 1'b0;
    walk_laps = 0;
    walk_lap_start = 0;
    walk_lap_longest = 0;
    foreach (last_clear[a])
      last_clear[a] = -100;
    default_mix();

    reg_global_kill = 1'b0;
    reg_session_kill = '0;
    reg_interval = 32'd0;
    reg_interval_write = 1'b0;
    reg_sess_depth = 32'd0;
    reg_acct_depth = 32'd0;
    reg_repeat_ns = 64'd0;
    drive_idle_launch();
    time_ns = now;
    evt_init_done = 1'b0;
    csr_global_kill = 1'b0;
    csr_session_kill = '0;
    csr_thr_interval = 32'd0;
    csr_thr_interval_we = 1'b0;
    csr_thr_sess = 32'd0;
    csr_thr_acct = 32'd0;
    csr_repeat_ns = 64'd0;
    map_account_kill_p3 = 1'b0;
    vdt_commit_p11 = 1'b0;
    vdt_reason_p11 = SUR_RSN_NONE;
    ctl_table_p0 = $urandom;
    ctl_addr_p0 = $urandom;
    csr_scrub_en = 1'b0;

    trace = $test$plusargs("trace");
    cross_on = $test$plusargs("cross");
    if (!$value$plusargs("cross_window=%d", cross_window))
      cross_window = 0;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    if (!$value$plusargs("count=%d", count))
      count = 3000;

    rst_n = 1'b0;
    repeat (5)
      @(posedge clk);
    rst_n = 1'b1;
    while (evt_init_done !== 1'b1)
      @(posedge clk);
    $display("init done after %0d cycles", cycle);

    case (scenario)
      "session": run_session(count);
      "account": run_account(count);
      "final_reason": run_final_reason(count);
      "cancels": run_cancels(count);
      "repeat": run_repeat(count);
      "kill": run_kill(count);
      "interval": run_interval(count);
      "depth": run_depth(count);
      "one_account": run_one_account(count);
      "ecc": run_ecc(count);
      "clear": run_clear(count);
      "scrub": run_scrub(count);
      "old_marks": run_old_marks(count);
      "reset": run_reset(count);
      "wrap": run_wrap(count);
      "random": run_random(count);
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    drain();
    check_reports();
    check_reach(scenario);
    if (cross_on) begin
      if (cross_checks == 0 || class_model.error_count != 0)
        fail($sformatf("top-level throttle class: %0d orders checked, %0d errors", cross_checks, class_model.error_count));
      class_model.report();
    end

    $display("scenario %s: %0d operations, %0d orders, %0d refills, %0d stall cycles, %0d ECC reports",
             scenario, launched, orders, m_refill_total, stall_cycles, ecc_seen.size());
    $display("unit reasons: none %0d, ecc %0d, kill global %0d, session %0d, account %0d, throttle session %0d, account %0d, repeat %0d",
             reason_count[0], reason_count[SUR_RSN_ECC], reason_count[SUR_RSN_KILL_GLOBAL],
             reason_count[SUR_RSN_KILL_SESSION], reason_count[SUR_RSN_KILL_ACCOUNT],
             reason_count[SUR_RSN_THROTTLE_SESS], reason_count[SUR_RSN_THROTTLE_ACCT],
             reason_count[SUR_RSN_REPEAT]);
    $display("final reasons: accepted %0d, throttle session %0d, account %0d, repeat %0d",
             final_count[0], final_count[SUR_RSN_THROTTLE_SESS], final_count[SUR_RSN_THROTTLE_ACCT],
             final_count[SUR_RSN_REPEAT]);
    $display("session tokens taken by rejected orders %0d, cancels under a kill switch %0d, interval writes %0d, resets %0d, time wraps %0d, reports single %0d double %0d",
             taken_by_rejected, cancels_under_kill, interval_writes, resets, wraps, singles_seen,
             doubles_seen);
    if (age_model)
      $display("old marks: %0d buckets checked, %0d rewrites seen, %0d tokens across the wrap, %0d tokens at 2^31, %0d laps of the second walk, the longest %0d cycles",
               walk_checked, walk_rewrites, wrap_tokens, saturated_tokens, walk_laps, walk_lap_longest);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
