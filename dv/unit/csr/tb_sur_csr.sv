// Unit testbench of sur_csr against a register model
module tb_sur_csr;

`include "sur_defs.vh"
`include "sur_regs.vh"

  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int UNITS = 6;
  localparam int MAP = 0;
  localparam int ARI = 1;
  localparam int WOT = 2;
  localparam int EXP = 3;
  localparam int WSH = 4;
  localparam int THR = 5;

  // Notice queue of the unit: 64 beats. A report is taken while the queue has
  // room for six more, and a single only while the queue is below half full.
  localparam int NOTICE_DOUBLE_LEVEL = 58;
  localparam int NOTICE_SINGLE_LEVEL = 26;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;

  // With +reset_at_start the reset is low from time zero, as the output of the
  // reset synchronizer can be under a random start. The simulator then sees no
  // falling edge of the reset, and the registers keep their drawn values until
  // the first clock edge.
  logic rst_n = !$test$plusargs("reset_at_start");

  always #5 clk = ~clk;

  logic         awvalid = 1'b0;
  logic [15:0]  awaddr = '0;
  logic         wvalid = 1'b0;
  logic [31:0]  wdata = '0;
  logic [3:0]   wstrb = '0;
  logic         bready = 1'b0;
  logic         arvalid = 1'b0;
  logic [15:0]  araddr = '0;
  logic         rready = 1'b0;
  wire          awready;
  wire          wready;
  wire          bvalid;
  wire  [1:0]   bresp;
  wire          arready;
  wire          rvalid;
  wire  [31:0]  rdata;
  wire  [1:0]   rresp;
  wire          irq;

  logic         evt_init_done = 1'b0;
  logic [31:0]  evt_stamp = '0;
  logic         evt_ctl_ack = 1'b0;
  logic [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;
  logic         vdt_count_valid = 1'b0;
  logic [7:0]   vdt_count_reason = '0;
  logic         vdt_ntc_drop = 1'b0;
  logic         vdt_alarm_valid = 1'b0;
  logic [7:0]   vdt_alarm_code = '0;
  int unsigned  alarms_seen = 0;

  logic [UNITS-1:0]   unit_done = '0;
  logic [511:0]       unit_rdata [UNITS];
  logic [3:0]         unit_status [UNITS];
  logic [UNITS-1:0]   unit_ecc_valid = '0;
  logic [UNITS-1:0]   unit_ecc_double = '0;
  logic [3:0]         unit_ecc_table [UNITS];
  logic [15:0]        unit_ecc_addr [UNITS];
  logic [UNITS-1:0]   unit_scrub_lap = '0;
  wire                csr_scrub_en;

  wire          csr_global_kill;
  wire  [15:0]  csr_session_kill;
  wire  [63:0]  csr_stale_ns;
  wire  [63:0]  csr_repeat_ns;
  wire  [31:0]  csr_thr_interval;
  wire          csr_thr_interval_we;
  wire  [31:0]  csr_thr_sess;
  wire  [31:0]  csr_thr_acct;
  wire          csr_seq_we;
  wire  [3:0]   csr_seq_session;
  wire  [31:0]  csr_seq_value;
  wire          csr_ctl_req;
  wire  [4:0]   csr_ctl_kind;
  wire  [3:0]   csr_ctl_table;
  wire          csr_ctl_write;
  wire  [15:0]  csr_ctl_addr;
  wire  [511:0] csr_ctl_data;
  wire          csr_ntc_valid;
  wire  [127:0] csr_ntc_data;

  sur_csr dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(awvalid),
    .s_axil_awready(awready),
    .s_axil_awaddr(awaddr),
    .s_axil_wvalid(wvalid),
    .s_axil_wready(wready),
    .s_axil_wdata(wdata),
    .s_axil_wstrb(wstrb),
    .s_axil_bvalid(bvalid),
    .s_axil_bready(bready),
    .s_axil_bresp(bresp),
    .s_axil_arvalid(arvalid),
    .s_axil_arready(arready),
    .s_axil_araddr(araddr),
    .s_axil_rvalid(rvalid),
    .s_axil_rready(rready),
    .s_axil_rdata(rdata),
    .s_axil_rresp(rresp),
    .irq(irq),
    .evt_init_done(evt_init_done),
    .evt_stamp(evt_stamp),
    .evt_ctl_ack(evt_ctl_ack),
    .ing_seq_expect(ing_seq_expect),
    .vdt_count_valid(vdt_count_valid),
    .vdt_count_reason(vdt_count_reason),
    .vdt_ntc_drop(vdt_ntc_drop),
    .vdt_alarm_valid(vdt_alarm_valid),
    .vdt_alarm_code(vdt_alarm_code),
    .map_ctl_done(unit_done[MAP]),
    .map_ctl_rdata(unit_rdata[MAP]),
    .map_ctl_status(unit_status[MAP]),
    .ari_ctl_done(unit_done[ARI]),
    .ari_ctl_rdata(unit_rdata[ARI]),
    .ari_ctl_status(unit_status[ARI]),
    .wot_ctl_done(unit_done[WOT]),
    .wot_ctl_rdata(unit_rdata[WOT]),
    .wot_ctl_status(unit_status[WOT]),
    .exp_ctl_done(unit_done[EXP]),
    .exp_ctl_rdata(unit_rdata[EXP]),
    .exp_ctl_status(unit_status[EXP]),
    .wsh_ctl_done(unit_done[WSH]),
    .wsh_ctl_rdata(unit_rdata[WSH]),
    .wsh_ctl_status(unit_status[WSH]),
    .thr_ctl_done(unit_done[THR]),
    .thr_ctl_status(unit_status[THR]),
    .map_ecc_valid(unit_ecc_valid[MAP]),
    .map_ecc_double(unit_ecc_double[MAP]),
    .map_ecc_table(unit_ecc_table[MAP]),
    .map_ecc_addr(unit_ecc_addr[MAP]),
    .ari_ecc_valid(unit_ecc_valid[ARI]),
    .ari_ecc_double(unit_ecc_double[ARI]),
    .ari_ecc_table(unit_ecc_table[ARI]),
    .ari_ecc_addr(unit_ecc_addr[ARI]),
    .wot_ecc_valid(unit_ecc_valid[WOT]),
    .wot_ecc_double(unit_ecc_double[WOT]),
    .wot_ecc_table(unit_ecc_table[WOT]),
    .wot_ecc_addr(unit_ecc_addr[WOT]),
    .exp_ecc_valid(unit_ecc_valid[EXP]),
    .exp_ecc_double(unit_ecc_double[EXP]),
    .exp_ecc_table(unit_ecc_table[EXP]),
    .exp_ecc_addr(unit_ecc_addr[EXP]),
    .wsh_ecc_valid(unit_ecc_valid[WSH]),
    .wsh_ecc_double(unit_ecc_double[WSH]),
    .wsh_ecc_table(unit_ecc_table[WSH]),
    .wsh_ecc_addr(unit_ecc_addr[WSH]),
    .thr_ecc_valid(unit_ecc_valid[THR]),
    .thr_ecc_double(unit_ecc_double[THR]),
    .thr_ecc_table(unit_ecc_table[THR]),
    .thr_ecc_addr(unit_ecc_addr[THR]),
    .map_scrub_lap(unit_scrub_lap[MAP]),
    .ari_scrub_lap(unit_scrub_lap[ARI]),
    .wot_scrub_lap(unit_scrub_lap[WOT]),
    .exp_scrub_lap(unit_scrub_lap[EXP]),
    .wsh_scrub_lap(unit_scrub_lap[WSH]),
    .thr_scrub_lap(unit_scrub_lap[THR]),
    .csr_global_kill(csr_global_kill),
    .csr_session_kill(csr_session_kill),
    .csr_stale_ns(csr_stale_ns),
    .csr_repeat_ns(csr_repeat_ns),
    .csr_scrub_en(csr_scrub_en),
    .csr_thr_interval(csr_thr_interval),
    .csr_thr_interval_we(csr_thr_interval_we),
    .csr_thr_sess(csr_thr_sess),
    .csr_thr_acct(csr_thr_acct),
    .csr_seq_we(csr_seq_we),
    .csr_seq_session(csr_seq_session),
    .csr_seq_value(csr_seq_value),
    .csr_ctl_req(csr_ctl_req),
    .csr_ctl_kind(csr_ctl_kind),
    .csr_ctl_table(csr_ctl_table),
    .csr_ctl_write(csr_ctl_write),
    .csr_ctl_addr(csr_ctl_addr),
    .csr_ctl_data(csr_ctl_data),
    .csr_ntc_valid(csr_ntc_valid),
    .csr_ntc_data(csr_ntc_data)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping

  int unsigned cycle = 0;
  int errors = 0;

  always @(posedge clk)
    cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Register map from the specification

  function automatic bit is_mapped(logic [15:0] addr);
    logic [15:0] a = {addr[15:2], 2'b00};
    case (a)
      SUR_REG_ID, SUR_REG_VERSION, SUR_REG_CTRL, SUR_REG_STATUS, SUR_REG_SESSION_KILL,
      SUR_REG_IRQ_STATUS, SUR_REG_IRQ_ENABLE, SUR_REG_STALE_NS_LO, SUR_REG_STALE_NS_HI,
      SUR_REG_REPEAT_NS_LO, SUR_REG_REPEAT_NS_HI, SUR_REG_THR_INTERVAL, SUR_REG_THR_SESS,
      SUR_REG_THR_ACCT, SUR_REG_ERR_INFO, SUR_REG_ERR_ADDR, SUR_REG_ECC_SINGLES,
      SUR_REG_ECC_DOUBLES, SUR_REG_NOTICE_DROPS, SUR_REG_SCRUB_PASSES, SUR_REG_STAMP,
      SUR_REG_TBL_CMD, SUR_REG_TBL_ADDR, SUR_REG_TBL_STATUS:
        return 1;
      default:
        return (a >= SUR_REG_SEQ_EXPECT && a < SUR_REG_SEQ_EXPECT + 16'd64)
            || (a >= SUR_REG_TBL_DATA && a < SUR_REG_TBL_DATA + 16'd64)
            || (a >= SUR_REG_REASON_COUNT && a < SUR_REG_REASON_COUNT + 16'd1024);
    endcase
  endfunction

  logic [15:0] plain_regs [$] = '{SUR_REG_ID, SUR_REG_VERSION, SUR_REG_CTRL, SUR_REG_STATUS,
    SUR_REG_SESSION_KILL, SUR_REG_IRQ_STATUS, SUR_REG_IRQ_ENABLE, SUR_REG_STALE_NS_LO,
    SUR_REG_STALE_NS_HI, SUR_REG_REPEAT_NS_LO, SUR_REG_REPEAT_NS_HI, SUR_REG_THR_INTERVAL,
    SUR_REG_THR_SESS, SUR_REG_THR_ACCT, SUR_REG_ERR_INFO, SUR_REG_ERR_ADDR, SUR_REG_ECC_SINGLES,
    SUR_REG_ECC_DOUBLES, SUR_REG_NOTICE_DROPS, SUR_REG_SCRUB_PASSES, SUR_REG_STAMP, SUR_REG_TBL_CMD,
    SUR_REG_TBL_ADDR, SUR_REG_TBL_STATUS};

  logic [15:0] unmapped_regs [$] = '{16'h001C, 16'h003C, 16'h0058, 16'h005C,
    16'h0064, 16'h007C, 16'h00C0, 16'h00FC, 16'h010C, 16'h0110, 16'h013C, 16'h0180,
    16'h03FC, 16'h0800, 16'h1000, 16'hFFFC};

  function automatic logic [15:0] any_mapped();
    int pick = $urandom_range(0, 99);
    if (pick < 50)
      return plain_regs[$urandom_range(0, plain_regs.size() - 1)];
    else if (pick < 65)
      return SUR_REG_SEQ_EXPECT + 16'(4 * $urandom_range(0, 15));
    else if (pick < 85)
      return SUR_REG_TBL_DATA + 16'(4 * $urandom_range(0, 15));
    else
      return SUR_REG_REASON_COUNT + 16'(4 * $urandom_range(0, 255));
  endfunction

  // Table command outcome: owner unit, kind, refusal
  function automatic int owner_of(logic [3:0] table_id);
    case (table_id)
      SUR_TID_SYMBOL: return ARI;
      SUR_TID_EXPOSURE, SUR_TID_POSITION, SUR_TID_LOCATE: return EXP;
      SUR_TID_ORDER, SUR_TID_INDEX, SUR_TID_EXECID: return WOT;
      SUR_TID_WASH: return WSH;
      SUR_TID_BUCKET: return THR;
      default: return MAP;
    endcase
  endfunction

  function automatic logic [4:0] kind_of(logic [3:0] table_id, logic write);
    case (table_id)
      SUR_TID_LOCK: return write ? SUR_OP_CTL_LOCK_CLEAR : SUR_OP_CTL_LOCK_READ;
      SUR_TID_EXPOSURE: return write ? SUR_OP_CTL_EXP_WRITE : SUR_OP_CTL_EXP_READ;
      SUR_TID_POSITION: return write ? SUR_OP_CTL_POS_WRITE : SUR_OP_CTL_POS_READ;
      SUR_TID_ORDER: return write ? SUR_OP_CTL_ORDER_RETIRE : SUR_OP_CTL_ORDER_READ;
      SUR_TID_WASH: return write ? SUR_OP_CTL_CLEAR : SUR_OP_CTL_WASH_READ;
      SUR_TID_INDEX, SUR_TID_BUCKET, SUR_TID_EXECID: return SUR_OP_CTL_CLEAR;
      SUR_TID_LOCATE: return SUR_OP_CTL_LOCATE;
      default: return SUR_OP_NONE;
    endcase
  endfunction

  function automatic bit refused(logic [3:0] table_id, logic write, logic [15:0] addr);
    int depth;
    case (table_id)
      SUR_TID_ACCOUNT, SUR_TID_LOCK: depth = SUR_ACCOUNTS;
      SUR_TID_SYMBOL: depth = SUR_SYMBOLS;
      SUR_TID_LIMIT: depth = SUR_LIMITS;
      SUR_TID_GROUP: depth = SUR_GROUPS;
      SUR_TID_EXPOSURE, SUR_TID_POSITION: depth = SUR_ACCOUNTS;
      SUR_TID_ORDER: depth = SUR_ORDERS;
      SUR_TID_WASH: return int'(addr[14:0]) >= SUR_WASH_SETS;
      SUR_TID_INDEX: return !write || int'(addr[14:0]) >= SUR_INDEX_SETS;
      SUR_TID_BUCKET: depth = SUR_ACCOUNTS;
      SUR_TID_EXECID: depth = SUR_EXECID_SETS;
      SUR_TID_LOCATE: depth = SUR_ACCOUNTS;
      default: return 1;
    endcase
    if (!write && table_id inside {SUR_TID_BUCKET, SUR_TID_EXECID, SUR_TID_LOCATE})
      return 1;
    return int'(addr) >= depth;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state (reset values of the register map)

  logic [1:0]   m_ctrl;
  logic [15:0]  m_session_kill;
  logic [3:0]   m_irq_status;
  logic [3:0]   m_irq_enable;
  logic         m_irq;
  logic [63:0]  m_stale;
  logic [63:0]  m_repeat;
  logic [31:0]  m_thr_interval;
  logic [31:0]  m_thr_sess;
  logic [31:0]  m_thr_acct;
  logic         m_err_valid;
  logic         m_err_double;
  logic [3:0]   m_err_table;
  logic [15:0]  m_err_addr;
  logic [31:0]  m_singles;
  logic [31:0]  m_doubles;
  logic [31:0]  m_drops;
  logic [31:0]  m_reason [256];
  logic [31:0]  m_alarms [8];
  logic [31:0]  m_passes;
  logic [UNITS-1:0] m_laps;
  logic [3:0]   m_tbl_table;
  logic         m_tbl_write;
  logic [15:0]  m_tbl_addr;
  logic [511:0] m_tbl_data;
  logic [15:0]  m_cmd_addr;
  logic [511:0] m_cmd_data;
  logic         m_busy;
  logic         m_req;
  logic [4:0]   m_kind;
  logic [4:0]   m_tbl_status_bits;

  typedef struct packed {
    logic        double_bit;
    logic [3:0]  table_id;
    logic [15:0] addr;
  } report_t;

  report_t m_notices [$];
  logic          beat_due = 0;
  logic [127:0]  beat_due_data;

  function automatic void model_reset();
    m_ctrl = '0;
    m_session_kill = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_irq = 0;
    m_stale = 64'd1_000_000_000;
    m_repeat = '0;
    m_thr_interval = '0;
    m_thr_sess = '0;
    m_thr_acct = '0;
    m_err_valid = 0;
    m_err_double = 0;
    m_err_table = '0;
    m_err_addr = '0;
    m_singles = '0;
    m_doubles = '0;
    m_drops = '0;
    foreach (m_reason[n])
      m_reason[n] = '0;
    foreach (m_alarms[n])
      m_alarms[n] = '0;
    m_passes = '0;
    m_laps = '0;
    m_tbl_table = '0;
    m_tbl_write = 0;
    m_tbl_addr = '0;
    m_tbl_data = '0;
    m_cmd_addr = '0;
    m_cmd_data = '0;
    m_busy = 0;
    m_req = 0;
    m_kind = '0;
    m_tbl_status_bits = '0;
    m_notices.delete();
    beat_due = 0;
  endfunction

  function automatic logic [31:0] saturate_add(logic [31:0] value, int step);
    logic [32:0] total = {1'b0, value} + 33'(step);
    return total[32] ? 32'hFFFF_FFFF : total[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle samples

  typedef struct {
    int unsigned  n;
    logic         aw_hs;
    logic         w_hs;
    logic         b_hs;
    logic         ar_hs;
    logic         r_hs;
    logic [15:0]  araddr;
    logic         bvalid;
    logic [1:0]   bresp;
    logic [31:0]  rdata;
    logic [1:0]   rresp;
    logic         irq;
    logic         init_done;
    logic [31:0]  stamp;
    logic         ack;
    logic [511:0] seq;
    logic         count_valid;
    logic [7:0]   count_reason;
    logic         ntc_drop;
    logic         alarm_valid;
    logic [7:0]   alarm_code;
    logic [UNITS-1:0] done;
    logic [511:0] done_rdata [UNITS];
    logic [3:0]   done_status [UNITS];
    logic [UNITS-1:0] ecc_valid;
    logic [UNITS-1:0] ecc_double;
    logic [3:0]   ecc_table [UNITS];
    logic [15:0]  ecc_addr [UNITS];
    logic         kill;
    logic [15:0]  session_kill;
    logic [63:0]  stale;
    logic [63:0]  repeat_ns;
    logic [31:0]  thr_interval;
    logic         thr_interval_we;
    logic [31:0]  thr_sess;
    logic [31:0]  thr_acct;
    logic         seq_we;
    logic [3:0]   seq_session;
    logic [31:0]  seq_value;
    logic         req;
    logic [4:0]   kind;
    logic [3:0]   table_id;
    logic         write;
    logic [15:0]  ctl_addr;
    logic [511:0] ctl_data;
    logic         ntc_valid;
    logic [127:0] ntc_data;
    logic         scrub_en;
    logic [UNITS-1:0] laps;
  } sample_t;

  function automatic sample_t take_sample();
    sample_t s;
    s.n = cycle;
    s.aw_hs = awvalid && awready;
    s.w_hs = wvalid && wready;
    s.b_hs = bvalid && bready;
    s.ar_hs = arvalid && arready;
    s.r_hs = rvalid && rready;
    s.araddr = araddr;
    s.bvalid = bvalid;
    s.bresp = bresp;
    s.rdata = rdata;
    s.rresp = rresp;
    s.irq = irq;
    s.init_done = evt_init_done;
    s.stamp = evt_stamp;
    s.ack = evt_ctl_ack;
    s.seq = ing_seq_expect;
    s.count_valid = vdt_count_valid;
    s.count_reason = vdt_count_reason;
    s.ntc_drop = vdt_ntc_drop;
    s.alarm_valid = vdt_alarm_valid;
    s.alarm_code = vdt_alarm_code;
    s.done = unit_done;
    for (int u = 0; u < UNITS; u++) begin
      s.done_rdata[u] = unit_rdata[u];
      s.done_status[u] = unit_status[u];
      s.ecc_table[u] = unit_ecc_table[u];
      s.ecc_addr[u] = unit_ecc_addr[u];
    end
    s.ecc_valid = unit_ecc_valid;
    s.ecc_double = unit_ecc_double;
    s.kill = csr_global_kill;
    s.session_kill = csr_session_kill;
    s.stale = csr_stale_ns;
    s.repeat_ns = csr_repeat_ns;
    s.thr_interval = csr_thr_interval;
    s.thr_interval_we = csr_thr_interval_we;
    s.thr_sess = csr_thr_sess;
    s.thr_acct = csr_thr_acct;
    s.seq_we = csr_seq_we;
    s.seq_session = csr_seq_session;
    s.seq_value = csr_seq_value;
    s.req = csr_ctl_req;
    s.kind = csr_ctl_kind;
    s.table_id = csr_ctl_table;
    s.write = csr_ctl_write;
    s.ctl_addr = csr_ctl_addr;
    s.ctl_data = csr_ctl_data;
    s.ntc_valid = csr_ntc_valid;
    s.ntc_data = csr_ntc_data;
    s.scrub_en = csr_scrub_en;
    s.laps = unit_scrub_lap;
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Model step
  //
  // Cycle c is processed two edges after it, once the rise of bvalid in cycle
  // c+1 tells whether a write was performed in c. Within a cycle, reads see
  // the state before it, then writes apply, then the cycle's reports, counts
  // and completions.

  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } response_t;

  write_t      writes_issued [$];
  logic [1:0]  bresp_due [$];
  response_t   reads_due [$];
  response_t   read_results [$];
  int unsigned writes_answered = 0;
  int unsigned reads_answered = 0;
  logic [1:0]  last_bresp;

  logic [15:0] last_read_addr;
  logic        read_pending = 0;
  int unsigned read_cycle;
  logic [15:0] read_addr;

  logic        interval_pending = 0;
  int unsigned interval_cycle;

  logic        seq_pending = 0;
  int unsigned seq_cycle;
  logic [3:0]  seq_session;
  logic [31:0] seq_value;

  // Deposits into the DUT's counters, applied to the model in their cycle
  logic        deposit_pending = 0;
  int unsigned deposit_cycle;
  int          deposit_kind;
  logic [7:0]  deposit_reason;
  logic [31:0] deposit_value;

  int unsigned notices_seen = 0;
  int unsigned doubles_seen = 0;
  int unsigned commands_done = 0;
  int unsigned commands_refused = 0;
  int unsigned passes_seen = 0;
  int unsigned max_notice_fill = 0;
  int unsigned internal_drops = 0;

  function automatic response_t model_read(logic [15:0] addr, sample_t s);
    response_t r;
    logic [15:0] a = {addr[15:2], 2'b00};
    r.data = '0;
    r.resp = OKAY;
    if (!is_mapped(addr)) begin
      r.resp = SLVERR;
      return r;
    end
    case (a)
      SUR_REG_ID: r.data = SUR_ID_VALUE;
      SUR_REG_VERSION: r.data = SUR_VERSION_VALUE;
      SUR_REG_CTRL: r.data = {30'd0, m_ctrl};
      SUR_REG_STATUS: r.data = {30'd0, m_busy, s.init_done};
      SUR_REG_SESSION_KILL: r.data = {16'd0, m_session_kill};
      SUR_REG_IRQ_STATUS: r.data = {28'd0, m_irq_status};
      SUR_REG_IRQ_ENABLE: r.data = {28'd0, m_irq_enable};
      SUR_REG_STALE_NS_LO: r.data = m_stale[31:0];
      SUR_REG_STALE_NS_HI: r.data = m_stale[63:32];
      SUR_REG_REPEAT_NS_LO: r.data = m_repeat[31:0];
      SUR_REG_REPEAT_NS_HI: r.data = m_repeat[63:32];
      SUR_REG_THR_INTERVAL: r.data = m_thr_interval;
      SUR_REG_THR_SESS: r.data = m_thr_sess;
      SUR_REG_THR_ACCT: r.data = m_thr_acct;
      SUR_REG_ERR_INFO: r.data = {24'd0, m_err_table, 2'b00, m_err_double, m_err_valid};
      SUR_REG_ERR_ADDR: r.data = {16'd0, m_err_addr};
      SUR_REG_ECC_SINGLES: r.data = m_singles;
      SUR_REG_ECC_DOUBLES: r.data = m_doubles;
      SUR_REG_NOTICE_DROPS: r.data = m_drops;
      SUR_REG_SCRUB_PASSES: r.data = m_passes;
      SUR_REG_STAMP: r.data = s.stamp;
      SUR_REG_TBL_CMD: r.data = {23'd0, m_tbl_write, 4'd0, m_tbl_table};
      SUR_REG_TBL_ADDR: r.data = {16'd0, m_tbl_addr};
      SUR_REG_TBL_STATUS: r.data = {27'd0, m_tbl_status_bits[4:1], m_busy};
      default: begin
        if (a >= SUR_REG_REASON_COUNT) begin
          logic [7:0] code = a[9:2];
          if (code < 8'h40)
            r.data = m_reason[code];
          else if (code <= 8'h47)
            r.data = m_alarms[code[2:0]];
          else if (code == SUR_RSN_ECC_SINGLE)
            r.data = m_singles;
          else if (code == SUR_RSN_ECC_DOUBLE)
            r.data = m_doubles;
        end
        else if (a >= SUR_REG_TBL_DATA)
          r.data = m_tbl_data[32 * a[5:2] +: 32];
        else
          r.data = s.seq[32 * a[5:2] +: 32];
      end
    endcase
    return r;
  endfunction

  function automatic logic [1:0] model_write(write_t w, sample_t s);
    logic [15:0] a = {w.addr[15:2], 2'b00};
    if (!is_mapped(w.addr))
      return SLVERR;
    if (w.strb != 4'hF)
      return OKAY;
    case (a)
      SUR_REG_CTRL: m_ctrl = w.data[1:0];
      SUR_REG_SESSION_KILL: m_session_kill = w.data[15:0];
      SUR_REG_IRQ_STATUS: m_irq_status = m_irq_status & ~w.data[3:0];
      SUR_REG_IRQ_ENABLE: m_irq_enable = w.data[3:0];
      SUR_REG_STALE_NS_LO: m_stale[31:0] = w.data;
      SUR_REG_STALE_NS_HI: m_stale[63:32] = w.data;
      SUR_REG_REPEAT_NS_LO: m_repeat[31:0] = w.data;
      SUR_REG_REPEAT_NS_HI: m_repeat[63:32] = w.data;
      SUR_REG_THR_INTERVAL: begin
        m_thr_interval = w.data;
        interval_pending = 1;
        interval_cycle = s.n + 1;
      end
      SUR_REG_THR_SESS: m_thr_sess = w.data;
      SUR_REG_THR_ACCT: m_thr_acct = w.data;
      SUR_REG_ERR_INFO: begin
        m_err_valid = 0;
        m_err_double = 0;
        m_err_table = '0;
        m_err_addr = '0;
      end
      SUR_REG_ID, SUR_REG_VERSION, SUR_REG_STATUS, SUR_REG_ERR_ADDR, SUR_REG_STAMP,
      SUR_REG_TBL_STATUS: ;
      SUR_REG_ECC_SINGLES: m_singles = '0;
      SUR_REG_ECC_DOUBLES: m_doubles = '0;
      SUR_REG_NOTICE_DROPS: m_drops = '0;
      SUR_REG_SCRUB_PASSES: m_passes = '0;
      SUR_REG_TBL_CMD: begin
        logic [3:0] table_id = w.data[3:0];
        logic write = w.data[8];
        if (m_busy)
          return SLVERR;
        m_tbl_table = table_id;
        m_tbl_write = write;
        m_cmd_addr = m_tbl_addr;
        m_cmd_data = m_tbl_data;
        if (refused(table_id, write, m_tbl_addr)) begin
          m_tbl_status_bits = 5'b10000;
          commands_refused++;
        end else begin
          m_tbl_status_bits = '0;
          m_busy = 1;
          m_req = 1;
          m_kind = kind_of(table_id, write);
        end
      end
      SUR_REG_TBL_ADDR: m_tbl_addr = w.data[15:0];
      default: begin
        if (a >= SUR_REG_REASON_COUNT) begin
          logic [7:0] code = a[9:2];
          if (code < 8'h40)
            m_reason[code] = '0;
          else if (code <= 8'h47)
            m_alarms[code[2:0]] = '0;
          else if (code == SUR_RSN_ECC_SINGLE)
            m_singles = '0;
          else if (code == SUR_RSN_ECC_DOUBLE)
            m_doubles = '0;
        end else if (a >= SUR_REG_TBL_DATA) begin
          // a busy read owns TBL_DATA
          if (m_busy && !m_tbl_write)
            return SLVERR;
          m_tbl_data[32 * a[5:2] +: 32] = w.data;
        end else if (a >= SUR_REG_SEQ_EXPECT) begin
          seq_pending = 1;
          seq_cycle = s.n + 1;
          seq_session = a[5:2];
          seq_value = w.data;
        end
      end
    endcase
    return OKAY;
  endfunction

  function automatic void check_outputs(sample_t s);
    if (s.kill !== m_ctrl[SUR_CTRL_GLOBAL_KILL])
      fail($sformatf("csr_global_kill %b, model %b", s.kill, m_ctrl[0]));
    if (s.session_kill !== m_session_kill)
      fail($sformatf("csr_session_kill %h, model %h", s.session_kill, m_session_kill));
    if (s.stale !== m_stale)
      fail($sformatf("csr_stale_ns %0d, model %0d", s.stale, m_stale));
    if (s.irq !== m_irq)
      fail($sformatf("irq %b, model %b", s.irq, m_irq));
    if (s.repeat_ns !== m_repeat)
      fail($sformatf("csr_repeat_ns %0d, model %0d", s.repeat_ns, m_repeat));
    if (s.thr_interval !== m_thr_interval || s.thr_sess !== m_thr_sess || s.thr_acct !== m_thr_acct)
      fail($sformatf("throttle outputs %0d/%0d/%0d, model %0d/%0d/%0d", s.thr_interval, s.thr_sess,
                     s.thr_acct, m_thr_interval, m_thr_sess, m_thr_acct));

    if (interval_pending && interval_cycle == s.n) begin
      interval_pending = 0;
      if (s.thr_interval_we !== 1'b1)
        fail("no csr_thr_interval_we pulse after a THR_INTERVAL write");
    end else if (s.thr_interval_we !== 1'b0) begin
      fail("csr_thr_interval_we without a THR_INTERVAL write");
    end

    if (seq_pending && seq_cycle == s.n) begin
      seq_pending = 0;
      if (s.seq_we !== 1'b1 || s.seq_session !== seq_session || s.seq_value !== seq_value)
        fail($sformatf("SEQ_EXPECT write pulse %b session %0d value %h, model session %0d value %h",
                       s.seq_we, s.seq_session, s.seq_value, seq_session, seq_value));
    end else if (s.seq_we !== 1'b0) begin
      fail("csr_seq_we without a SEQ_EXPECT write");
    end

    if (s.scrub_en !== m_ctrl[SUR_CTRL_SCRUB_EN])
      fail($sformatf("csr_scrub_en %b, model %b", s.scrub_en, m_ctrl[SUR_CTRL_SCRUB_EN]));

    // the command's copy of address and data holds still until it is done
    if (s.req !== m_req) begin
      fail($sformatf("csr_ctl_req %b, model %b", s.req, m_req));
    end else if (m_busy) begin
      if (s.kind !== m_kind || s.table_id !== m_tbl_table || s.write !== m_tbl_write
          || s.ctl_addr !== m_cmd_addr || s.ctl_data !== m_cmd_data)
        fail($sformatf("command kind %0d table %0d write %b addr %h, model %0d %0d %b %h%s",
                       s.kind, s.table_id, s.write, s.ctl_addr, m_kind, m_tbl_table,
                       m_tbl_write, m_cmd_addr, s.ctl_data !== m_cmd_data ? ", data differs" : ""));
    end

    if (s.ntc_valid !== beat_due) begin
      fail($sformatf("csr_ntc_valid %b, model %b", s.ntc_valid, beat_due));
    end else if (beat_due) begin
      notices_seen++;
      if (s.ntc_data !== beat_due_data)
        fail($sformatf("notice beat %h, model %h", s.ntc_data, beat_due_data));
    end
  endfunction

  // The unit registers the ECC reports and notice drops on entry, so they
  // act one cycle after they arrive.
  sample_t ecc_previous;

  function automatic void model_events(sample_t s, sample_t e);
    int singles = 0;
    int doubles = 0;
    int lost = 0;
    int fill = m_notices.size();
    report_t popped;
    bit pop = (fill != 0);

    // notice beat of this cycle, sent in the next
    beat_due = pop;
    if (pop) begin
      popped = m_notices.pop_front();
      beat_due_data = '0;
      beat_due_data[SUR_R_KIND +: 8] = popped.double_bit ? SUR_RJ_ALARM : SUR_RJ_NOTICE;
      beat_due_data[SUR_R_REASON +: 8] = popped.double_bit ? SUR_RSN_ECC_DOUBLE : SUR_RSN_ECC_SINGLE;
      beat_due_data[SUR_R_STAMP +: 32] = s.stamp;
      beat_due_data[SUR_R_DETAIL +: 32] = {12'd0, popped.table_id, popped.addr};
      if (popped.double_bit)
        doubles_seen++;
    end

    // ECC reports, map first
    for (int u = 0; u < UNITS; u++) begin
      report_t r;
      if (!e.ecc_valid[u])
        continue;
      r.double_bit = e.ecc_double[u];
      r.table_id = e.ecc_table[u];
      r.addr = e.ecc_addr[u];
      if (r.double_bit)
        doubles++;
      else
        singles++;
      if (!m_err_valid) begin
        m_err_valid = 1;
        m_err_double = r.double_bit;
        m_err_table = r.table_id;
        m_err_addr = r.addr;
      end
      if (fill <= (r.double_bit ? NOTICE_DOUBLE_LEVEL : NOTICE_SINGLE_LEVEL)) begin
        m_notices.push_back(r);
      end else begin
        if (r.double_bit)
          fail("model: a double-bit alarm found the notice queue full");
        lost++;
      end
    end
    if (m_notices.size() > max_notice_fill)
      max_notice_fill = m_notices.size();
    internal_drops += lost;
    m_singles = saturate_add(m_singles, singles);
    m_doubles = saturate_add(m_doubles, doubles);
    m_drops = saturate_add(m_drops, lost + int'(e.ntc_drop));
    if (singles != 0)
      m_irq_status[SUR_IRQ_ECC_SINGLE] = 1;
    if (doubles != 0)
      m_irq_status[SUR_IRQ_ECC_DOUBLE] = 1;
    if (lost != 0 || e.ntc_drop)
      m_irq_status[SUR_IRQ_NOTICE_DROP] = 1;

    // event alarms 0x40 to 0x47 raise ALARM in their own cycle, dropped or not
    if (s.alarm_valid && s.alarm_code >= 8'h40 && s.alarm_code <= 8'h47) begin
      m_irq_status[SUR_IRQ_ALARM] = 1;
      m_alarms[s.alarm_code[2:0]] = saturate_add(m_alarms[s.alarm_code[2:0]], 1);
      alarms_seen++;
    end

    // a scrub pass once every unit has lapped since the last one
    m_laps |= s.laps;
    if (&m_laps) begin
      m_laps = '0;
      m_passes = saturate_add(m_passes, 1);
      passes_seen++;
    end

    // verdict counts
    if (s.count_valid)
      m_reason[s.count_reason] = saturate_add(m_reason[s.count_reason], 1);

    // table command completion, then the arbiter's ack
    if (m_busy && !m_req && s.done[owner_of(m_tbl_table)]) begin
      int u = owner_of(m_tbl_table);
      m_busy = 0;
      m_tbl_status_bits = {s.done_status[u][3:0], 1'b0};
      // a retire adds the error bits of the wash store
      if (m_tbl_table == SUR_TID_ORDER && m_tbl_write)
        m_tbl_status_bits[2:1] |= s.done_status[WSH][1:0];
      if (!m_tbl_write)
        m_tbl_data = s.done_rdata[u];
      commands_done++;
    end
    if (s.ack) begin
      if (!m_req)
        fail("evt_ctl_ack without a pending command");
      m_req = 0;
    end
  endfunction

  function automatic void model_step(sample_t s, bit performed);
    logic irq_next;

    if (deposit_pending && deposit_cycle == s.n) begin
      deposit_pending = 0;
      case (deposit_kind)
        0: m_singles = deposit_value;
        1: m_doubles = deposit_value;
        2: m_drops = deposit_value;
        4: m_passes = deposit_value;
        5: m_alarms[deposit_reason[2:0]] = deposit_value;
        default: m_reason[deposit_reason] = deposit_value;
      endcase
    end

    // read performed in this cycle: its address was taken in the last one
    if (read_pending && read_cycle == s.n) begin
      read_pending = 0;
      reads_due.push_back(model_read(read_addr, s));
    end
    if (s.ar_hs) begin
      if (read_pending)
        fail("a second read address was taken while one was open");
      read_pending = 1;
      read_cycle = s.n + 1;
      read_addr = s.araddr;
    end

    check_outputs(s);
    irq_next = |(m_irq_status & m_irq_enable);

    if (performed) begin
      if (writes_issued.size() == 0)
        fail("write response without a write");
      else
        bresp_due.push_back(model_write(writes_issued.pop_front(), s));
    end

    model_events(s, ecc_previous);
    ecc_previous = s;
    m_irq = irq_next;

    if (s.b_hs) begin
      if (bresp_due.size() == 0) begin
        fail("write response handshake with no write performed");
      end else begin
        logic [1:0] due = bresp_due.pop_front();
        if (s.bresp !== due)
          fail($sformatf("bresp %b, model %b", s.bresp, due));
      end
      last_bresp = s.bresp;
      writes_answered++;
    end
    if (s.r_hs) begin
      response_t got;
      got.data = s.rdata;
      got.resp = s.rresp;
      if (reads_due.size() == 0) begin
        fail("read response with no read performed");
      end else begin
        response_t due = reads_due.pop_front();
        if (got.data !== due.data || got.resp !== due.resp)
          fail($sformatf("read of %h gave %h/%b, model %h/%b", last_read_addr, got.data,
                         got.resp, due.data, due.resp));
      end
      read_results.push_back(got);
      reads_answered++;
    end
  endfunction

  sample_t previous;
  bit have_previous = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic sample_t now = take_sample();
      if (have_previous)
        model_step(previous, now.bvalid && !previous.bvalid);
      previous = now;
      have_previous = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite master with random timing

  int max_gap = 3;
  bit ready_always = 0;

  always @(posedge clk) begin
    bready <= ready_always || ($urandom_range(0, 3) != 0);
    rready <= ready_always || ($urandom_range(0, 3) != 0);
  end

  // Bus timing of the specification (section Registers), kept apart from the
  // model. A response owed for SUR_AXIL_WAIT cycles in a row with the master
  // ready is late, and so is an address or data beat that waits as long on a
  // channel with nothing open.
  int unsigned handshakes_aw = 0;
  int unsigned handshakes_w = 0;
  int unsigned handshakes_b = 0;
  int unsigned handshakes_ar = 0;
  int unsigned handshakes_r = 0;
  int b_wait = 0;
  int r_wait = 0;
  int aw_wait = 0;
  int w_wait = 0;
  int ar_wait = 0;
  int longest_b = 0;
  int longest_r = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      handshakes_aw = 0;
      handshakes_w = 0;
      handshakes_b = 0;
      handshakes_ar = 0;
      handshakes_r = 0;
      b_wait = 0;
      r_wait = 0;
      aw_wait = 0;
      w_wait = 0;
      ar_wait = 0;
    end else begin
      automatic bit b_owed = handshakes_aw > handshakes_b + bvalid && handshakes_w > handshakes_b + bvalid;
      automatic bit r_owed = handshakes_ar > handshakes_r + rvalid;
      b_wait = (b_owed && bready) ? b_wait + 1 : 0;
      r_wait = (r_owed && rready) ? r_wait + 1 : 0;
      aw_wait = (awvalid && handshakes_aw == handshakes_b) ? aw_wait + 1 : 0;
      w_wait = (wvalid && handshakes_w == handshakes_b) ? w_wait + 1 : 0;
      ar_wait = (arvalid && handshakes_ar == handshakes_r) ? ar_wait + 1 : 0;
      if (b_wait == SUR_AXIL_WAIT)
        fail($sformatf("no write response %0d cycles after the write, with bready high", SUR_AXIL_WAIT));
      if (r_wait == SUR_AXIL_WAIT)
        fail($sformatf("no read response %0d cycles after the read address, with rready high", SUR_AXIL_WAIT));
      if (aw_wait == SUR_AXIL_WAIT || w_wait == SUR_AXIL_WAIT || ar_wait == SUR_AXIL_WAIT)
        fail($sformatf("an address or data beat waited %0d cycles with no transfer open", SUR_AXIL_WAIT));
      if (b_wait + 1 > longest_b)
        longest_b = b_wait + 1;
      if (r_wait + 1 > longest_r)
        longest_r = r_wait + 1;
      handshakes_aw += int'(awvalid && awready);
      handshakes_w += int'(wvalid && wready);
      handshakes_b += int'(bvalid && bready);
      handshakes_ar += int'(arvalid && arready);
      handshakes_r += int'(rvalid && rready);
    end
  end

  // Stimulus changes right after a rising edge, and ready is looked at on the
  // falling edge, where it is settled in every simulator.
  task automatic drive_aw(logic [15:0] addr, int gap);
    repeat (gap + 1) @(posedge clk);
    awvalid <= 1'b1;
    awaddr <= addr;
    @(negedge clk);
    while (!awready)
      @(negedge clk);
    @(posedge clk);
    awvalid <= 1'b0;
    awaddr <= 16'($urandom);
  endtask

  task automatic drive_w(logic [31:0] data, logic [3:0] strb, int gap);
    repeat (gap + 1) @(posedge clk);
    wvalid <= 1'b1;
    wdata <= data;
    wstrb <= strb;
    @(negedge clk);
    while (!wready)
      @(negedge clk);
    @(posedge clk);
    wvalid <= 1'b0;
    wdata <= $urandom;
    wstrb <= 4'($urandom);
  endtask

  // Address and data go out in random order, or together. With wait_b clear
  // the next write may start before this one's response. Each channel has one
  // user at a time.
  semaphore write_lock = new(1);
  semaphore read_lock = new(1);
  int unsigned writes_started = 0;

  task automatic axi_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit wait_b = 1);
    write_t w;
    int unsigned serial;
    write_lock.get(1);
    w.addr = addr;
    w.data = data;
    w.strb = strb;
    writes_issued.push_back(w);
    writes_started++;
    serial = writes_started;
    fork
      drive_aw(addr, $urandom_range(0, max_gap));
      drive_w(data, strb, $urandom_range(0, max_gap));
    join
    write_lock.put(1);
    if (wait_b)
      while (writes_answered < serial)
        @(posedge clk);
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    response_t got;
    int unsigned target;
    read_lock.get(1);
    target = reads_answered + 1;
    repeat ($urandom_range(0, max_gap) + 1) @(posedge clk);
    arvalid <= 1'b1;
    araddr <= addr;
    last_read_addr <= addr;
    @(negedge clk);
    while (!arready)
      @(negedge clk);
    @(posedge clk);
    arvalid <= 1'b0;
    araddr <= 16'($urandom);
    while (reads_answered < target)
      @(posedge clk);
    got = read_results.pop_front();
    read_lock.put(1);
    data = got.data;
    resp = got.resp;
  endtask

  task automatic read_only(logic [15:0] addr);
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(addr, data, resp);
  endtask

  task automatic flush_writes();
    while (writes_issued.size() != 0 || bresp_due.size() != 0)
      @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Arbiter and unit stubs

  int init_cycles = 300;
  int ack_delay_max = 12;
  int done_delay_max = 30;
  int ack_wait = -1;
  int done_wait = -1;
  int done_unit;
  bit ack_hold = 0;
  bit done_hold = 0;
  int forced_status = -1;
  logic [7:0] rank_moved [2] = '{SUR_RSN_LOCATE, SUR_RSN_LONG_SALE};

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_init_done <= 1'b0;
    end else begin
      if (cycle >= init_cycles)
        evt_init_done <= 1'b1;
      if ($urandom_range(0, 7) == 0)
        evt_stamp <= evt_stamp + (($urandom_range(0, 3) == 0) ? 32'h0001_0000 : 32'd1);
    end
  end

  // The arbiter takes a command after a random wait, never before init.
  always @(posedge clk) begin
    evt_ctl_ack <= 1'b0;
    unit_done <= '0;
    // the wash store drives its error bits only in the done cycle of a command
    unit_status[WSH] <= '0;
    if (rst_n) begin
      if (csr_ctl_req && !evt_ctl_ack && ack_wait < 0)
        ack_wait = ($urandom_range(0, 20) == 0) ? $urandom_range(0, 300)
                                                : $urandom_range(0, ack_delay_max);
      if (ack_wait == 0 && evt_init_done && csr_ctl_req && !evt_ctl_ack && !ack_hold) begin
        evt_ctl_ack <= 1'b1;
        ack_wait = -1;
        done_unit = owner_of(csr_ctl_table);
        done_wait = $urandom_range(1, done_delay_max);
      end else if (ack_wait > 0) begin
        ack_wait--;
      end

      if (done_wait == 0 && !done_hold) begin
        logic [511:0] record;
        logic [3:0] status;
        for (int n = 0; n < 16; n++)
          record[32 * n +: 32] = $urandom;
        status = '0;
        status[0] = ($urandom_range(0, 9) == 0);
        status[1] = ($urandom_range(0, 9) == 0);
        status[2] = ($urandom_range(0, 9) == 0);
        status[3] = ($urandom_range(0, 19) == 0);
        if (forced_status >= 0)
          status = 4'(forced_status);
        unit_done[done_unit] <= 1'b1;
        unit_rdata[done_unit] <= record;
        unit_status[done_unit] <= status;
        if (done_unit == WOT)
          unit_status[WSH] <= {2'b00, $urandom_range(0, 9) == 0, $urandom_range(0, 9) == 0};
        done_wait = -1;
      end else if (done_wait > 0) begin
        done_wait--;
      end
    end
  end

  // Sequence numbers as sur_ing keeps them: written values land a cycle after
  // the pulse, and matches move them on now and then.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SUR_SESSIONS; s++)
        ing_seq_expect[32 * s +: 32] <= 32'd1;
    end else if (csr_seq_we) begin
      ing_seq_expect[32 * csr_seq_session +: 32] <= csr_seq_value;
    end else if ($urandom_range(0, 15) == 0) begin
      automatic int s = $urandom_range(0, SUR_SESSIONS - 1);
      ing_seq_expect[32 * s +: 32] <= ing_seq_expect[32 * s +: 32] + 32'd1;
    end
  end

  // Verdict counts: 0 off, 1 random, 2 one reason every cycle, 3 a new reason
  // every cycle
  int count_mode = 0;
  int count_percent = 50;
  logic [7:0] count_hot = 8'h01;

  always @(posedge clk) begin
    vdt_count_valid <= 1'b0;
    if (rst_n) begin
      case (count_mode)
        1: begin
          vdt_count_valid <= ($urandom_range(0, 99) < count_percent);
          vdt_count_reason <= ($urandom_range(0, 3) == 0) ? count_hot : 8'($urandom);
        end
        2: begin
          vdt_count_valid <= 1'b1;
          vdt_count_reason <= count_hot;
        end
        3: begin
          vdt_count_valid <= 1'b1;
          vdt_count_reason <= vdt_count_reason + 8'd37;
        end
        default: ;
      endcase
    end
  end

  // event alarms from sur_vdt: random in the random scenario, one at a time in the directed one
  int          alarm_percent = 0;
  bit          alarm_request = 0;
  logic [7:0]  alarm_request_code;
  bit          alarm_request_drop;

  always @(posedge clk) begin
    vdt_alarm_valid <= 1'b0;
    vdt_alarm_code  <= 8'($urandom);
    if (rst_n && alarm_request) begin
      vdt_alarm_valid <= 1'b1;
      vdt_alarm_code  <= alarm_request_code;
      alarm_request   <= 0;
    end else if (rst_n && $urandom_range(0, 99) < alarm_percent) begin
      vdt_alarm_valid <= 1'b1;
      vdt_alarm_code  <= ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'($urandom_range(8'h3E, 8'h4A));
    end
  end

  // ECC reports: 0 off, 1 sparse, 2 bursts from all six units in one cycle
  int ecc_mode = 0;
  int burst_left = 0;
  int double_percent = 30;

  function automatic logic [3:0] table_of(int u);
    if ($urandom_range(0, 3) == 0)
      return 4'($urandom_range(0, 13));
    case (u)
      MAP: return 4'($urandom_range(0, 4) == 4 ? SUR_TID_LOCK : $urandom_range(0, 2));
      ARI: return SUR_TID_SYMBOL;
      WOT: return ($urandom_range(0, 1) == 0) ? SUR_TID_ORDER : SUR_TID_INDEX;
      WSH: return ($urandom_range(0, 1) == 0) ? SUR_TID_WASH : SUR_TID_WASH_LOC;
      THR: return SUR_TID_BUCKET;
      default: return ($urandom_range(0, 1) == 0) ? SUR_TID_EXPOSURE : SUR_TID_POSITION;
    endcase
  endfunction

  bit          ecc_request = 0;
  int          ecc_request_unit;
  logic [3:0]  ecc_request_table;
  logic        ecc_request_double;
  logic [15:0] ecc_request_addr;

  always @(posedge clk) begin
    unit_ecc_valid <= '0;
    vdt_ntc_drop <= 1'b0;
    if (rst_n && ecc_request) begin
      unit_ecc_valid[ecc_request_unit] <= 1'b1;
      unit_ecc_double[ecc_request_unit] <= ecc_request_double;
      unit_ecc_table[ecc_request_unit] <= ecc_request_table;
      unit_ecc_addr[ecc_request_unit] <= ecc_request_addr;
      ecc_request = 0;
    end else if (rst_n && ecc_mode != 0) begin
      automatic logic [UNITS-1:0] valid = '0;
      if (ecc_mode == 1) begin
        for (int u = 0; u < UNITS; u++)
          valid[u] = ($urandom_range(0, 49) == 0);
      end else if (burst_left > 0) begin
        valid = ($urandom_range(0, 2) == 0) ? '1 : UNITS'($urandom);
        burst_left--;
      end else if ($urandom_range(0, 39) == 0) begin
        valid = '1;
        burst_left = $urandom_range(0, 4);
      end
      unit_ecc_valid <= valid;
      for (int u = 0; u < UNITS; u++) begin
        unit_ecc_double[u] <= ($urandom_range(0, 99) < double_percent);
        unit_ecc_table[u] <= table_of(u);
        unit_ecc_addr[u] <= 16'($urandom);
      end
      vdt_ntc_drop <= ($urandom_range(0, 199) == 0);
    end
    if (rst_n && alarm_request && alarm_request_drop)
      vdt_ntc_drop <= 1'b1;
  end

  // Scrub laps of the six units: random at lap_percent, or the units in
  // lap_request in one cycle
  int               lap_percent = 0;
  logic [UNITS-1:0] lap_request = '0;

  always @(posedge clk) begin
    unit_scrub_lap <= '0;
    if (rst_n && lap_request != '0) begin
      unit_scrub_lap <= lap_request;
      lap_request = '0;
    end else if (rst_n) begin
      for (int u = 0; u < UNITS; u++)
        unit_scrub_lap[u] <= ($urandom_range(0, 99) < lap_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios

  task automatic read_everything();
    foreach (plain_regs[n])
      read_only(plain_regs[n]);
    for (int n = 0; n < 16; n++)
      read_only(SUR_REG_SEQ_EXPECT + 16'(4 * n));
    for (int n = 0; n < 16; n++)
      read_only(SUR_REG_TBL_DATA + 16'(4 * n));
    for (int n = 0; n < 256; n++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * n));
    foreach (unmapped_regs[n])
      read_only(unmapped_regs[n] | 16'($urandom_range(0, 3)));
  endtask

  // Reset values while the init sweep runs, and a command that waits for it
  task automatic reset_values();
    logic [31:0] data;
    logic [1:0] resp;
    read_everything();
    axi_read(SUR_REG_STATUS, data, resp);
    if (data[SUR_STATUS_INIT_DONE])
      fail("init sweep ended before the reset-value reads; raise init_cycles");
    axi_write(SUR_REG_TBL_ADDR, 32'd42);
    axi_write(SUR_REG_TBL_DATA, 32'h1234_5678);
    axi_write(SUR_REG_TBL_CMD, {23'd0, 1'b1, 4'd0, SUR_TID_ACCOUNT});
    while (cycle + 40 < init_cycles) begin
      axi_read(SUR_REG_TBL_STATUS, data, resp);
      if (!data[SUR_TBL_ST_BUSY])
        fail("command finished before the init sweep ended");
    end
    init_end_access();
    wait_command();
  endtask

  task automatic wait_command();
    logic [31:0] data;
    logic [1:0] resp;
    do
      axi_read(SUR_REG_TBL_STATUS, data, resp);
    while (data[SUR_TBL_ST_BUSY]);
  endtask

  // LOCATE commands: the launch with the account, delta and symbol, each
  // outcome of sur_exp in TBL_STATUS, TBL_DATA kept, and refused reads
  task automatic locate_commands();
    logic [31:0] data;
    logic [1:0] resp;
    int outcomes [$] = '{0, 1, 2, 4, 3, 5};
    foreach (outcomes[n]) begin
      logic [15:0] account = 16'($urandom_range(0, SUR_ACCOUNTS - 1));
      logic [47:0] delta = {$urandom, $urandom};
      logic [15:0] symbol = 16'($urandom);
      logic [31:0] kept = $urandom;
      bit launched = 0;
      forced_status = outcomes[n];
      axi_write(SUR_REG_TBL_ADDR, {16'd0, account});
      axi_write(SUR_REG_TBL_DATA, delta[31:0]);
      axi_write(SUR_REG_TBL_DATA + 16'd4, {kept[15:0], delta[47:32]});
      axi_write(SUR_REG_TBL_DATA + 16'd60, {16'd0, symbol});
      axi_write(SUR_REG_TBL_CMD, {23'd0, 1'b1, 4'd0, SUR_TID_LOCATE}, 4'hF, 0);
      fork
        repeat (40) begin
          @(negedge clk);
          if (csr_ctl_req && !launched) begin
            launched = 1;
            if (csr_ctl_kind !== SUR_OP_CTL_LOCATE || csr_ctl_table !== SUR_TID_LOCATE || csr_ctl_write !== 1'b1 ||
                csr_ctl_addr[15:0] !== account || csr_ctl_data[SUR_LC_DELTA +: 48] !== delta ||
                csr_ctl_data[SUR_PW_SYMBOL +: 16] !== symbol)
              fail($sformatf("LOCATE launched as kind %0d table %0d address %h delta %h symbol %h", csr_ctl_kind,
                             csr_ctl_table, csr_ctl_addr, csr_ctl_data[SUR_LC_DELTA +: 48],
                             csr_ctl_data[SUR_PW_SYMBOL +: 16]));
          end
        end
        flush_writes();
      join
      wait_command();
      axi_read(SUR_REG_TBL_STATUS, data, resp);
      if (!launched || data[4:0] !== {1'b0, 4'(outcomes[n]), 1'b0})
        fail($sformatf("LOCATE with outcome %04b: launched %b, TBL_STATUS %05b", 4'(outcomes[n]), launched,
                       data[4:0]));
      axi_read(SUR_REG_TBL_DATA + 16'd4, data, resp);
      if (data !== {kept[15:0], delta[47:32]})
        fail($sformatf("TBL_DATA[1] %h after a LOCATE command, written %h", data, {kept[15:0], delta[47:32]}));
    end
    forced_status = -1;

    // a read of the write-only table never launches
    for (int n = 0; n < 2; n++) begin
      axi_write(SUR_REG_TBL_ADDR, {16'd0, 16'(n == 0 ? 7 : SUR_ACCOUNTS)});
      axi_write(SUR_REG_TBL_CMD, {23'd0, 1'b0, 4'd0, SUR_TID_LOCATE}, 4'hF, 0);
      flush_writes();
      idle(2);
      if (csr_ctl_req)
        fail("LOCATE read launched");
      axi_read(SUR_REG_TBL_STATUS, data, resp);
      if (data[4:0] !== 5'b10000)
        fail($sformatf("LOCATE read: TBL_STATUS %05b, want BAD_CMD alone", data[4:0]));
    end
  endtask

  // The counters of the reasons added in 1.1, and VERSION 1.1
  task automatic locate_counters();
    logic [31:0] data;
    logic [1:0] resp;
    axi_read(SUR_REG_VERSION, data, resp);
    if (data !== 32'h0001_0100)
      fail($sformatf("VERSION %h, want 00010100", data));
    foreach (rank_moved[n]) begin
      axi_write(SUR_REG_REASON_COUNT + 16'(4 * rank_moved[n]), 32'd0);
      flush_writes();
      count_hot = rank_moved[n];
      count_mode = 2;
      idle(25);
      count_mode = 0;
      idle(8);
      axi_read(SUR_REG_REASON_COUNT + 16'(4 * rank_moved[n]), data, resp);
      if (data < 25)
        fail($sformatf("REASON_COUNT[%h] %0d after 25 counts", rank_moved[n], data));
    end
  endtask

  // Every register written with random data and read back, partial strobes,
  // W1C, WC and unmapped offsets
  task automatic access_types();
    for (int round = 0; round < 6; round++) begin
      foreach (plain_regs[n])
        if (plain_regs[n] != SUR_REG_TBL_CMD)
          axi_write(plain_regs[n], $urandom, ($urandom_range(0, 4) == 0) ? 4'($urandom) : 4'hF,
                    $urandom_range(0, 1));
      for (int n = 0; n < 16; n++)
        axi_write(SUR_REG_SEQ_EXPECT + 16'(4 * n), $urandom, 4'hF, $urandom_range(0, 1));
      for (int n = 0; n < 16; n++)
        axi_write(SUR_REG_TBL_DATA + 16'(4 * n), $urandom, 4'hF, $urandom_range(0, 1));
      foreach (unmapped_regs[n])
        axi_write(unmapped_regs[n], $urandom, ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom),
                  $urandom_range(0, 1));
      flush_writes();
      read_everything();
    end
  endtask

  // Every table id, read and write, at the last address of its full-size
  // depth and the first one past it
  task automatic table_edges();
    int depth [16];
    depth = '{default: 0};
    depth[SUR_TID_ACCOUNT] = SUR_ACCOUNTS;
    depth[SUR_TID_LIMIT] = SUR_LIMITS;
    depth[SUR_TID_GROUP] = SUR_GROUPS;
    depth[SUR_TID_SYMBOL] = SUR_SYMBOLS;
    depth[SUR_TID_LOCK] = SUR_ACCOUNTS;
    depth[SUR_TID_EXPOSURE] = SUR_ACCOUNTS;
    depth[SUR_TID_POSITION] = SUR_ACCOUNTS;
    depth[SUR_TID_ORDER] = SUR_ORDERS;
    depth[SUR_TID_WASH] = SUR_WASH_SETS;
    depth[SUR_TID_INDEX] = SUR_INDEX_SETS;
    depth[SUR_TID_BUCKET] = SUR_ACCOUNTS;
    depth[SUR_TID_EXECID] = SUR_EXECID_SETS;
    depth[SUR_TID_LOCATE] = SUR_ACCOUNTS;
    for (int table_id = 0; table_id < 16; table_id++) begin
      for (int pick = 0; pick < 6; pick++) begin
        logic [15:0] addr;
        case (pick % 3)
          0: addr = 16'(depth[table_id] - 1);
          1: addr = 16'(depth[table_id]);
          default: addr = 16'hFFFF;
        endcase
        if ((table_id == SUR_TID_WASH || table_id == SUR_TID_INDEX) && pick >= 3)
          addr[15] = 1'b1;
        axi_write(SUR_REG_TBL_ADDR, {16'd0, addr});
        axi_write(SUR_REG_TBL_CMD, {23'd0, 1'(pick < 3), 4'd0, 4'(table_id)});
        wait_command();
        read_only(SUR_REG_TBL_STATUS);
      end
    end
  endtask

  // Table commands against the stubs, with writes while busy
  task automatic table_commands(int commands);
    logic [31:0] data;
    logic [1:0] resp;
    for (int n = 0; n < commands; n++) begin
      int pick = $urandom_range(0, 19);
      logic [3:0] table_id = (pick < 2) ? 4'($urandom) : (pick < 5) ? SUR_TID_WASH :
                             (pick < 7) ? SUR_TID_LOCATE : 4'($urandom_range(0, 12));
      logic write = $urandom_range(0, 1);
      logic [15:0] addr = ($urandom_range(0, 5) == 0) ? 16'($urandom) : 16'($urandom_range(0, 4095));
      if (table_id == SUR_TID_WASH && $urandom_range(0, 1) == 0)
        addr[15] = 1'b1;
      axi_write(SUR_REG_TBL_ADDR, {16'($urandom), addr});
      for (int w = 0; w < 16; w++)
        if ($urandom_range(0, 1) == 0)
          axi_write(SUR_REG_TBL_DATA + 16'(4 * w), $urandom, 4'hF, $urandom_range(0, 1));
      axi_write(SUR_REG_TBL_CMD, {23'($urandom), write, 4'($urandom), table_id},
                ($urandom_range(0, 9) == 0) ? 4'b0111 : 4'hF);
      while ($urandom_range(0, 2) != 0) begin
        case ($urandom_range(0, 5))
          0: axi_write(SUR_REG_TBL_CMD, {23'd0, 1'($urandom), 4'd0, 4'($urandom_range(0, 13))});
          1: axi_write(SUR_REG_TBL_DATA + 16'(4 * $urandom_range(0, 15)), $urandom);
          2: axi_write(SUR_REG_TBL_ADDR, $urandom);
          3: read_only(SUR_REG_STATUS);
          4: read_only(SUR_REG_TBL_DATA + 16'(4 * $urandom_range(0, 15)));
          default: read_only(SUR_REG_TBL_CMD);
        endcase
      end
      wait_command();
      for (int w = 0; w < 16; w++)
        if ($urandom_range(0, 3) == 0)
          read_only(SUR_REG_TBL_DATA + 16'(4 * w));
      axi_read(SUR_REG_TBL_STATUS, data, resp);
    end
  endtask

  task automatic set_deposit(int kind, logic [7:0] reason, logic [31:0] value);
    @(posedge clk);
    #1;
    case (kind)
      0: dut.u_ecc.singles_q = value;
      1: dut.u_ecc.doubles_q = value;
      2: dut.u_ecc.drops_q = value;
      4: dut.scrub_passes = value;
      5: dut.u_count.alarm_counts[reason[2:0]] = value;
      default: ;
    endcase
    deposit_pending = 1;
    deposit_cycle = cycle;
    deposit_kind = kind;
    deposit_reason = reason;
    deposit_value = value;
    @(posedge clk);
  endtask

  // A verdict counter written behind the register file's back
  task automatic set_reason_count(logic [7:0] reason, logic [31:0] value);
    @(posedge clk);
    #1;
    dut.u_count.verdict_counts[reason[5:0]] = value;
    deposit_pending = 1;
    deposit_cycle = cycle;
    deposit_kind = 3;
    deposit_reason = reason;
    deposit_value = value;
    @(posedge clk);
  endtask

  // One counter counted in every cycle while software reads and clears it
  task automatic hot_counter(int operations);
    count_hot = 8'($urandom);
    count_mode = 2;
    fork
      begin
        for (int n = 0; n < operations; n++)
          read_only(SUR_REG_REASON_COUNT + 16'(4 * count_hot));
      end
      begin
        for (int n = 0; n < operations / 4; n++) begin
          idle($urandom_range(0, 20));
          axi_write(SUR_REG_REASON_COUNT + 16'(4 * count_hot), $urandom, 4'hF, $urandom_range(0, 1));
        end
      end
    join
    count_mode = 0;
    flush_writes();
    idle(8);
    read_only(SUR_REG_REASON_COUNT + 16'(4 * count_hot));
  endtask

  task automatic reason_counters();
    hot_counter(400);

    // random reasons, reads and clears of any counter
    count_mode = 1;
    for (int percent = 20; percent <= 100; percent += 40) begin
      count_percent = percent;
      fork
        for (int n = 0; n < 300; n++)
          read_only(SUR_REG_REASON_COUNT + 16'(4 * (($urandom_range(0, 1) == 0) ? count_hot
                                                                               : 8'($urandom))));
        for (int n = 0; n < 80; n++)
          axi_write(SUR_REG_REASON_COUNT + 16'(4 * (($urandom_range(0, 1) == 0) ? count_hot
                                                                               : 8'($urandom))),
                    $urandom, 4'hF, $urandom_range(0, 1));
      join
    end
    count_mode = 0;
    flush_writes();

    // a new counter in every cycle, then everything read
    count_mode = 3;
    idle(600);
    count_mode = 0;
    idle(30);
    for (int n = 0; n < 256; n++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * n));

    // saturation
    idle(10);
    set_reason_count(8'h22, 32'hFFFF_FFFF);
    set_reason_count(8'h23, 32'hFFFF_FFFE);
    set_reason_count(8'h24, 32'hFFFF_FFFD);
    count_percent = 100;
    count_mode = 2;
    for (int n = 0; n < 3; n++) begin
      count_hot = 8'h22 + 8'(n);
      idle(8);
      read_only(SUR_REG_REASON_COUNT + 16'(4 * count_hot));
    end
    count_mode = 0;
    idle(8);
    for (int n = 0; n < 3; n++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * (8'h22 + 8'(n))));
    for (int n = 0; n < 3; n++)
      axi_write(SUR_REG_REASON_COUNT + 16'(4 * (8'h22 + 8'(n))), 32'd0);
    for (int n = 0; n < 3; n++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * (8'h22 + 8'(n))));
  endtask

  // ECC bursts with reads, W1C, clears and capture of the first error
  task automatic ecc_reports();
    axi_write(SUR_REG_IRQ_ENABLE, 32'hF);
    ecc_mode = 2;
    for (int round = 0; round < 3; round++) begin
      double_percent = (round == 0) ? 30 : (round == 1) ? 5 : 90;
      fork
        for (int n = 0; n < 400; n++) begin
          case ($urandom_range(0, 7))
            0: read_only(SUR_REG_ECC_SINGLES);
            1: read_only(SUR_REG_ECC_DOUBLES);
            2: read_only(SUR_REG_NOTICE_DROPS);
            3: read_only(SUR_REG_ERR_INFO);
            4: read_only(SUR_REG_ERR_ADDR);
            5: read_only(SUR_REG_IRQ_STATUS);
            default: read_only(SUR_REG_STAMP);
          endcase
        end
        for (int n = 0; n < 150; n++) begin
          idle($urandom_range(0, 10));
          case ($urandom_range(0, 5))
            0: axi_write(SUR_REG_ERR_INFO, $urandom, 4'hF, $urandom_range(0, 1));
            1: axi_write(SUR_REG_ECC_SINGLES, $urandom, 4'hF, $urandom_range(0, 1));
            2: axi_write(SUR_REG_ECC_DOUBLES, $urandom, 4'hF, $urandom_range(0, 1));
            3: axi_write(SUR_REG_NOTICE_DROPS, $urandom, 4'hF, $urandom_range(0, 1));
            4: axi_write(SUR_REG_IRQ_STATUS, $urandom, 4'hF, $urandom_range(0, 1));
            default: axi_write(SUR_REG_IRQ_ENABLE, $urandom, 4'hF, $urandom_range(0, 1));
          endcase
        end
      join
    end
    ecc_mode = 0;
    flush_writes();
    idle(40);

    // saturation
    set_deposit(0, 8'd0, 32'hFFFF_FFFD);
    set_deposit(1, 8'd0, 32'hFFFF_FFFE);
    set_deposit(2, 8'd0, 32'hFFFF_FFFC);
    ecc_mode = 2;
    double_percent = 50;
    idle(300);
    ecc_mode = 0;
    idle(40);
    read_only(SUR_REG_ECC_SINGLES);
    read_only(SUR_REG_ECC_DOUBLES);
    read_only(SUR_REG_NOTICE_DROPS);
    axi_write(SUR_REG_ECC_SINGLES, 32'd0);
    axi_write(SUR_REG_ECC_DOUBLES, 32'd0);
    axi_write(SUR_REG_NOTICE_DROPS, 32'd0);
    read_everything();
  endtask

  // One alarm pulse for every code around the event range, alone or dropped at a full
  // notice queue, with IRQ_STATUS and NOTICE_DROPS read after each and ALARM cleared
  task automatic event_alarms();
    logic [31:0] data;
    logic [31:0] drops;
    logic [1:0]  resp;
    axi_write(SUR_REG_IRQ_ENABLE, 32'd1 << SUR_IRQ_ALARM);
    axi_write(SUR_REG_NOTICE_DROPS, 32'd0);
    axi_write(SUR_REG_IRQ_STATUS, 32'hF);
    flush_writes();
    for (int code = 8'h3E; code <= 8'h4A; code++) begin
      for (int dropped = 0; dropped < 2; dropped++) begin
        alarm_request_code = 8'(code);
        alarm_request_drop = dropped[0];
        alarm_request = 1;
        idle(6);
        axi_read(SUR_REG_IRQ_STATUS, data, resp);
        if (data[SUR_IRQ_ALARM] !== (code >= 8'h40 && code <= 8'h47))
          fail($sformatf("IRQ_STATUS.ALARM %b after alarm code %h", data[SUR_IRQ_ALARM], code));
        if (data[SUR_IRQ_NOTICE_DROP] !== dropped[0])
          fail($sformatf("IRQ_STATUS.NOTICE_DROP %b after a %s alarm", data[SUR_IRQ_NOTICE_DROP],
                         dropped ? "dropped" : "queued"));
        if (irq !== (code >= 8'h40 && code <= 8'h47))
          fail($sformatf("irq %b after alarm code %h", irq, code));
        axi_read(SUR_REG_NOTICE_DROPS, drops, resp);
        if (drops !== dropped)
          fail($sformatf("NOTICE_DROPS %0d after a %s alarm", drops, dropped ? "dropped" : "queued"));
        axi_write(SUR_REG_IRQ_STATUS, 32'hF);
        axi_write(SUR_REG_NOTICE_DROPS, 32'd0);
        flush_writes();
        idle(4);
      end
    end

    // an alarm in the cycle of the clear stays set
    for (int n = 0; n < 40; n++) begin
      alarm_percent = 30;
      axi_write(SUR_REG_IRQ_STATUS, 32'hF, 4'hF, $urandom_range(0, 1));
      read_only(SUR_REG_IRQ_STATUS);
    end
    alarm_percent = 0;
    flush_writes();
    idle(10);
    read_only(SUR_REG_IRQ_STATUS);
  endtask

  // A write and a read offered together from the current cycle on, as in the
  // first cycle after a reset. Both are answered, and the read's response is
  // handed back.
  task automatic access_together(logic [15:0] write_addr, logic [31:0] write_data, logic [15:0] read_addr,
                                 output response_t got);
    write_t w;
    int unsigned written = writes_answered;
    int unsigned read = reads_answered;
    w.addr = write_addr;
    w.data = write_data;
    w.strb = 4'hF;
    writes_issued.push_back(w);
    writes_started++;
    read_lock.get(1);
    write_lock.get(1);
    awvalid <= 1'b1;
    awaddr <= w.addr;
    wvalid <= 1'b1;
    wdata <= w.data;
    wstrb <= w.strb;
    arvalid <= 1'b1;
    araddr <= read_addr;
    last_read_addr <= read_addr;
    fork
      begin
        @(negedge clk);
        while (!awready)
          @(negedge clk);
        @(posedge clk);
        awvalid <= 1'b0;
      end
      begin
        @(negedge clk);
        while (!wready)
          @(negedge clk);
        @(posedge clk);
        wvalid <= 1'b0;
      end
      begin
        @(negedge clk);
        while (!arready)
          @(negedge clk);
        @(posedge clk);
        arvalid <= 1'b0;
      end
    join
    write_lock.put(1);
    while (reads_answered == read || writes_answered == written)
      @(posedge clk);
    got = read_results.pop_front();
    read_lock.put(1);
  endtask

  // Register access in the first cycle after reset: a write and a read are
  // valid from the first edge with the reset high, and both are answered.
  task automatic first_cycle_access();
    response_t got;
    logic [31:0] value = $urandom;
    rst_n <= 1'b1;
    access_together(SUR_REG_THR_ACCT, value, SUR_REG_ID, got);
    if (got.data !== SUR_ID_VALUE || got.resp !== OKAY)
      fail($sformatf("first read after reset gave %h/%b", got.data, got.resp));
    read_only(SUR_REG_THR_ACCT);
  endtask

  // The same in the first cycle with INIT_DONE set, while the command written
  // during the sweep is still busy: TBL_ADDR is taken at once, and STATUS
  // shows the sweep ended.
  task automatic init_end_access();
    response_t got;
    logic [31:0] data;
    logic [1:0] resp;
    wait (evt_init_done === 1'b1);
    access_together(SUR_REG_TBL_ADDR, 32'h0000_0BEE, SUR_REG_STATUS, got);
    if (got.data[SUR_STATUS_INIT_DONE] !== 1'b1 || got.resp !== OKAY)
      fail($sformatf("STATUS read in the first cycle after the sweep gave %h/%b", got.data, got.resp));
    axi_read(SUR_REG_TBL_ADDR, data, resp);
    if (data !== 32'h0000_0BEE)
      fail($sformatf("TBL_ADDR written in the first cycle after the sweep reads %h", data));
  endtask

  // The new command decode, each case with its expected kind and refusal
  // written out
  typedef struct {
    logic [3:0]  table_id;
    logic        write;
    logic [15:0] addr;
    bit          bad;
    logic [4:0]  kind;
  } decode_t;

  task automatic command_decode();
    decode_t cases [$] = '{
      '{SUR_TID_EXPOSURE, 1, 16'd16383, 0, SUR_OP_CTL_EXP_WRITE},
      '{SUR_TID_EXPOSURE, 1, 16'd16384, 1, SUR_OP_NONE},
      '{SUR_TID_EXPOSURE, 0, 16'd5, 0, SUR_OP_CTL_EXP_READ},
      '{SUR_TID_POSITION, 1, 16'd7, 0, SUR_OP_CTL_POS_WRITE},
      '{SUR_TID_POSITION, 1, 16'hFFFF, 1, SUR_OP_NONE},
      '{SUR_TID_POSITION, 0, 16'd7, 0, SUR_OP_CTL_POS_READ},
      '{SUR_TID_ORDER, 1, 16'd32767, 0, SUR_OP_CTL_ORDER_RETIRE},
      '{SUR_TID_ORDER, 1, 16'd32768, 1, SUR_OP_NONE},
      '{SUR_TID_ORDER, 0, 16'd1, 0, SUR_OP_CTL_ORDER_READ},
      '{SUR_TID_INDEX, 1, 16'h1FFF, 0, SUR_OP_CTL_CLEAR},
      '{SUR_TID_INDEX, 1, 16'h9FFF, 0, SUR_OP_CTL_CLEAR},
      '{SUR_TID_INDEX, 1, 16'h2000, 1, SUR_OP_NONE},
      '{SUR_TID_INDEX, 1, 16'hC000, 1, SUR_OP_NONE},
      '{SUR_TID_INDEX, 0, 16'h0001, 1, SUR_OP_NONE},
      '{SUR_TID_FREE, 1, 16'h0001, 1, SUR_OP_NONE},
      '{SUR_TID_FREE, 0, 16'h0001, 1, SUR_OP_NONE},
      '{SUR_TID_WASH, 1, 16'h8FFF, 0, SUR_OP_CTL_CLEAR},
      '{SUR_TID_WASH, 1, 16'h1000, 1, SUR_OP_NONE},
      '{SUR_TID_WASH, 0, 16'h0FFF, 0, SUR_OP_CTL_WASH_READ},
      '{SUR_TID_BUCKET, 1, 16'd16383, 0, SUR_OP_CTL_CLEAR},
      '{SUR_TID_BUCKET, 1, 16'd16384, 1, SUR_OP_NONE},
      '{SUR_TID_BUCKET, 0, 16'd3, 1, SUR_OP_NONE},
      '{SUR_TID_EXECID, 1, 16'd2047, 0, SUR_OP_CTL_CLEAR},
      '{SUR_TID_EXECID, 1, 16'd2048, 1, SUR_OP_NONE},
      '{SUR_TID_EXECID, 0, 16'd3, 1, SUR_OP_NONE},
      '{SUR_TID_WASH_LOC, 1, 16'd3, 1, SUR_OP_NONE},
      '{SUR_TID_WASH_LOC, 0, 16'd3, 1, SUR_OP_NONE},
      '{SUR_TID_LOCATE, 1, 16'd16383, 0, SUR_OP_CTL_LOCATE},
      '{SUR_TID_LOCATE, 1, 16'd16384, 1, SUR_OP_NONE},
      '{SUR_TID_LOCATE, 1, 16'hFFFF, 1, SUR_OP_NONE},
      '{SUR_TID_LOCATE, 0, 16'd7, 1, SUR_OP_NONE}
    };
    logic [31:0] data;
    logic [1:0] resp;
    foreach (cases[n]) begin
      decode_t c = cases[n];
      bit launched = 0;
      axi_write(SUR_REG_TBL_ADDR, {16'd0, c.addr});
      axi_write(SUR_REG_TBL_CMD, {23'd0, c.write, 4'd0, c.table_id}, 4'hF, 0);
      fork
        begin
          // the command shows its kind while it waits for the arbiter
          repeat (40) begin
            @(negedge clk);
            if (csr_ctl_req && !launched) begin
              launched = 1;
              if (csr_ctl_kind !== c.kind || csr_ctl_table !== c.table_id || csr_ctl_write !== c.write)
                fail($sformatf("table %0d write %b: kind %0d, want %0d", c.table_id, c.write,
                               csr_ctl_kind, c.kind));
            end
          end
        end
        flush_writes();
      join
      wait_command();
      axi_read(SUR_REG_TBL_STATUS, data, resp);
      if (c.bad && (launched || !data[SUR_TBL_ST_BAD_CMD]))
        fail($sformatf("table %0d write %b address %h: launched %b, BAD_CMD %b, want a refusal",
                       c.table_id, c.write, c.addr, launched, data[SUR_TBL_ST_BAD_CMD]));
      if (!c.bad && !launched)
        fail($sformatf("table %0d write %b address %h never launched", c.table_id, c.write, c.addr));
    end
  endtask

  // Writes while a POSITION read or write is busy, before its ack and between
  // ack and done. As the specification has it (sections Table commands and
  // Requests that meet), TBL_CMD answers SLVERR, TBL_ADDR is taken at once,
  // TBL_DATA is taken at once beside a write and refused with SLVERR beside a
  // read, and the command runs with the address and record of its TBL_CMD
  // write.
  task automatic busy_writes();
    logic [31:0] data;
    logic [1:0] resp;
    for (int round = 0; round < 4; round++) begin
      logic write = round[0];
      bit acked = round[1];
      logic [15:0] addr_before = 16'd200 + 16'(round);
      logic [15:0] addr_after = 16'h0F00 + 16'(round);
      logic [31:0] first_before = 32'hA5A5_0000 + round;
      logic [31:0] last_before = 32'h0000_0070 + round;
      logic [31:0] first_after = 32'h5A5A_0000 + round;
      logic [31:0] last_after = 32'h0000_0E00 + round;
      logic [31:0] want_first;
      logic [31:0] want_last;

      axi_write(SUR_REG_TBL_ADDR, {16'd0, addr_before});
      axi_write(SUR_REG_TBL_DATA, first_before);
      axi_write(SUR_REG_TBL_DATA + 16'd60, last_before);
      ack_hold = !acked;
      done_hold = 1;
      axi_write(SUR_REG_TBL_CMD, {23'd0, write, 4'd0, SUR_TID_POSITION});
      if (acked) begin
        while (csr_ctl_req)
          @(posedge clk);
      end
      idle(4);

      axi_write(SUR_REG_TBL_CMD, {23'd0, !write, 4'd0, SUR_TID_ACCOUNT});
      if (last_bresp !== SLVERR)
        fail($sformatf("round %0d: TBL_CMD while busy answered %b", round, last_bresp));
      axi_write(SUR_REG_TBL_ADDR, {16'd0, addr_after});
      if (last_bresp !== OKAY)
        fail($sformatf("round %0d: TBL_ADDR while busy answered %b", round, last_bresp));
      axi_write(SUR_REG_TBL_DATA, first_after);
      if (last_bresp !== (write ? OKAY : SLVERR))
        fail($sformatf("round %0d: TBL_DATA beside a %s answered %b", round, write ? "write" : "read",
                       last_bresp));
      axi_write(SUR_REG_TBL_DATA + 16'd60, last_after, 4'hF, 0);
      flush_writes();

      axi_read(SUR_REG_TBL_ADDR, data, resp);
      if (data !== {16'd0, addr_after})
        fail($sformatf("round %0d: TBL_ADDR reads %h while busy", round, data));
      axi_read(SUR_REG_TBL_DATA, data, resp);
      if (data !== (write ? first_after : first_before))
        fail($sformatf("round %0d: TBL_DATA reads %h while busy", round, data));
      axi_read(SUR_REG_TBL_CMD, data, resp);
      if (data !== {23'd0, write, 4'd0, SUR_TID_POSITION})
        fail($sformatf("round %0d: TBL_CMD reads %h after a refused write", round, data));
      axi_read(SUR_REG_TBL_STATUS, data, resp);
      if (!data[SUR_TBL_ST_BUSY])
        fail($sformatf("round %0d: the command ended while held", round));
      if (csr_ctl_addr !== addr_before || csr_ctl_data[31:0] !== first_before
          || csr_ctl_data[511:480] !== last_before || csr_ctl_write !== write)
        fail($sformatf("round %0d: the command shows address %h, data %h..%h", round, csr_ctl_addr,
                       csr_ctl_data[511:480], csr_ctl_data[31:0]));

      ack_hold = 0;
      done_hold = 0;
      wait_command();
      want_first = write ? first_after : unit_rdata[EXP][31:0];
      want_last = write ? last_after : unit_rdata[EXP][511:480];
      axi_read(SUR_REG_TBL_DATA, data, resp);
      if (data !== want_first)
        fail($sformatf("round %0d: TBL_DATA word 0 reads %h after the command, want %h", round, data, want_first));
      axi_read(SUR_REG_TBL_DATA + 16'd60, data, resp);
      if (data !== want_last)
        fail($sformatf("round %0d: TBL_DATA word 15 reads %h after the command, want %h", round, data, want_last));
      axi_read(SUR_REG_TBL_ADDR, data, resp);
      if (data !== {16'd0, addr_after})
        fail($sformatf("round %0d: TBL_ADDR reads %h after the command", round, data));
    end
  endtask

  // A new reason counted in every cycle, then one reason in every cycle, with
  // reads and clears of the verdict counters and the master always ready. A
  // queue in front of the counters would never drain under the first.
  task automatic counters_under_load();
    ready_always = 1;
    max_gap = 1;
    for (int mode = 3; mode >= 2; mode--) begin
      count_hot = 8'($urandom_range(0, 63));
      count_mode = mode;
      fork
        for (int n = 0; n < 300; n++)
          read_only(SUR_REG_REASON_COUNT + 16'(4 * (($urandom_range(0, 3) == 0) ? count_hot
                                                                               : $urandom_range(0, 63))));
        for (int n = 0; n < 120; n++)
          axi_write(SUR_REG_REASON_COUNT + 16'(4 * (($urandom_range(0, 3) == 0) ? count_hot
                                                                               : $urandom_range(0, 63))),
                    $urandom, 4'hF, $urandom_range(0, 1));
      join
      count_mode = 0;
      flush_writes();
    end
    ready_always = 0;
    max_gap = 3;
    idle(4);
    for (int n = 0; n < 64; n++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * n));
  endtask

  task automatic read_passes(logic [31:0] want);
    logic [31:0] data;
    logic [1:0] resp;
    idle(3);
    axi_read(SUR_REG_SCRUB_PASSES, data, resp);
    if (data !== want)
      fail($sformatf("SCRUB_PASSES %0d, want %0d", data, want));
  endtask

  // Scrub enable and the pass counter: laps together, one unit at a time,
  // repeats of one unit, random laps with clears, saturation
  task automatic scrub_passes();
    logic [31:0] data;
    logic [1:0] resp;
    axi_write(SUR_REG_CTRL, 32'd1 << SUR_CTRL_SCRUB_EN);
    idle(2);
    if (csr_scrub_en !== 1'b1)
      fail("CTRL.SCRUB_EN set, csr_scrub_en low");
    axi_write(SUR_REG_SCRUB_PASSES, 32'd0);
    flush_writes();
    read_passes(0);

    lap_request = '1;
    read_passes(1);

    for (int u = 0; u < UNITS; u++) begin
      read_passes(1);
      lap_request = UNITS'(1) << u;
      idle($urandom_range(2, 5));
      if (u < UNITS - 1) begin
        lap_request = UNITS'(1) << u;
        idle(2);
      end
    end
    read_passes(2);

    for (int n = 0; n < 5; n++) begin
      lap_request = 6'b011111;
      idle(2);
    end
    read_passes(2);
    lap_request = 6'b100000;
    read_passes(3);

    lap_percent = 40;
    fork
      for (int n = 0; n < 100; n++)
        read_only(SUR_REG_SCRUB_PASSES);
      for (int n = 0; n < 20; n++) begin
        idle($urandom_range(0, 20));
        axi_write(SUR_REG_SCRUB_PASSES, $urandom, 4'hF, $urandom_range(0, 1));
      end
    join
    lap_percent = 0;
    flush_writes();

    set_deposit(4, 8'd0, 32'hFFFF_FFFE);
    for (int n = 0; n < 3; n++) begin
      lap_request = '1;
      idle(2);
    end
    read_passes(32'hFFFF_FFFF);
    axi_write(SUR_REG_SCRUB_PASSES, 32'd0);
    read_passes(0);

    axi_write(SUR_REG_CTRL, 32'd0);
    idle(2);
    if (csr_scrub_en !== 1'b0)
      fail("CTRL.SCRUB_EN cleared, csr_scrub_en high");
    axi_read(SUR_REG_CTRL, data, resp);
  endtask

  // REASON_COUNT of the alarm codes, random alarms with reads and clears,
  // and saturation
  task automatic alarm_counters();
    logic [31:0] data;
    logic [1:0] resp;
    for (int code = 8'h40; code <= 8'h47; code++)
      axi_write(SUR_REG_REASON_COUNT + 16'(4 * code), 32'd0);
    flush_writes();
    for (int code = 8'h3E; code <= 8'h4A; code++) begin
      alarm_request_code = 8'(code);
      alarm_request_drop = code[0];
      alarm_request = 1;
      idle(4);
      axi_read(SUR_REG_REASON_COUNT + 16'(4 * code), data, resp);
      if (code >= 8'h40 && code <= 8'h47 && data !== 32'd1)
        fail($sformatf("REASON_COUNT[%h] %0d after one alarm", code, data));
    end

    alarm_percent = 40;
    fork
      for (int n = 0; n < 300; n++)
        read_only(SUR_REG_REASON_COUNT + 16'(4 * $urandom_range(8'h3F, 8'h4B)));
      for (int n = 0; n < 60; n++) begin
        idle($urandom_range(0, 8));
        axi_write(SUR_REG_REASON_COUNT + 16'(4 * $urandom_range(8'h40, 8'h47)), $urandom, 4'hF,
                  $urandom_range(0, 1));
      end
    join
    alarm_percent = 0;
    flush_writes();

    for (int code = 0; code < 8; code++)
      set_deposit(5, 8'(code), 32'hFFFF_FFFE);
    alarm_percent = 100;
    idle(60);
    alarm_percent = 0;
    idle(4);
    for (int code = 8'h40; code <= 8'h47; code++) begin
      axi_read(SUR_REG_REASON_COUNT + 16'(4 * code), data, resp);
      if (data !== 32'hFFFF_FFFF && data !== 32'hFFFF_FFFE)
        fail($sformatf("REASON_COUNT[%h] %h after saturation", code, data));
    end
    for (int code = 8'h40; code <= 8'h47; code++)
      axi_write(SUR_REG_REASON_COUNT + 16'(4 * code), 32'd0);
    for (int code = 8'h40; code <= 8'h4F; code++)
      read_only(SUR_REG_REASON_COUNT + 16'(4 * code));
  endtask

  // REASON_COUNT[0x48] and [0x49] are ECC_SINGLES and ECC_DOUBLES
  task automatic ecc_aliases();
    logic [31:0] data;
    logic [31:0] direct;
    logic [1:0] resp;
    set_deposit(0, 8'd0, 32'd17);
    set_deposit(1, 8'd0, 32'd29);
    axi_read(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_SINGLE), data, resp);
    if (data !== 32'd17)
      fail($sformatf("REASON_COUNT[0x48] %0d, ECC_SINGLES 17", data));
    axi_read(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_DOUBLE), data, resp);
    if (data !== 32'd29)
      fail($sformatf("REASON_COUNT[0x49] %0d, ECC_DOUBLES 29", data));
    axi_write(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_SINGLE), 32'd0);
    axi_read(SUR_REG_ECC_SINGLES, direct, resp);
    if (direct !== 32'd0)
      fail("a write to REASON_COUNT[0x48] left ECC_SINGLES");
    axi_write(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_DOUBLE), 32'd0);
    axi_read(SUR_REG_ECC_DOUBLES, direct, resp);
    if (direct !== 32'd0)
      fail("a write to REASON_COUNT[0x49] left ECC_DOUBLES");

    // saturation, and reports with reads and clears through both addresses
    set_deposit(0, 8'd0, 32'hFFFF_FFFD);
    set_deposit(1, 8'd0, 32'hFFFF_FFFE);
    ecc_mode = 2;
    double_percent = 50;
    fork
      for (int n = 0; n < 200; n++)
        read_only(($urandom_range(0, 1) == 0) ? SUR_REG_REASON_COUNT + 16'(4 * $urandom_range(8'h48, 8'h49))
                                             : (($urandom_range(0, 1) == 0) ? SUR_REG_ECC_SINGLES
                                                                           : SUR_REG_ECC_DOUBLES));
      for (int n = 0; n < 20; n++) begin
        idle($urandom_range(10, 40));
        axi_write(SUR_REG_REASON_COUNT + 16'(4 * $urandom_range(8'h48, 8'h49)), $urandom, 4'hF,
                  $urandom_range(0, 1));
      end
    join
    ecc_mode = 0;
    flush_writes();
    idle(40);
    read_only(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_SINGLE));
    read_only(SUR_REG_REASON_COUNT + 16'(4 * SUR_RSN_ECC_DOUBLE));
  endtask

  // ERR_INFO and ERR_ADDR capture every table id, and both ECC interrupt bits
  task automatic error_capture();
    logic [31:0] info;
    logic [31:0] addr;
    logic [1:0] resp;
    axi_write(SUR_REG_IRQ_ENABLE, 32'hF);
    for (int table_id = 0; table_id <= 13; table_id++) begin
      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        logic [15:0] where = 16'($urandom);
        axi_write(SUR_REG_ERR_INFO, 32'd0);
        axi_write(SUR_REG_IRQ_STATUS, 32'hF);
        flush_writes();
        ecc_request_unit = $urandom_range(0, UNITS - 1);
        ecc_request_table = 4'(table_id);
        ecc_request_double = double_bit[0];
        ecc_request_addr = where;
        ecc_request = 1;
        idle(8);
        axi_read(SUR_REG_ERR_INFO, info, resp);
        axi_read(SUR_REG_ERR_ADDR, addr, resp);
        if (info !== {24'd0, 4'(table_id), 2'b00, double_bit[0], 1'b1} || addr !== {16'd0, where})
          fail($sformatf("table %0d double %0d: ERR_INFO %h ERR_ADDR %h", table_id, double_bit, info, addr));
        axi_read(SUR_REG_IRQ_STATUS, info, resp);
        if (info[SUR_IRQ_ECC_DOUBLE] !== double_bit[0] || info[SUR_IRQ_ECC_SINGLE] !== !double_bit[0])
          fail($sformatf("table %0d double %0d: IRQ_STATUS %h", table_id, double_bit, info));
        idle(4);
      end
    end
    axi_write(SUR_REG_IRQ_STATUS, 32'hF);
    axi_write(SUR_REG_IRQ_ENABLE, 32'h0);
    flush_writes();
  endtask

  // Everything at once
  task automatic random_traffic(int operations);
    count_mode = 1;
    count_percent = 40;
    ecc_mode = 1;
    alarm_percent = 2;
    lap_percent = 3;
    max_gap = 6;
    fork
      for (int n = 0; n < operations; n++) begin
        logic [15:0] addr = ($urandom_range(0, 19) == 0)
                          ? unmapped_regs[$urandom_range(0, unmapped_regs.size() - 1)]
                          : any_mapped();
        read_only(addr | 16'($urandom_range(0, 3)));
      end
      for (int n = 0; n < operations / 2; n++) begin
        case ($urandom_range(0, 9))
          0: table_commands(1);
          1: axi_write(SUR_REG_TBL_CMD, {23'd0, 1'($urandom), 4'd0, 4'($urandom_range(0, 13))},
                       4'hF, $urandom_range(0, 1));
          2: axi_write(unmapped_regs[$urandom_range(0, unmapped_regs.size() - 1)], $urandom);
          default: begin
            logic [15:0] addr = any_mapped();
            if (addr != SUR_REG_TBL_CMD)
              axi_write(addr, $urandom, ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF,
                        $urandom_range(0, 1));
          end
        endcase
        if ($urandom_range(0, 50) == 0)
          ecc_mode = 3 - ecc_mode;
      end
    join
    count_mode = 0;
    ecc_mode = 0;
    alarm_percent = 0;
    lap_percent = 0;
    flush_writes();
    wait_command();
    idle(40);
    read_everything();
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    string scenario;
    int operations;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "directed";
    if (!$value$plusargs("operations=%d", operations))
      operations = 2000;
    for (int u = 0; u < UNITS; u++) begin
      unit_rdata[u] = '0;
      unit_status[u] = '0;
      unit_ecc_table[u] = '0;
      unit_ecc_addr[u] = '0;
    end
    #1;
    rst_n = 1'b0;
    model_reset();
    ecc_previous.ecc_valid = '0;
    ecc_previous.ntc_drop = 0;
    init_cycles = $urandom_range(4000, 5000);

    idle(4);
    first_cycle_access();
    idle(2);

    reset_values();
    if (scenario == "directed") begin
      access_types();
      table_edges();
      command_decode();
      locate_commands();
      locate_counters();
      busy_writes();
      table_commands(300);
      reason_counters();
      counters_under_load();
      ecc_reports();
      event_alarms();
      alarm_counters();
      ecc_aliases();
      error_capture();
      scrub_passes();
    end else if (scenario == "random") begin
      random_traffic(operations);
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end
    flush_writes();
    idle(40);

    if (reads_due.size() != 0 || bresp_due.size() != 0)
      fail($sformatf("%0d reads and %0d writes never answered", reads_due.size(), bresp_due.size()));
    if (m_notices.size() != 0)
      fail($sformatf("%0d notices never sent", m_notices.size()));
    $display("reads %0d, writes %0d, commands done %0d, refused %0d, scrub passes %0d", reads_answered,
             writes_answered, commands_done, commands_refused, passes_seen);
    $display("notices %0d (doubles %0d), notice queue peak %0d, dropped singles %0d, event alarms %0d",
             notices_seen, doubles_seen, max_notice_fill, internal_drops, alarms_seen);
    $display("longest response with the master ready: write %0d cycles, read %0d cycles after the handshake",
             longest_b, longest_r);
    if (scenario == "directed" && alarms_seen == 0)
      fail("no event alarm reached the model");
    if (passes_seen == 0)
      fail("no scrub pass reached the model");
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
