// Exposure unit test: operation streams against a serial model of the exposure rules
module tb_sur_exp;

`include "sur_defs.vh"

`ifndef EXP_ACCOUNTS
  `define EXP_ACCOUNTS 64
`endif
`ifndef EXP_POS_SETS
  `define EXP_POS_SETS 16
`endif
`ifndef EXP_SYMBOLS
  `define EXP_SYMBOLS 16384
`endif

  localparam int ACCOUNTS    = `EXP_ACCOUNTS;
  localparam int POS_SETS    = `EXP_POS_SETS;
  localparam int SET_W       = $clog2(POS_SETS);
  localparam int ACCOUNT_AW  = $clog2(ACCOUNTS);
  localparam int KEY_W       = SUR_SYM_W + SUR_ACCT_W;
  localparam int SYMBOLS     = `EXP_SYMBOLS;
  localparam int READ_STAGE  = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam int LAST_STAGE  = SUR_P_COMMIT;
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int EXP_DATA_W  = SUR_EXP_W;
  localparam int POS_WAY_W   = 1 + KEY_W + SUR_POS_W;
  localparam int RECORD_W    = 320;
  localparam int POS_DATA_W  = SUR_POS_WAYS * POS_WAY_W;
  localparam logic [63:0] NO_LIMIT = '1;
  localparam logic [63:0] NO_POSITION_LIMIT = {1'b0, {63{1'b1}}};
  localparam longint LOCATE_MAX = (64'sd1 <<< (SUR_LOCATE_W - 1)) - 1;
  localparam longint LOCATE_MIN = -(64'sd1 <<< (SUR_LOCATE_W - 1));

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                        clk;
  logic                        rst_n;
  logic                        op_valid_p0;
  logic [SUR_OP_W-1:0]         op_kind_p0;
  logic [SUR_DESC_KEEP_W-1:0]  op_desc_p0;
  logic [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0;
  logic [SUR_CTL_DATA_W-1:0]   ctl_data_p0;
  logic [SUR_GROUP_W-1:0]      map_group_p5;
  logic [SUR_LIM_W-1:0]        map_limits_p5;
  logic                        map_long_sale_p5;
  logic [SUR_NOTIONAL_W-1:0]   ari_notional_p9;
  logic                        wot_ev_valid_p4;
  logic [15:0]                 wot_ev_account_p4;
  logic [15:0]                 wot_ev_symbol_p4;
  logic                        wot_ev_sell_p4;
  logic                        wot_ev_short_p4;
  logic [1:0]                  wot_ev_close_p9;
  logic [63:0]                 wot_ev_leaves_p9;
  logic [127:0]                wot_ev_reserved_p9;
  logic [63:0]                 wot_ev_amount_p9;
  logic                        vdt_commit_p11;
  logic                        exp_fail_p10;
  logic [SUR_REASON_W-1:0]     exp_reason_p10;
  logic                        exp_dbe_p10;
  logic                        exp_stall;
  logic                        exp_init_done;
  logic                        exp_ctl_done;
  logic [SUR_CTL_DATA_W-1:0]   exp_ctl_rdata;
  logic [3:0]                  exp_ctl_status;
  logic                        exp_ecc_valid;
  logic                        exp_ecc_double;
  logic [SUR_TID_W-1:0]        exp_ecc_table;
  logic [15:0]                 exp_ecc_addr;
  logic                        csr_scrub_en;
  logic                        exp_scrub_lap;

  sur_exp #(
    .ACCOUNTS (ACCOUNTS),
    .POS_SETS (POS_SETS),
    .SYMBOLS  (SYMBOLS)
  ) dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .op_valid_p0     (op_valid_p0),
    .op_kind_p0      (op_kind_p0),
    .op_desc_p0      (op_desc_p0),
    .ctl_addr_p0     (ctl_addr_p0),
    .ctl_data_p0     (ctl_data_p0),
    .map_group_p5    (map_group_p5),
    .map_limits_p5   (map_limits_p5),
    .map_long_sale_p5   (map_long_sale_p5),
    .ari_notional_p9 (ari_notional_p9),
    .wot_ev_valid_p4    (wot_ev_valid_p4),
    .wot_ev_account_p4  (wot_ev_account_p4),
    .wot_ev_symbol_p4   (wot_ev_symbol_p4),
    .wot_ev_sell_p4     (wot_ev_sell_p4),
    .wot_ev_short_p4    (wot_ev_short_p4),
    .wot_ev_close_p9    (wot_ev_close_p9),
    .wot_ev_leaves_p9   (wot_ev_leaves_p9),
    .wot_ev_reserved_p9 (wot_ev_reserved_p9),
    .wot_ev_amount_p9   (wot_ev_amount_p9),
    .vdt_commit_p11  (vdt_commit_p11),
    .exp_fail_p10    (exp_fail_p10),
    .exp_reason_p10  (exp_reason_p10),
    .exp_dbe_p10     (exp_dbe_p10),
    .exp_stall       (exp_stall),
    .exp_init_done   (exp_init_done),
    .exp_ctl_done    (exp_ctl_done),
    .exp_ctl_rdata   (exp_ctl_rdata),
    .exp_ctl_status  (exp_ctl_status),
    .exp_ecc_valid   (exp_ecc_valid),
    .exp_ecc_double  (exp_ecc_double),
    .exp_ecc_table   (exp_ecc_table),
    .exp_ecc_addr    (exp_ecc_addr),
    .csr_scrub_en    (csr_scrub_en),
    .exp_scrub_lap   (exp_scrub_lap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [SUR_OP_W-1:0] kind;
    logic [15:0]         account;
    logic [15:0]         symbol;
    bit                  buy;
    // side 3, a sell with buy clear
    bit                  short;
    // the account record's long-sale flag
    bit                  long_sale;
    logic [31:0]         qty;
    logic [11:0]         group;
    logic [63:0]         max_buy;
    logic [63:0]         max_sell;
    logic [63:0]         credit;
    logic [63:0]         max_position;
    logic [15:0]         max_working;
    logic [63:0]         notional;
    bit                  other_ok;
    bit                  commit;
    int                  read_exp;
    int                  read_pos [2];
    // orders: the limit price of the record; fills: the fill price
    logic [63:0]         price;
    // events: the record named by the token, whether sur_wot finds it
    // below ORDERS, and the new leaves of a replace ack
    int                  handle;
    bit                  key_valid;
    logic [31:0]         leaves;
    // table writes: the record written (LOCATE: the delta in its low bits),
    // and the status expected at P11
    logic [RECORD_W-1:0] record;
    logic [3:0]          status;
    // the reason seen at P10
    logic [7:0]          reason;
  } op_t;

  // order records as sur_wot keeps them, one per accepted order
  typedef struct {
    logic [15:0] account;
    logic [15:0] symbol;
    bit          buy;
    bit          short;
    logic [31:0] leaves;
    logic [63:0] price;
    logic [63:0] reserved;
    bit          live;
  } record_t;

  record_t records [$];

  op_t ops [$];
  int  pending [$];
  int  stage [0:LAST_STAGE+1];
  bit  stall_history [$];
  int  stall_lag;
  bit  hold;
  int  cycle;
  int  errors;
  int  launched;
  int  stall_cycles;
  int  reason_count [256];
  int  write_busy;
  bit  scrub_phase;
  int  scrub_seen [$];
  int  laps_seen;
  int  hold_cycles;

  // ---------------------------------------------------------------------------
  // Model, written from the exposure rules
  // ---------------------------------------------------------------------------

  typedef struct {
    logic signed [63:0] net;
    logic [63:0]        buy;
    logic [63:0]        sell;
    longint             locate;
    logic [47:0]        short;
    bit                 sub;
  } position_t;

  logic [63:0]  m_buy [ACCOUNTS];
  logic [63:0]  m_sell [ACCOUNTS];
  logic [63:0]  m_credit [ACCOUNTS];
  int           m_working [ACCOUNTS];
  logic [11:0]  m_group [ACCOUNTS];
  position_t    m_pos [int];
  int           m_taken [2][POS_SETS];

  // independent tallies: accepted orders per account, credit use without
  // saturation and net position by fills
  int           t_orders [ACCOUNTS];
  logic [127:0] t_credit [ACCOUNTS];
  logic signed [127:0] t_net [int];
  longint       t_locate [int];
  int           event_count [string];
  int           pos_found_reads;

  // words holding an injected error: 0 clean, 1 single, 2 double
  int           bad_exp [ACCOUNTS];
  int           bad_pos [2][POS_SETS];

  // expected and seen ECC reports, {double, table, address}
  int           ecc_expected [$];
  int           ecc_seen [$];

  function automatic bit is_order(logic [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_REPLACE;
  endfunction

  // execution reports that read exposure and positions
  function automatic bit is_report(logic [SUR_OP_W-1:0] kind);
    return kind inside {SUR_OP_EV_ACK, SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_REPL_CLOSE,
                        SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_REJECT, SUR_OP_EV_CANCEL_REJ,
                        SUR_OP_EV_EXCH_REJECT, SUR_OP_EV_UNSOL_CANCEL};
  endfunction

  function automatic bit is_event(logic [SUR_OP_W-1:0] kind);
    return is_report(kind) || kind inside {SUR_OP_EV_REPL_RESTORE, SUR_OP_EV_REF_PRICE, SUR_OP_EV_BAD};
  endfunction

  // a report that sur_exp reads for, with its record known
  function automatic bit reads_record(op_t op);
    return is_report(op.kind) && op.key_valid;
  endfunction

  function automatic bit is_write(logic [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_CTL_EXP_WRITE || kind == SUR_OP_CTL_POS_WRITE || kind == SUR_OP_CTL_LOCATE;
  endfunction

  function automatic bit is_control(logic [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_CTL_EXP_READ || kind == SUR_OP_CTL_POS_READ || is_write(kind);
  endfunction

  function automatic int key_of(logic [15:0] account, logic [15:0] symbol);
    return (int'(symbol[SUR_SYM_W-1:0]) << SUR_ACCT_W) | int'(account[SUR_ACCT_W-1:0]);
  endfunction

  `include "sur_hash_ref.svh"

  function automatic int hash_at(int key, bit sub, int width);
    return hash_ref(KEY_W'(key), KEY_W, width, sub);
  endfunction

  function automatic int hash0(int key);
    return hash_at(key, 1'b0, SET_W);
  endfunction

  function automatic int hash1(int key);
    return hash_at(key, 1'b1, SET_W);
  endfunction

  function automatic int set_of(int key, bit sub);
    return hash_at(key, sub, SET_W);
  endfunction

  function automatic bit account_ok(op_t op);
    return op.account < ACCOUNTS;
  endfunction

  function automatic bit symbol_ok(op_t op);
    return op.symbol < SYMBOLS;
  endfunction

  // the lowest failing exposure reason of an order, on the model state
  function automatic logic [7:0] expect_reason(op_t op);
    int key;
    int account;
    logic signed [127:0] net;
    logic signed [127:0] open_buy;
    logic signed [127:0] open_sell;
    logic signed [127:0] open_short;
    logic signed [127:0] locate;
    logic signed [127:0] qty;
    logic signed [127:0] limit;
    bit found;
    if (!is_order(op.kind) || !account_ok(op))
      return SUR_RSN_NONE;
    account = op.account;
    key = key_of(op.account, op.symbol);
    if (bad_exp[account] == 2)
      return SUR_RSN_ECC;
    if (symbol_ok(op) && (bad_pos[0][hash0(key)] == 2 || bad_pos[1][hash1(key)] == 2))
      return SUR_RSN_ECC;
    if (m_working[account] > 0 && m_group[account] != op.group)
      return SUR_RSN_GROUP_MOVE;
    if (m_working[account] + 1 > int'(op.max_working))
      return SUR_RSN_WORKING_LIMIT;
    if (op.buy && 128'(m_buy[account]) + 128'(op.notional) > 128'(op.max_buy))
      return SUR_RSN_OPEN_BUY;
    if (!op.buy && 128'(m_sell[account]) + 128'(op.notional) > 128'(op.max_sell))
      return SUR_RSN_OPEN_SELL;
    if (128'(m_credit[account]) + 128'(m_buy[account]) + 128'(m_sell[account]) + 128'(op.notional)
        > 128'(op.credit))
      return SUR_RSN_CREDIT;
    if (!symbol_ok(op))
      return SUR_RSN_NONE;
    found = m_pos.exists(key);
    net = found ? 128'(m_pos[key].net) : 0;
    open_buy = found ? $signed({64'd0, m_pos[key].buy}) : 0;
    open_sell = found ? $signed({64'd0, m_pos[key].sell}) : 0;
    // max position is signed
    qty = $signed({96'd0, op.qty});
    limit = $signed(op.max_position);
    if (op.buy ? (net + open_buy + qty > limit) : (-net + open_sell + qty > limit))
      return SUR_RSN_POSITION;
    open_short = found ? $signed({80'd0, m_pos[key].short}) : 0;
    locate = found ? 128'(m_pos[key].locate) : 0;
    if (op.short && open_short + qty > locate)
      return SUR_RSN_LOCATE;
    if (!op.buy && !op.short && op.long_sale && net - (open_sell - open_short) - qty < 0)
      return SUR_RSN_LONG_SALE;
    if (!found && m_taken[0][hash0(key)] == SUR_POS_WAYS && m_taken[1][hash1(key)] == SUR_POS_WAYS)
      return SUR_RSN_POSITION_FULL;
    return SUR_RSN_NONE;
  endfunction

  // whether a report closes its order, on a given record
  function automatic bit close_of(record_t r, op_t op);
    case (op.kind)
      SUR_OP_EV_FILL: return op.qty >= r.leaves;
      SUR_OP_EV_REPL_SET: return op.leaves == 0;
      SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_UNSOL_CANCEL, SUR_OP_EV_EXCH_REJECT, SUR_OP_EV_REPL_CLOSE,
        SUR_OP_EV_REPL_REJECT: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // the record after a report is applied to it
  function automatic record_t record_after(record_t r, op_t op);
    record_t next = r;
    if (!r.live)
      return next;
    if (close_of(r, op)) begin
      next.live = 1'b0;
    end else if (op.kind == SUR_OP_EV_FILL) begin
      next.leaves = r.leaves - op.qty;
      next.reserved = r.reserved - 64'(op.qty) * r.price;
    end else if (op.kind == SUR_OP_EV_REPL_SET) begin
      next.leaves = op.leaves;
      next.reserved = 64'(op.leaves) * r.price;
    end
    return next;
  endfunction

  // double-bit errors in the words a report reads
  function automatic bit event_double(op_t op);
    record_t r;
    int key;
    if (!reads_record(op))
      return 1'b0;
    r = records[op.handle];
    if (r.account >= ACCOUNTS)
      return 1'b0;
    if (bad_exp[r.account] == 2)
      return 1'b1;
    if (r.symbol >= SYMBOLS)
      return 1'b0;
    key = key_of(r.account, r.symbol);
    return bad_pos[0][hash0(key)] == 2 || bad_pos[1][hash1(key)] == 2;
  endfunction

  // a locate plus a delta, held at the ends of its range
  function automatic longint locate_sum(longint locate, longint delta);
    longint sum = locate + delta;
    return sum > LOCATE_MAX ? LOCATE_MAX : sum < LOCATE_MIN ? LOCATE_MIN : sum;
  endfunction

  function automatic longint locate_field(logic [RECORD_W-1:0] record);
    return longint'($signed(record[SUR_POS_LOCATE +: SUR_LOCATE_W]));
  endfunction

  // effects of a committed report: release, position and credit
  function automatic void apply_event(op_t op);
    record_t r;
    int account;
    int key;
    bit close;
    logic [63:0] freed;
    logic [63:0] open;
    logic [127:0] product;
    logic [64:0] sum;
    r = records[op.handle];
    if (!r.live)
      fail($sformatf("model: event on closed handle %0d committed", op.handle));
    close = close_of(r, op);
    event_count[close ? "close" : op.kind == SUR_OP_EV_FILL ? "fill" : op.kind == SUR_OP_EV_REPL_SET ? "set" : "none"]++;
    if (op.kind == SUR_OP_EV_FILL && op.qty > r.leaves)
      event_count["overfill"]++;
    records[op.handle] = record_after(r, op);
    if (!(close || op.kind inside {SUR_OP_EV_FILL, SUR_OP_EV_REPL_SET}))
      return;
    account = r.account;
    key = key_of(r.account, r.symbol);
    if (close) begin
      freed = r.reserved;
      open = r.leaves;
      m_working[account]--;
    end else if (op.kind == SUR_OP_EV_FILL) begin
      freed = 64'(op.qty) * r.price;
      open = op.qty;
    end else begin
      freed = r.reserved - 64'(op.leaves) * r.price;
      open = r.leaves - op.leaves;
    end
    if (r.buy)
      m_buy[account] -= freed;
    else
      m_sell[account] -= freed;
    if (op.kind == SUR_OP_EV_FILL) begin
      product = 128'(op.qty) * 128'(op.price);
      t_credit[account] += product;
      sum = 65'(m_credit[account]) + 65'(product[63:0]);
      if (m_credit[account] != NO_LIMIT && (product[127:64] != 0 || sum[64]))
        event_count[product[127:64] != 0 ? "saturate_product" : "saturate_sum"]++;
      m_credit[account] = (product[127:64] != 0 || sum[64]) ? '1 : sum[63:0];
    end
    bad_exp[account] = 0;
    if (!m_pos.exists(key)) begin
      fail($sformatf("model: event on handle %0d without position %07h", op.handle, key));
      return;
    end
    if (r.buy)
      m_pos[key].buy -= open;
    else
      m_pos[key].sell -= open;
    if (r.short)
      m_pos[key].short -= 48'(open);
    if (op.kind == SUR_OP_EV_FILL) begin
      m_pos[key].net += r.buy ? 64'(op.qty) : -64'(op.qty);
      t_net[key] += r.buy ? 128'(op.qty) : -128'(op.qty);
    end
    if (op.kind == SUR_OP_EV_FILL && r.short) begin
      m_pos[key].locate = locate_sum(m_pos[key].locate, -longint'(op.qty));
      t_locate[key] = locate_sum(t_locate[key], -longint'(op.qty));
      event_count[m_pos[key].locate < 0 ? "short_fill_deficit" : "short_fill"]++;
    end
    bad_pos[m_pos[key].sub][set_of(key, m_pos[key].sub)] = 0;
  endfunction

  // keys of a set, emptied by a POSITION write that rewrites it
  int wiped_keys [$];
  int write_count [string];

  // EXPOSURE and POSITION writes at P11, with the status they end with. The
  // bad marks at this point are those of words whose read no write ahead
  // has overtaken.
  function automatic void apply_write(int id);
    op_t op;
    int key;
    int set [2];
    bit double [2];
    bit single [2];
    bit found;
    bit free;
    int target;
    op = ops[id];
    ops[id].status = 4'b0000;
    if (!account_ok(op) || (op.kind != SUR_OP_CTL_EXP_WRITE && !symbol_ok(op))) begin
      ops[id].status[3] = 1'b1;
      write_count["refused"]++;
      return;
    end
    if (op.kind == SUR_OP_CTL_EXP_WRITE) begin
      ops[id].status[0] = bad_exp[op.account] == 2;
      ops[id].status[1] = bad_exp[op.account] == 1;
      if (bad_exp[op.account] == 2)
        write_count["exposure_double"]++;
      m_buy[op.account]     = op.record[SUR_EXP_OPEN_BUY +: 64];
      m_sell[op.account]    = op.record[SUR_EXP_OPEN_SELL +: 64];
      m_credit[op.account]  = op.record[SUR_EXP_CREDIT +: 64];
      m_working[op.account] = op.record[SUR_EXP_WORKING +: 16];
      m_group[op.account]   = op.record[SUR_EXP_GROUP +: 12];
      bad_exp[op.account]   = 0;
      write_count["exposure"]++;
      return;
    end
    key = key_of(op.account, op.symbol);
    for (int s = 0; s < 2; s++) begin
      set[s] = set_of(key, s);
      double[s] = bad_pos[s][set[s]] == 2;
      single[s] = bad_pos[s][set[s]] == 1;
    end
    ops[id].status[0] = double[0] || double[1];
    ops[id].status[1] = single[0] || single[1];
    found = m_pos.exists(key);
    free = m_taken[0][set[0]] < SUR_POS_WAYS || m_taken[1][set[1]] < SUR_POS_WAYS;
    if (op.kind == SUR_OP_CTL_LOCATE) begin
      apply_locate(id, key, set, double, found, free);
      return;
    end
    // a pair not found may hide in a set with a double-bit error, so that
    // set is rewritten before a free way is taken
    if (found)
      target = m_pos[key].sub;
    else if (double[0])
      target = 0;
    else if (double[1])
      target = 1;
    else if (free)
      target = m_taken[1][set[1]] < m_taken[0][set[0]];
    else begin
      ops[id].status[2] = 1'b1;
      write_count["not_found"]++;
      return;
    end
    if (double[target]) begin
      foreach (m_pos[k])
        if (m_pos[k].sub == target && set_of(k, target) == set[target] && k != key)
          wiped_keys.push_back(k);
      foreach (wiped_keys[w])
        if (m_pos.exists(wiped_keys[w]))
          m_pos.delete(wiped_keys[w]);
      m_taken[target][set[target]] = 0;
      if (found)
        m_pos.delete(key);
      found = 1'b0;
      write_count["rewrite_set"]++;
    end
    if (!found) begin
      m_taken[target][set[target]]++;
      m_pos[key] = '{net: 0, buy: 0, sell: 0, locate: 0, short: 0, sub: target};
      if (!t_net.exists(key))
        t_net[key] = 0;
      if (!t_locate.exists(key))
        t_locate[key] = 0;
      write_count["new"]++;
    end else begin
      write_count["replace"]++;
    end
    m_pos[key].net  = op.record[SUR_POS_NET +: 64];
    m_pos[key].buy  = op.record[SUR_POS_OPEN_BUY +: 64];
    m_pos[key].sell = op.record[SUR_POS_OPEN_SELL +: 64];
    m_pos[key].locate = locate_field(op.record);
    m_pos[key].short = op.record[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W];
    bad_pos[target][set[target]] = 0;
  endfunction

  // A LOCATE adds its delta where it finds the pair in a clean set, creates
  // the entry where an order would when no set has a double-bit error, and
  // otherwise writes nothing.
  function automatic void apply_locate(int id, int key, int set [2], bit double [2], bit found, bit free);
    longint delta;
    int target;
    delta = longint'($signed(ops[id].record[SUR_LC_DELTA +: SUR_LOCATE_W]));
    if (found && !double[m_pos[key].sub]) begin
      target = m_pos[key].sub;
      m_pos[key].locate = locate_sum(m_pos[key].locate, delta);
      t_locate[key] = locate_sum(t_locate[key], delta);
      write_count[double[!target] ? "locate_beside_double" : "locate_add"]++;
    end else if (double[0] || double[1]) begin
      write_count[found ? "locate_in_double" : "locate_double"]++;
      return;
    end else if (free) begin
      target = m_taken[1][set[1]] < m_taken[0][set[0]];
      m_taken[target][set[target]]++;
      m_pos[key] = '{net: 0, buy: 0, sell: 0, locate: delta, short: 0, sub: target};
      if (!t_net.exists(key))
        t_net[key] = 0;
      t_locate[key] = delta;
      write_count["locate_new"]++;
    end else begin
      ops[id].status[2] = 1'b1;
      write_count["locate_not_found"]++;
      return;
    end
    bad_pos[target][set[target]] = 0;
  endfunction

  // effects of a committed order
  function automatic void apply(op_t op);
    int account;
    int key;
    bit sub;
    if (is_report(op.kind)) begin
      apply_event(op);
      return;
    end
    if (!is_order(op.kind) || !account_ok(op))
      return;
    account = op.account;
    if (m_working[account] == 0)
      m_group[account] = op.group;
    m_working[account]++;
    if (op.buy)
      m_buy[account] += op.notional;
    else
      m_sell[account] += op.notional;
    t_orders[account]++;
    records.push_back('{account: op.account, symbol: op.symbol, buy: op.buy, short: op.short, leaves: op.qty,
                        price: op.price, reserved: op.notional, live: 1'b1});
    bad_exp[account] = 0;
    if (!symbol_ok(op))
      return;
    key = key_of(op.account, op.symbol);
    if (!m_pos.exists(key)) begin
      sub = m_taken[1][hash1(key)] < m_taken[0][hash0(key)];
      if (m_taken[sub][set_of(key, sub)] >= SUR_POS_WAYS)
        fail($sformatf("model: order on full key %07h committed", key));
      m_taken[sub][set_of(key, sub)]++;
      m_pos[key] = '{net: 0, buy: 0, sell: 0, locate: 0, short: 0, sub: sub};
      t_net[key] = 0;
      t_locate[key] = 0;
    end
    if (op.buy)
      m_pos[key].buy += op.qty;
    else
      m_pos[key].sell += op.qty;
    if (op.short)
      m_pos[key].short += 48'(op.qty);
    bad_pos[m_pos[key].sub][set_of(key, m_pos[key].sub)] = 0;
  endfunction

  function automatic int tally(int counts [string], string name);
    return counts.exists(name) ? counts[name] : 0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline driver: launch at P0, limits at P5, notional at P9, commit at P11
  // ---------------------------------------------------------------------------

  function automatic logic [SUR_DESC_KEEP_W-1:0] descriptor_of(op_t op);
    logic [SUR_DESC_KEEP_W-1:0] desc;
    for (int w = 0; w < SUR_DESC_KEEP_W / 32; w++)
      desc[w*32 +: 32] = $urandom;
    desc[SUR_D_MSG +: 8]     = op.kind == SUR_OP_CANCEL ? SUR_MSG_CANCEL
                             : op.kind == SUR_OP_REPLACE ? SUR_MSG_REPLACE : SUR_MSG_NEW;
    desc[SUR_D_SIDE +: 8]    = op.short ? SUR_SIDE_SHORT : op.buy ? SUR_SIDE_BUY : SUR_SIDE_SELL;
    desc[SUR_D_ACCOUNT +: 16] = op.account;
    desc[SUR_D_SYMBOL +: 16] = op.symbol;
    desc[SUR_D_QTY +: 32]    = op.qty;
    if (is_event(op.kind)) begin
      desc[SUR_E_LEAVES +: 32]   = op.kind == SUR_OP_EV_FILL ? $urandom : op.leaves;
      desc[SUR_E_PRICE +: 64]    = op.price;
      desc[SUR_E_FILL_QTY +: 32] = op.kind == SUR_OP_EV_FILL ? op.qty : $urandom;
    end
    return desc;
  endfunction

  // sur_wot at P4: the keys of the record named by the token
  task automatic drive_event_keys(int id);
    record_t r;
    if (id < 0 || !is_event(ops[id].kind)) begin
      wot_ev_valid_p4   = 1'bx;
      wot_ev_account_p4 = 'x;
      wot_ev_symbol_p4  = 'x;
      wot_ev_sell_p4    = 1'bx;
      wot_ev_short_p4   = 1'bx;
      return;
    end
    if (!ops[id].key_valid) begin
      wot_ev_valid_p4   = 1'b0;
      wot_ev_account_p4 = $urandom;
      wot_ev_symbol_p4  = $urandom;
      wot_ev_sell_p4    = $urandom;
      wot_ev_short_p4   = $urandom;
      return;
    end
    r = records[ops[id].handle];
    wot_ev_valid_p4   = 1'b1;
    wot_ev_account_p4 = r.account;
    wot_ev_symbol_p4  = r.symbol;
    wot_ev_sell_p4    = !r.buy;
    wot_ev_short_p4   = r.short;
  endtask

  // sur_wot at P9: close, leaves and reservation as the record stands and
  // with the operation at P10 applied, and the record price times q or L'
  task automatic drive_event_p9(int id, int ahead);
    record_t version [2];
    if (id < 0 || !reads_record(ops[id])) begin
      wot_ev_close_p9    = 'x;
      wot_ev_leaves_p9   = 'x;
      wot_ev_reserved_p9 = 'x;
      wot_ev_amount_p9   = 'x;
      return;
    end
    version[0] = records[ops[id].handle];
    version[1] = version[0];
    if (ahead >= 0 && reads_record(ops[ahead]) && ops[ahead].handle == ops[id].handle)
      version[1] = record_after(version[0], ops[ahead]);
    for (int v = 0; v < 2; v++) begin
      wot_ev_close_p9[v]            = close_of(version[v], ops[id]);
      wot_ev_leaves_p9[v*32 +: 32]  = version[v].leaves;
      wot_ev_reserved_p9[v*64 +: 64] = version[v].reserved;
    end
    wot_ev_amount_p9 = version[0].price * 64'(ops[id].kind == SUR_OP_EV_FILL ? ops[id].qty : ops[id].leaves);
  endtask

  task automatic drive_idle_launch();
    op_valid_p0 = 1'b0;
    op_kind_p0  = SUR_OP_NONE;
    op_desc_p0  = {SUR_DESC_KEEP_W{1'bx}};
  endtask

  task automatic drive_launch(int id);
    if (id < 0) begin
      drive_idle_launch();
      return;
    end
    op_valid_p0 = 1'b1;
    op_kind_p0  = ops[id].kind;
    op_desc_p0  = descriptor_of(ops[id]);
    // sur_csr holds the address and data from the launch of a table command
    // until it is done, and the next command waits for that
    if (is_control(ops[id].kind)) begin
      if (write_busy > 0)
        fail($sformatf("op %0d: table command launched while a write is in flight", id));
      ctl_addr_p0 = ops[id].account;
      for (int w = 0; w < SUR_CTL_DATA_W / 32; w++)
        ctl_data_p0[w*32 +: 32] = $urandom;
      if (ops[id].kind == SUR_OP_CTL_POS_WRITE) begin
        ctl_data_p0[SUR_PW_SYMBOL +: 16] = ops[id].symbol;
        ctl_data_p0[SUR_POS_W-1:0] = ops[id].record[SUR_POS_W-1:0];
      end else if (ops[id].kind == SUR_OP_CTL_LOCATE) begin
        ctl_data_p0[SUR_PW_SYMBOL +: 16] = ops[id].symbol;
        ctl_data_p0[SUR_LC_DELTA +: SUR_LOCATE_W] = ops[id].record[SUR_LC_DELTA +: SUR_LOCATE_W];
      end else if (ops[id].kind == SUR_OP_CTL_EXP_WRITE) begin
        ctl_data_p0[SUR_EXP_W-1:0] = ops[id].record[SUR_EXP_W-1:0];
      end else begin
        ctl_data_p0[15:0] = ops[id].symbol;
      end
      if (is_write(ops[id].kind))
        write_busy = LAST_STAGE + 1;
    end
  endtask

  task automatic drive_limits(int id);
    logic [SUR_LIM_W-1:0] limits;
    for (int w = 0; w < (SUR_LIM_W + 31) / 32; w++)
      limits[w*32 +: 32] = $urandom;
    if (id < 0) begin
      map_group_p5     = 'x;
      map_limits_p5    = 'x;
      map_long_sale_p5 = 1'bx;
      return;
    end
    map_long_sale_p5 = ops[id].long_sale;
    limits[SUR_LIM_MAX_BUY +: 64]      = ops[id].max_buy;
    limits[SUR_LIM_MAX_SELL +: 64]     = ops[id].max_sell;
    limits[SUR_LIM_CREDIT +: 64]       = ops[id].credit;
    limits[SUR_LIM_MAX_POSITION +: 64] = ops[id].max_position;
    limits[SUR_LIM_MAX_WORKING +: 16]  = ops[id].max_working;
    map_group_p5  = ops[id].group;
    map_limits_p5 = limits;
  endtask

  // reads issued at the read stage, and the errors they meet
  function automatic int report_of(bit double, logic [3:0] table_id, int address);
    return (int'(double) << 24) | (int'(table_id) << 16) | address;
  endfunction

  function automatic void note_reads(int id);
    op_t op;
    int key;
    if (id < 0)
      return;
    op = ops[id];
    ops[id].read_exp = 0;
    ops[id].read_pos[0] = 0;
    ops[id].read_pos[1] = 0;
    // a report reads for the account and symbol of its record
    if (is_event(op.kind)) begin
      if (!reads_record(op)) begin
        if (dut.u_acc.read_valid !== 1'b0 || dut.u_pos.read_valid !== 1'b0)
          fail($sformatf("op %0d kind %0d: reads without a record", id, op.kind));
        return;
      end
      op.account = records[op.handle].account;
      op.symbol = records[op.handle].symbol;
      if (dut.u_acc.read_valid !== account_ok(op)
          || dut.u_pos.read_valid !== (account_ok(op) && symbol_ok(op)))
        fail($sformatf("op %0d kind %0d: exposure read %b position read %b", id, op.kind,
                       dut.u_acc.read_valid, dut.u_pos.read_valid));
      if (account_ok(op) && dut.u_acc.read_account !== op.account[ACCOUNT_AW-1:0])
        fail($sformatf("op %0d: exposure read at %0d, expected %0d", id, dut.u_acc.read_account,
                       op.account));
    end
    if (!account_ok(op))
      return;
    if (is_order(op.kind) || op.kind inside {SUR_OP_CTL_EXP_READ, SUR_OP_CTL_EXP_WRITE} || is_report(op.kind)) begin
      ops[id].read_exp = bad_exp[op.account];
      if (bad_exp[op.account] != 0)
        ecc_expected.push_back(report_of(bad_exp[op.account] == 2, SUR_TID_EXPOSURE, op.account));
    end
    if ((is_order(op.kind) || op.kind inside {SUR_OP_CTL_POS_READ, SUR_OP_CTL_POS_WRITE, SUR_OP_CTL_LOCATE}
         || is_report(op.kind))
        && symbol_ok(op)) begin
      key = key_of(op.account, op.symbol);
      if (dut.u_pos.read_valid !== 1'b1 || dut.u_pos.read_set0 !== hash0(key)
          || dut.u_pos.read_set1 !== hash1(key))
        fail($sformatf("op %0d key %07h: sets %0h %0h read, expected %0h %0h", id, key,
                       dut.u_pos.read_set0, dut.u_pos.read_set1, hash0(key), hash1(key)));
      for (int s = 0; s < 2; s++) begin
        ops[id].read_pos[s] = bad_pos[s][set_of(key, s)];
        if (bad_pos[s][set_of(key, s)] != 0)
          ecc_expected.push_back(report_of(bad_pos[s][set_of(key, s)] == 2, SUR_TID_POSITION,
                                           (s << 15) | set_of(key, s)));
      end
    end
  endfunction

  function automatic void check_decision(int id);
    logic [7:0] expected;
    if (id < 0) begin
      if (exp_fail_p10 !== 1'b0 || exp_dbe_p10 !== 1'b0)
        fail("fail or dbe without an operation at P10");
      return;
    end
    if (is_event(ops[id].kind)) begin
      bit double = event_double(ops[id]);
      if (exp_fail_p10 !== 1'b0 || exp_reason_p10 !== SUR_RSN_NONE || exp_dbe_p10 !== double)
        fail($sformatf("op %0d event kind %0d handle %0d: fail %b reason %02h dbe %b, expected dbe %b",
                       id, ops[id].kind, ops[id].handle, exp_fail_p10, exp_reason_p10, exp_dbe_p10, double));
      // sur_vdt applies a report whose record is live and whose used words
      // are clean. New leaves above the record's fail EV_LEAVES.
      ops[id].commit = ops[id].other_ok && reads_record(ops[id]) && records[ops[id].handle].live
                       && !double
                       && !(ops[id].kind == SUR_OP_EV_REPL_SET && ops[id].leaves > records[ops[id].handle].leaves);
      return;
    end
    expected = expect_reason(ops[id]);
    ops[id].reason = exp_reason_p10;
    if (exp_reason_p10 !== expected || exp_fail_p10 !== (expected != SUR_RSN_NONE))
      fail($sformatf("op %0d kind %0d account %0d symbol %0d: reason %02h fail %b, expected %02h",
                     id, ops[id].kind, ops[id].account, ops[id].symbol, exp_reason_p10,
                     exp_fail_p10, expected));
    if (exp_dbe_p10 !== (expected == SUR_RSN_ECC))
      fail($sformatf("op %0d: dbe %b, expected %b", id, exp_dbe_p10, expected == SUR_RSN_ECC));
    if (is_order(ops[id].kind)) begin
      ops[id].commit = ops[id].other_ok && !exp_fail_p10;
      reason_count[expected]++;
    end else begin
      ops[id].commit = is_control(ops[id].kind) || (ops[id].kind == SUR_OP_CANCEL && ops[id].other_ok);
    end
  endfunction

  function automatic void check_control(int id);
    op_t op;
    int key;
    logic [SUR_CTL_DATA_W-1:0] expected_data;
    logic [3:0] expected_status;
    bit double;
    bit single;
    if (id < 0 || !is_control(ops[id].kind)) begin
      if (exp_ctl_done !== 1'b0)
        fail("control result without a control read at P11");
      return;
    end
    op = ops[id];
    if (exp_ctl_done !== 1'b1) begin
      fail($sformatf("op %0d: no control result", id));
      return;
    end
    if (is_write(op.kind)) begin
      if (exp_ctl_status !== op.status)
        fail($sformatf("op %0d kind %0d account %0d symbol %0d: write status %b, expected %b", id,
                       op.kind, op.account, op.symbol, exp_ctl_status, op.status));
      return;
    end
    expected_data = '0;
    expected_status = 4'b0000;
    if (!account_ok(op)) begin
      expected_status[3] = 1'b1;
    end else if (op.kind == SUR_OP_CTL_EXP_READ) begin
      expected_data[SUR_EXP_OPEN_BUY +: 64]  = m_buy[op.account];
      expected_data[SUR_EXP_OPEN_SELL +: 64] = m_sell[op.account];
      expected_data[SUR_EXP_CREDIT +: 64]    = m_credit[op.account];
      expected_data[SUR_EXP_WORKING +: 16]   = m_working[op.account];
      expected_data[SUR_EXP_GROUP +: 12]     = m_group[op.account];
      expected_status[0] = bad_exp[op.account] == 2;
      expected_status[1] = bad_exp[op.account] == 1;
    end else if (!symbol_ok(op)) begin
      expected_status[2] = 1'b1;
    end else begin
      key = key_of(op.account, op.symbol);
      if (m_pos.exists(key)) begin
        expected_data[SUR_POS_NET +: 64]       = m_pos[key].net;
        expected_data[SUR_POS_OPEN_BUY +: 64]  = m_pos[key].buy;
        expected_data[SUR_POS_OPEN_SELL +: 64] = m_pos[key].sell;
        expected_data[SUR_POS_LOCATE +: SUR_LOCATE_W] = m_pos[key].locate[SUR_LOCATE_W-1:0];
        expected_data[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W] = m_pos[key].short;
      end else begin
        expected_status[2] = 1'b1;
      end
      double = bad_pos[0][hash0(key)] == 2 || bad_pos[1][hash1(key)] == 2;
      single = bad_pos[0][hash0(key)] == 1 || bad_pos[1][hash1(key)] == 1;
      expected_status[0] = double;
      expected_status[1] = single;
    end
    // after a double error the key may not be found, and the data is not
    // checked
    if (expected_status[0] && op.kind == SUR_OP_CTL_POS_READ) begin
      expected_status[2] = exp_ctl_status[2];
    end
    if (op.kind == SUR_OP_CTL_POS_READ && exp_ctl_status === 4'b0000)
      pos_found_reads++;
    if (exp_ctl_status !== expected_status)
      fail($sformatf("op %0d kind %0d account %0d symbol %0d: status %b, expected %b", id,
                     op.kind, op.account, op.symbol, exp_ctl_status, expected_status));
    if (!expected_status[0] && exp_ctl_rdata !== expected_data)
      fail($sformatf("op %0d kind %0d account %0d symbol %0d: data %h, expected %h", id, op.kind,
                     op.account, op.symbol, exp_ctl_rdata[SUR_POS_W-1:0], expected_data[SUR_POS_W-1:0]));
  endfunction

  // operations that meet in consecutive slots, the later one at P9
  function automatic void count_meeting(int id, int ahead);
    int account [2];
    int list [2];
    if (id < 0 || ahead < 0)
      return;
    list = '{id, ahead};
    foreach (list[k]) begin
      account[k] = reads_record(ops[list[k]]) ? int'(records[ops[list[k]].handle].account)
                 : is_order(ops[list[k]].kind) ? int'(ops[list[k]].account) : -1;
    end
    if (account[0] < 0 || account[0] != account[1])
      return;
    if (reads_record(ops[id]) && reads_record(ops[ahead]))
      event_count[ops[id].handle == ops[ahead].handle ? "pair_record" : "pair_account"]++;
    else if (reads_record(ops[id]) || reads_record(ops[ahead]))
      event_count["pair_order"]++;
  endfunction

  // one cycle, at the falling edge
  task automatic step();
    int id;
    for (int k = LAST_STAGE + 1; k > 0; k--)
      stage[k] = stage[k-1];
    stage[0] = -1;
    // the arbiter stops launching stall_lag cycles after it sees the stall
    if (!stall_history[0] && !hold && pending.size() > 0) begin
      id = pending.pop_front();
      stage[0] = id;
      if (id >= 0)
        launched++;
    end
    void'(stall_history.pop_front());
    stall_history.push_back(exp_stall === 1'b1);
    if (exp_stall === 1'b1)
      stall_cycles++;

    drive_launch(stage[0]);
    drive_limits(stage[5]);
    ari_notional_p9 = stage[9] >= 0 ? ops[stage[9]].notional : 'x;
    vdt_commit_p11  = stage[LAST_STAGE] >= 0 && ops[stage[LAST_STAGE]].commit;

    note_reads(stage[READ_STAGE]);
    if (write_busy > 0)
      write_busy--;
    if (stage[LAST_STAGE] >= 0 && is_write(ops[stage[LAST_STAGE]].kind))
      apply_write(stage[LAST_STAGE]);
    else if (stage[LAST_STAGE] >= 0 && ops[stage[LAST_STAGE]].commit)
      apply(ops[stage[LAST_STAGE]]);
    drive_event_keys(stage[SUR_P_EV_KEYS]);
    drive_event_p9(stage[SUR_P_FORWARD], stage[SUR_P_DECIDE]);
    count_meeting(stage[SUR_P_FORWARD], stage[SUR_P_DECIDE]);

    #1;
    check_decision(stage[SUR_P_DECIDE]);
    check_control(stage[LAST_STAGE]);
    if (exp_ecc_valid === 1'b1 && scrub_phase)
      scrub_seen.push_back(report_of(exp_ecc_double, exp_ecc_table, exp_ecc_addr));
    else if (exp_ecc_valid === 1'b1)
      ecc_seen.push_back(report_of(exp_ecc_double, exp_ecc_table, exp_ecc_addr));
    if (exp_scrub_lap === 1'b1)
      laps_seen++;
    if (dut.ecc_hold === 1'b1)
      hold_cycles++;
    cycle++;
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

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  function automatic op_t blank_op();
    op_t op;
    op.kind         = SUR_OP_NEW;
    op.account      = 0;
    op.symbol       = 0;
    op.buy          = 1'b1;
    op.short        = 1'b0;
    op.long_sale    = 1'b0;
    op.qty          = 100;
    op.group        = 0;
    op.max_buy      = NO_LIMIT;
    op.max_sell     = NO_LIMIT;
    op.credit       = NO_LIMIT;
    op.max_position = NO_POSITION_LIMIT;
    op.max_working  = 16'hFFFF;
    op.notional     = 1000;
    op.other_ok     = 1'b1;
    op.commit       = 1'b0;
    op.read_exp     = 0;
    op.read_pos     = '{0, 0};
    op.price        = 10;
    op.handle       = 0;
    op.key_valid    = 1'b0;
    op.leaves       = 0;
    op.record       = '0;
    op.status       = 4'b0000;
    op.reason       = SUR_RSN_NONE;
    return op;
  endfunction

  // The other units reject unknown accounts and symbols themselves.
  task automatic push_op(op_t op);
    if (!account_ok(op) || !symbol_ok(op))
      op.other_ok = 1'b0;
    ops.push_back(op);
    pending.push_back(ops.size() - 1);
  endtask

  task automatic push_idle();
    pending.push_back(-1);
  endtask

  // wait until the driver has taken everything queued, to keep generation
  // close to launch
  task automatic wait_room();
    while (pending.size() > 1)
      @(posedge clk);
  endtask

  function automatic logic [63:0] near(logic [63:0] base, logic [63:0] step);
    logic [64:0] value;
    value = {1'b0, base} + ({1'b0, step} >> $urandom_range(0, 2)) + $urandom_range(0, 2) - 1;
    return value[64] ? NO_LIMIT : value[63:0];
  endfunction

  // one of the limits put just around the model's present value
  function automatic void edge_limits(ref op_t op);
    int account;
    int key;
    account = op.account < ACCOUNTS ? op.account : 0;
    key = key_of(op.account, op.symbol);
    case ($urandom_range(0, 6))
      0: op.max_buy = near(m_buy[account], op.notional);
      1: op.max_sell = near(m_sell[account], op.notional);
      2: op.credit = near(m_credit[account] + m_buy[account] + m_sell[account], op.notional);
      3: op.max_working = m_working[account] + $urandom_range(0, 2);
      4: op.max_position = near(m_pos.exists(key)
                                ? (op.buy ? m_pos[key].net + m_pos[key].buy
                                          : m_pos[key].sell - m_pos[key].net)
                                : 64'd0, op.qty);
      5: begin
        op.max_buy = near(m_buy[account], op.notional);
        op.max_sell = near(m_sell[account], op.notional);
        op.max_position = near(m_pos.exists(key) ? m_pos[key].buy + m_pos[key].sell : 64'd0, op.qty);
      end
      default: ;
    endcase
  endfunction

  function automatic logic [SUR_OP_W-1:0] random_kind();
    int pick = $urandom_range(0, 99);
    if (pick < 45) return SUR_OP_NEW;
    if (pick < 65) return SUR_OP_REPLACE;
    if (pick < 75) return SUR_OP_CANCEL;
    if (pick < 80) return SUR_OP_BAD;
    if (pick < 90) return SUR_OP_CTL_EXP_READ;
    return SUR_OP_CTL_POS_READ;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  // The same account and symbol in every slot. In each block one limit
  // climbs by one order's worth every second order, starting from the
  // drained state, so accept and reject alternate and every decision hangs
  // on the commit of the order just ahead.
  task automatic run_same_key(int count);
    op_t op;
    int focus;
    int side;
    int step;
    logic [63:0] notional;
    logic [31:0] qty;
    logic [63:0] base;
    logic [63:0] base_buy;
    logic [63:0] base_sell;
    int key;
    int order;
    key = key_of(5, 77);
    for (int i = 0; i < count; ) begin
      drain();
      focus = $urandom_range(0, 5);
      side = $urandom_range(0, 2);
      qty = $urandom_range(1, 500);
      notional = qty * $urandom_range(1, 3000);
      case (focus)
        0: base = m_buy[5];
        1: base = m_sell[5];
        2: base = m_credit[5] + m_buy[5] + m_sell[5];
        3: base = m_working[5];
        default: base = 0;
      endcase
      base_buy = m_pos.exists(key) ? m_pos[key].net + m_pos[key].buy : 0;
      base_sell = m_pos.exists(key) ? m_pos[key].sell - m_pos[key].net : 0;
      order = 0;
      for (int j = 0; j < 64; j++, i++) begin
        wait_room();
        op = blank_op();
        op.kind     = random_kind();
        op.account  = 5;
        op.symbol   = 77;
        op.buy      = side == 2 ? $urandom_range(0, 1) : side == 0;
        op.qty      = qty;
        op.notional = notional;
        op.group    = 3;
        op.other_ok = $urandom_range(0, 9) != 0;
        if (focus == 0 || focus == 1)
          op.buy = focus == 0;
        step = order / 2 + 1;
        case (focus)
          0: op.max_buy = base + notional * step;
          1: op.max_sell = base + notional * step;
          2: op.credit = base + notional * step;
          3: op.max_working = base + step;
          4: op.max_position = (op.buy ? base_buy : base_sell) + qty * step;
          default: edge_limits(op);
        endcase
        if (is_order(op.kind))
          order++;
        push_op(op);
      end
    end
  endtask

  // A limit lowered below the exposure while orders are in flight, then
  // raised again.
  task automatic run_limit_drop(int count);
    op_t op;
    logic [63:0] level;
    level = NO_LIMIT;
    for (int i = 0; i < count; i++) begin
      wait_room();
      if (i % 40 == 20)
        level = m_buy[9] > 5000 ? m_buy[9] - 5000 : 0;
      else if (i % 40 == 0)
        level = NO_LIMIT;
      op = blank_op();
      op.account      = 9;
      op.symbol       = $urandom_range(0, 3);
      op.buy          = $urandom_range(0, 3) != 0;
      op.qty          = $urandom_range(1, 100);
      op.notional     = op.qty * 100;
      op.max_buy      = level;
      op.credit       = level == NO_LIMIT ? NO_LIMIT : level + 100000;
      op.max_position = level == NO_LIMIT ? NO_POSITION_LIMIT : 5000;
      op.other_ok     = $urandom_range(0, 7) != 0;
      push_op(op);
    end
  endtask

  // Both hashes are linear over GF(2), so the keys that share the candidate
  // sets of a key k are k XOR the kernel of the hash. We find a kernel basis
  // over the key bits that name valid accounts and symbols.
  function automatic void hash_kernel(int which, ref int basis[$]);
    int pivot [int];
    int pivot_combo [int];
    int vector;
    int combo;
    int top;
    basis.delete();
    for (int p = 0; p < KEY_W; p++) begin
      if (p < SUR_ACCT_W && p >= ACCOUNT_AW)
        continue;
      case (which)
        0: vector = hash0(1 << p);
        1: vector = hash1(1 << p);
        default: vector = (hash0(1 << p) << SET_W) | hash1(1 << p);
      endcase
      combo = 1 << p;
      while (vector != 0) begin
        top = $clog2(vector + 1) - 1;
        if (!pivot.exists(top))
          break;
        vector ^= pivot[top];
        combo ^= pivot_combo[top];
      end
      if (vector == 0) begin
        basis.push_back(combo);
      end else begin
        top = $clog2(vector + 1) - 1;
        pivot[top] = vector;
        pivot_combo[top] = combo;
      end
    end
  endfunction

  function automatic int kernel_pick(int basis[$]);
    int combo = 0;
    foreach (basis[b])
      if ($urandom_range(0, 1))
        combo ^= basis[b];
    return combo;
  endfunction

  function automatic op_t order_for_key(int key);
    op_t op = blank_op();
    op.account = key & ((1 << SUR_ACCT_W) - 1);
    op.symbol  = key >> SUR_ACCT_W;
    op.buy     = $urandom_range(0, 1);
    op.qty     = $urandom_range(1, 1000);
    op.notional = op.qty * 7;
    return op;
  endfunction

  // R2: in each round a group of distinct keys that share both candidate
  // sets, plus keys that share only one of them, inserted one per slot in
  // random order, so every insert meets claims of the same sets in flight.
  task automatic run_set_share(int rounds);
    int both [$];
    int first [$];
    int second [$];
    int group [$];
    int seed_key;
    op_t op;
    hash_kernel(2, both);
    hash_kernel(0, first);
    hash_kernel(1, second);
    if (both.size() < 3)
      fail($sformatf("set_share: kernel of both hashes has only %0d dimensions", both.size()));
    for (int r = 0; r < rounds; r++) begin
      seed_key = (int'($urandom_range(0, SYMBOLS - 1)) << SUR_ACCT_W) | $urandom_range(0, ACCOUNTS - 1);
      group.delete();
      for (int k = 0; k < 2 * SUR_POS_WAYS + 2; k++)
        group.push_back(seed_key ^ kernel_pick(both));
      for (int k = 0; k < 3; k++) begin
        group.push_back(seed_key ^ kernel_pick(first));
        group.push_back(seed_key ^ kernel_pick(second));
      end
      foreach (group[k]) begin
        if (k < 2 * SUR_POS_WAYS + 2 && (hash0(group[k]) != hash0(seed_key) || hash1(group[k]) != hash1(seed_key)))
          fail($sformatf("set_share: key %07h does not share both sets of %07h", group[k], seed_key));
        if (k >= 2 * SUR_POS_WAYS + 2 && hash0(group[k]) != hash0(seed_key) && hash1(group[k]) != hash1(seed_key))
          fail($sformatf("set_share: key %07h shares no set of %07h", group[k], seed_key));
      end
      group.shuffle();
      foreach (group[k]) begin
        wait_room();
        op = order_for_key(group[k]);
        op.other_ok = $urandom_range(0, 4) != 0;
        push_op(op);
        if ($urandom_range(0, 4) == 0) begin
          op = order_for_key(group[$urandom_range(0, group.size() - 1)]);
          op.kind = SUR_OP_CTL_POS_READ;
          push_op(op);
        end
      end
    end
  endtask

  // Orders of an account moved to another group with working orders
  task automatic run_group_move(int count);
    op_t op;
    for (int i = 0; i < count; i++) begin
      wait_room();
      op = blank_op();
      case (i % 3)
        0: begin
          op.account = 11;
          op.group = (i < count / 3) ? 12'd7 : 12'd8;
        end
        1: begin
          op.account = 12;
          op.group = 12'd20 + (i / 30);
          op.other_ok = i > count / 2;
        end
        default: begin
          op.account = 13;
          op.group = (i / 9) % 2 == 0 ? 12'd1 : 12'd2;
          op.kind = $urandom_range(0, 2) == 0 ? SUR_OP_CANCEL : SUR_OP_NEW;
        end
      endcase
      op.symbol = $urandom_range(0, 2);
      op.buy = $urandom_range(0, 1);
      push_op(op);
    end
  endtask

  // Many distinct keys on few sets: the position table fills up.
  task automatic run_pos_full(int count);
    op_t op;
    for (int i = 0; i < count; i++) begin
      wait_room();
      op = blank_op();
      op.account  = $urandom_range(0, ACCOUNTS - 1);
      op.symbol   = $urandom_range(0, 31);
      op.buy      = $urandom_range(0, 1);
      op.qty      = $urandom_range(1, 50);
      op.notional = op.qty;
      op.other_ok = $urandom_range(0, 5) != 0;
      if ($urandom_range(0, 9) == 0)
        op.kind = SUR_OP_CTL_POS_READ;
      push_op(op);
    end
  endtask

  // Random mixes over a small pool, with wide values and unknown keys.
  task automatic run_random(int count);
    op_t op;
    int accounts [6];
    int symbols [5];
    foreach (accounts[a])
      accounts[a] = $urandom_range(0, ACCOUNTS - 1);
    accounts[5] = ACCOUNTS + $urandom_range(0, 100);
    foreach (symbols[s])
      symbols[s] = $urandom_range(0, SYMBOLS - 1);
    symbols[4] = SYMBOLS + $urandom_range(0, 100);
    for (int i = 0; i < count; i++) begin
      wait_room();
      if ($urandom_range(0, 9) == 0)
        push_idle();
      op = blank_op();
      op.kind    = random_kind();
      op.account = accounts[$urandom_range(0, 5)];
      op.symbol  = symbols[$urandom_range(0, 4)];
      op.buy     = $urandom_range(0, 1);
      op.qty     = $urandom_range(1, 1 << $urandom_range(1, 30));
      case ($urandom_range(0, 3))
        0: op.notional = {$urandom, $urandom};
        1: op.notional = 64'd0;
        default: op.notional = op.qty * $urandom_range(1, 100000);
      endcase
      op.group    = $urandom_range(0, 1);
      op.other_ok = $urandom_range(0, 9) != 0;
      if ($urandom_range(0, 2) == 0) begin
        op.max_buy      = {$urandom, $urandom};
        op.max_sell     = {$urandom, $urandom};
        op.credit       = {$urandom, $urandom};
        op.max_position = {$urandom, $urandom};
        op.max_working  = $urandom;
      end else begin
        edge_limits(op);
      end
      push_op(op);
    end
  endtask

  `include "ecc_lane_pick.svh"

  task automatic inject_exp(int account, bit double);
    int bit_a;
    int bit_b;
    pick_bits(EXP_DATA_W, bit_a, bit_b);
    if (!double)
      bit_b = -1;
    dut.u_acc.u_table.inject(account, bit_a, bit_b);
    bad_exp[account] = double ? 2 : 1;
  endtask

  task automatic inject_pos(int sub, int set, bit double);
    int bit_a;
    int bit_b;
    pick_bits(POS_DATA_W, bit_a, bit_b);
    if (!double)
      bit_b = -1;
    if (sub != 0)
      dut.u_pos.gen_sub[1].u_table.inject(set, bit_a, bit_b);
    else
      dut.u_pos.gen_sub[0].u_table.inject(set, bit_a, bit_b);
    bad_pos[sub][set] = double ? 2 : 1;
  endtask

  // Single and double errors in exposure and position words, then traffic
  // on the keys that use them.
  task automatic run_ecc(int rounds);
    op_t op;
    int account;
    int symbol;
    int key;
    int sub;
    for (int r = 0; r < rounds; r++) begin
      drain();
      hold = 1'b1;
      // a second flip in a word that already holds one could make a double
      // that the model does not know of, so only clean words are hit
      do begin
        account = $urandom_range(0, ACCOUNTS - 1);
        symbol = $urandom_range(0, 63);
        key = key_of(account, symbol);
        sub = $urandom_range(0, 1);
      end while (r % 4 < 2 ? bad_exp[account] != 0 : bad_pos[sub][set_of(key, sub)] != 0);
      case (r % 4)
        0: inject_exp(account, 1'b0);
        1: inject_exp(account, 1'b1);
        2: inject_pos(sub, set_of(key, sub), 1'b0);
        default: inject_pos(sub, set_of(key, sub), 1'b1);
      endcase
      @(posedge clk);
      hold = 1'b0;
      for (int i = 0; i < 12; i++) begin
        wait_room();
        op = blank_op();
        op.kind     = random_kind();
        op.account  = account;
        op.symbol   = $urandom_range(0, 3) == 0 ? $urandom_range(0, 63) : symbol;
        op.buy      = $urandom_range(0, 1);
        op.notional = $urandom_range(1, 1000);
        op.other_ok = $urandom_range(0, 5) != 0;
        push_op(op);
      end
    end
  endtask

  // B1: random keys at half load of both sub-tables, and the same count
  // with one choice only, on the model
  task automatic run_load(int count);
    op_t op;
    int keys [int];
    int key;
    int single_full;
    int single_taken [int];
    int placed;
    while (keys.size() < count) begin
      key = $urandom_range(0, (1 << KEY_W) - 1);
      if ((key & ((1 << SUR_ACCT_W) - 1)) < ACCOUNTS)
        keys[key] = 1;
    end
    foreach (keys[k]) begin
      wait_room();
      op = order_for_key(k);
      push_op(op);
    end
    drain();
    single_full = 0;
    placed = 0;
    foreach (keys[k]) begin
      if (!single_taken.exists(hash0(k)))
        single_taken[hash0(k)] = 0;
      if (single_taken[hash0(k)] >= 2 * SUR_POS_WAYS)
        single_full++;
      else
        single_taken[hash0(k)]++;
    end
    foreach (keys[k])
      if (m_pos.exists(k))
        placed++;
    $display("load: %0d keys in 2 x %0d sets x %0d ways: %0d placed, %0d full (one %0d-way hash of the same size: %0d full)",
             count, POS_SETS, SUR_POS_WAYS, placed, reason_count[SUR_RSN_POSITION_FULL],
             2 * SUR_POS_WAYS, single_full);
  endtask

  // B1 at full size on the model alone: 64K random positions in
  // 2 x 16K sets x 4 ways, against one 16K x 4 hash of half the size
  task automatic full_size_load();
    localparam int FULL_SETS = 16384;
    int taken0 [int];
    int taken1 [int];
    int single [int];
    int seen [int];
    int two_full;
    int one_full;
    int key;
    int f;
    int r;
    two_full = 0;
    one_full = 0;
    while (seen.size() < 65536) begin
      key = $urandom_range(0, (1 << KEY_W) - 1);
      if (seen.exists(key))
        continue;
      seen[key] = 1;
      f = hash_at(key, 1'b0, $clog2(FULL_SETS));
      r = hash_at(key, 1'b1, $clog2(FULL_SETS));
      if (!taken0.exists(f)) taken0[f] = 0;
      if (!taken1.exists(r)) taken1[r] = 0;
      if (!single.exists(f)) single[f] = 0;
      if (taken0[f] == 4 && taken1[r] == 4)
        two_full++;
      else if (taken1[r] < taken0[f])
        taken1[r]++;
      else
        taken0[f]++;
      if (single[f] == 4)
        one_full++;
      else
        single[f]++;
    end
    $display("load at full size: 65536 random positions, two-choice 2 x 16384 x 4: %0d full; one 16384 x 4 hash: %0d full",
             two_full, one_full);
    if (two_full != 0)
      fail($sformatf("two-choice placement left %0d of 65536 positions without a way", two_full));
  endtask

  // B1 at full size: distinct random keys, each order opening its own
  // position, with every limit open, so any reject is a failure
  task automatic run_place_full(int count);
    op_t op;
    int keys [int];
    int key;
    int sub_count [2];
    int full_sets [2];
    int rejected;
    while (keys.size() < count) begin
      key = (int'($urandom_range(0, SYMBOLS - 1)) << SUR_ACCT_W) | $urandom_range(0, ACCOUNTS - 1);
      if (keys.exists(key))
        continue;
      keys[key] = 1;
      wait_room();
      op = order_for_key(key);
      push_op(op);
    end
    drain();

    sub_count = '{0, 0};
    foreach (m_pos[k])
      sub_count[m_pos[k].sub]++;
    full_sets = '{0, 0};
    for (int s = 0; s < POS_SETS; s++)
      for (int t = 0; t < 2; t++)
        if (m_taken[t][s] == SUR_POS_WAYS)
          full_sets[t]++;
    rejected = 0;
    foreach (reason_count[r])
      if (r != int'(SUR_RSN_NONE))
        rejected += reason_count[r];
    $display("place_full: %0d keys in 2 x %0d sets x %0d ways: %0d placed (%0d in sub-table 0, %0d in sub-table 1), %0d rejected, %0d position full; full sets %0d and %0d",
             count, POS_SETS, SUR_POS_WAYS, m_pos.size(), sub_count[0], sub_count[1], rejected,
             reason_count[SUR_RSN_POSITION_FULL], full_sets[0], full_sets[1]);
    if (rejected != 0 || reason_count[SUR_RSN_NONE] != count)
      fail($sformatf("%0d of %0d orders passed, %0d rejected", reason_count[SUR_RSN_NONE], count, rejected));
    if (m_pos.size() != count)
      fail($sformatf("%0d positions held, expected %0d", m_pos.size(), count));
  endtask

  // Dense keys: every pair of accounts 1..A and symbols 1..S, A x S the
  // nominal half load of the table, opened in account-major or symbol-major
  // order. None may be refused and every one must be found by a read.
  task automatic run_dense(string major);
    op_t op;
    int half_load;
    int accounts;
    int symbols;
    int outer;
    int inner;
    int found_before;
    int first_order;
    int refused;
    half_load = POS_SETS * SUR_POS_WAYS;
    accounts = 1 << ((SET_W + 3) / 2);
    symbols = half_load / accounts;
    if (accounts >= ACCOUNTS || symbols >= SYMBOLS || !(major inside {"account", "symbol"})) begin
      fail($sformatf("dense: no block of %0d x %0d pairs in %0d accounts and %0d symbols, %s-major",
                     accounts, symbols, ACCOUNTS, SYMBOLS, major));
      return;
    end
    outer = major == "account" ? accounts : symbols;
    inner = major == "account" ? symbols : accounts;

    first_order = ops.size();
    for (int o = 1; o <= outer; o++)
      for (int i = 1; i <= inner; i++) begin
        wait_room();
        op = blank_op();
        op.account = major == "account" ? o : i;
        op.symbol = major == "account" ? i : o;
        op.qty = 1 + (o + i) % 50;
        op.notional = op.qty * 10;
        push_op(op);
      end
    drain();
    refused = 0;
    for (int id = first_order; id < ops.size(); id++)
      if (ops[id].reason == SUR_RSN_POSITION_FULL)
        refused++;

    found_before = pos_found_reads;
    for (int a = 1; a <= accounts; a++)
      for (int y = 1; y <= symbols; y++)
        push_read(SUR_OP_CTL_POS_READ, a, y);
    drain();

    $display("dense: %0d accounts x %0d symbols, %s-major, in 2 x %0d sets x %0d ways: %0d placed, %0d refused as position full (%0d on the model), %0d found by a read",
             accounts, symbols, major, POS_SETS, SUR_POS_WAYS, m_pos.size(), refused,
             reason_count[SUR_RSN_POSITION_FULL], pos_found_reads - found_before);
    if (refused != 0 || reason_count[SUR_RSN_POSITION_FULL] != 0 || reason_count[SUR_RSN_NONE] != half_load)
      fail($sformatf("dense: %0d of %0d orders refused as position full, %0d on the model", refused, half_load,
                     reason_count[SUR_RSN_POSITION_FULL]));
    for (int a = 1; a <= accounts; a++)
      for (int y = 1; y <= symbols; y++)
        if (!m_pos.exists(key_of(a, y)))
          fail($sformatf("dense: account %0d symbol %0d holds no position", a, y));
    if (pos_found_reads - found_before != half_load)
      fail($sformatf("dense: %0d of %0d pairs found by a read", pos_found_reads - found_before, half_load));
  endtask

  // ---------------------------------------------------------------------------
  // Execution reports
  // ---------------------------------------------------------------------------

  // an order whose reservation is its quantity times its price, as sur_wot
  // keeps it
  function automatic op_t priced_order(int account, int symbol, bit wide);
    op_t op = blank_op();
    op.kind     = $urandom_range(0, 3) == 0 ? SUR_OP_REPLACE : SUR_OP_NEW;
    op.account  = account;
    op.symbol   = symbol;
    op.buy      = $urandom_range(0, 1);
    op.qty      = wide ? $urandom_range(1, 1 << 20) : $urandom_range(1, 1000);
    op.price    = $urandom_range(1, 100000);
    op.notional = 64'(op.qty) * op.price;
    return op;
  endfunction

  // a live record, mostly one of the latest so that reports meet in
  // consecutive slots; -1 when none is found
  function automatic int pick_handle(int account);
    int h;
    int first;
    int found [$];
    if (records.size() == 0)
      return -1;
    if (account >= 0) begin
      foreach (records[r])
        if (records[r].live && records[r].account == account)
          found.push_back(r);
      return found.size() == 0 ? -1 : found[$urandom_range(0, found.size() - 1)];
    end
    for (int t = 0; t < 40; t++) begin
      first = t < 20 ? (records.size() > 6 ? records.size() - 6 : 0) : 0;
      h = $urandom_range(first, records.size() - 1);
      if (records[h].live && (account < 0 || records[h].account == account))
        return h;
    end
    return -1;
  endfunction

  // a report on one record, the kind drawn from the mode's mix
  function automatic op_t report_on(int handle, string mode);
    op_t op = blank_op();
    record_t r = records[handle];
    int pick = $urandom_range(0, 99);
    op.handle    = handle;
    op.key_valid = 1'b1;
    op.account   = 0;
    op.symbol    = 0;
    op.other_ok  = $urandom_range(0, 9) != 0;
    op.price     = $urandom_range(1, 200000);
    op.leaves    = $urandom;
    if (mode == "fill" || mode == "credit")
      pick = pick < 80 ? 0 : $urandom_range(0, 99);
    else if (mode == "close")
      pick = pick < 20 ? 0 : $urandom_range(20, 99);
    if (pick < 30) begin
      op.kind = SUR_OP_EV_FILL;
      case ($urandom_range(0, 3))
        0, 1: op.qty = r.leaves > 1 ? $urandom_range(1, r.leaves - 1) : 1;
        2: op.qty = r.leaves;
        default: op.qty = r.leaves + $urandom_range(1, 1000);
      endcase
      if (op.qty == 0 || op.qty[31])
        op.qty = 1;
      // in credit mode mostly products that reach 2^64 only in sum
      if (mode == "credit")
        op.price = $urandom_range(0, 15) == 0 ? {2'b00, 30'($urandom), 32'($urandom)}
                                               : 64'(1) << $urandom_range(40, 45);
    end else if (pick < 42) begin
      op.kind   = SUR_OP_EV_REPL_SET;
      op.leaves = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(0, r.leaves);
    end else if (pick < 72) begin
      case ($urandom_range(0, 4))
        0: op.kind = SUR_OP_EV_CANCEL_ACK;
        1: op.kind = SUR_OP_EV_UNSOL_CANCEL;
        2: op.kind = SUR_OP_EV_EXCH_REJECT;
        3: op.kind = SUR_OP_EV_REPL_CLOSE;
        default: op.kind = SUR_OP_EV_REPL_REJECT;
      endcase
    end else begin
      case ($urandom_range(0, 5))
        0: op.kind = SUR_OP_EV_ACK;
        1: op.kind = SUR_OP_EV_CANCEL_REJ;
        2: op.kind = SUR_OP_EV_REPL_RESTORE;
        3: op.kind = SUR_OP_EV_REF_PRICE;
        4: op.kind = SUR_OP_EV_BAD;
        default: begin
          // a token at ORDERS or above: no record, nothing read
          op.kind = SUR_OP_EV_FILL;
          op.qty = 1;
          op.key_valid = 1'b0;
        end
      endcase
      // sur_wot may flag a replace restore, which uses no exposure words
      if (op.kind != SUR_OP_EV_REPL_RESTORE && op.kind != SUR_OP_EV_FILL)
        op.key_valid = op.kind inside {SUR_OP_EV_ACK, SUR_OP_EV_CANCEL_REJ};
      else if (op.kind == SUR_OP_EV_REPL_RESTORE)
        op.key_valid = $urandom_range(0, 1);
    end
    return op;
  endfunction

  function automatic op_t locate_op(int account, int symbol, longint delta);
    op_t op = blank_op();
    op.kind    = SUR_OP_CTL_LOCATE;
    op.account = account;
    op.symbol  = symbol;
    op.record[SUR_LC_DELTA +: SUR_LOCATE_W] = delta[SUR_LOCATE_W-1:0];
    return op;
  endfunction

  // a short sale's quantity at or just past the locate still free
  function automatic logic [31:0] near_locate(int key);
    longint room = m_pos[key].locate - longint'(m_pos[key].short) + $urandom_range(0, 2) - 1;
    return room < 1 ? 32'd1 : room > 1000000 ? 32'd1000000 : 32'(room);
  endfunction

  // Orders and reports back to back over a few accounts and symbols, with
  // limits put around the serial state, so that every check and every
  // record hangs on the operations one and two ahead.
  task automatic run_events(int count, string mode);
    op_t op;
    int a;
    int accounts [12];
    int symbols [12];
    int handle;
    int pick;
    int width;
    int last_table;
    bit long_sale [12];
    width = mode == "same_key" ? 1 : mode == "credit" ? 12 : 3;
    foreach (accounts[a])
      accounts[a] = $urandom_range(0, ACCOUNTS - 1);
    foreach (symbols[s])
      symbols[s] = $urandom_range(0, SYMBOLS - 1);
    foreach (long_sale[a])
      long_sale[a] = $urandom_range(0, 1);
    last_table = -LAST_STAGE - 2;
    for (int i = 0; i < count; i++) begin
      wait_room();
      if ($urandom_range(0, 19) == 0)
        push_idle();
      pick = $urandom_range(0, 99);
      handle = pick < 35 ? -1 : pick_handle(-1);
      // short sales: a third of the sells, the long-sale flag on half the
      // accounts, and LOCATE commands on the same pairs, spaced as sur_csr
      // spaces them
      if (mode == "short" && pick >= 30 && pick < 35 && i - last_table <= LAST_STAGE + 1)
        pick = 0;
      if (handle < 0) begin
        a = $urandom_range(0, width - 1);
        op = priced_order(accounts[a], symbols[$urandom_range(0, width - 1)], mode == "credit");
        op.other_ok = $urandom_range(0, 9) != 0;
        if ($urandom_range(0, 2) == 0)
          edge_limits(op);
        if (mode == "short") begin
          op.long_sale = long_sale[a];
          if (!op.buy && $urandom_range(0, 1))
            op.short = 1'b1;
          if (op.short && m_pos.exists(key_of(op.account, op.symbol)) && $urandom_range(0, 1))
            op.qty = near_locate(key_of(op.account, op.symbol));
          op.notional = 64'(op.qty) * op.price;
        end
        if (pick >= 30 && pick < 35) begin
          last_table = i;
          if (mode == "short" && pick < 34) begin
            op = locate_op(op.account, op.symbol, longint'($urandom_range(0, 900)) - 300);
            if ($urandom_range(0, 5) == 0)
              op.symbol = symbols[$urandom_range(0, 11)];
          end else begin
            op.kind = pick < 32 ? SUR_OP_CTL_EXP_READ : SUR_OP_CTL_POS_READ;
          end
        end
      end else begin
        op = report_on(handle, mode);
      end
      push_op(op);
    end
  endtask

  // An account moved to another group: its orders in the new group fail
  // until reports have closed every order of the old one, and reports that
  // do not close leave the move blocked.
  task automatic run_ev_group_move(int rounds);
    op_t op;
    int account;
    int handle;
    int pick;
    logic [11:0] group;
    account = 21;
    group = 1;
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 6; k++) begin
        wait_room();
        op = priced_order(account, $urandom_range(0, 3), 1'b0);
        op.group = group;
        op.kind = SUR_OP_NEW;
        push_op(op);
      end
      drain();
      group = group + 1;
      for (int i = 0; i < 400 && !(m_working[account] != 0 && m_group[account] == group); i++) begin
        wait_room();
        handle = pick_handle(account);
        pick = $urandom_range(0, 3);
        if (handle >= 0 && pick == 0) begin
          op = report_on(handle, "close");
          op.kind = SUR_OP_EV_CANCEL_ACK;
          op.other_ok = 1'b1;
        end else if (handle >= 0 && pick == 1) begin
          // reports that leave the order working
          op = report_on(handle, "close");
          op.other_ok = 1'b1;
          case ($urandom_range(0, 2))
            0: op.kind = SUR_OP_EV_ACK;
            1: begin
              op.kind = SUR_OP_EV_FILL;
              op.qty = records[handle].leaves > 1 ? records[handle].leaves - 1 : 1;
            end
            default: begin
              op.kind = SUR_OP_EV_REPL_SET;
              op.leaves = records[handle].leaves > 1 ? records[handle].leaves - 1 : 1;
            end
          endcase
        end else begin
          op = priced_order(account, $urandom_range(0, 3), 1'b0);
          op.group = group;
          op.kind = SUR_OP_NEW;
        end
        push_op(op);
      end
      drain();
      if (m_group[account] != group || m_working[account] == 0)
        fail($sformatf("group move to %0d did not complete: group %0d, %0d working", group,
                       m_group[account], m_working[account]));
    end
    if (reason_count[SUR_RSN_GROUP_MOVE] == 0)
      fail("no order met a group move");
  endtask

  // Errors in exposure and position words that reports read. Each round
  // takes a fresh account, since a double-bit error stays until a write
  // that no operation on the word can make.
  task automatic run_ev_ecc(int rounds);
    op_t op;
    int handle;
    int account;
    int symbol;
    int key;
    int sub;
    int tries;
    for (int r = 0; r < rounds; r++) begin
      tries = 0;
      do begin
        account = $urandom_range(0, ACCOUNTS - 1);
        symbol = $urandom_range(0, 63);
        key = key_of(account, symbol);
        sub = $urandom_range(0, 1);
        tries++;
      end while (tries < 10000 && (bad_exp[account] != 0 || bad_pos[0][hash0(key)] != 0 || bad_pos[1][hash1(key)] != 0));
      if (tries == 10000) begin
        fail($sformatf("ev_ecc: no clean account and sets left after %0d rounds", r));
        return;
      end
      for (int k = 0; k < 4; k++) begin
        wait_room();
        op = priced_order(account, k == 0 ? symbol : $urandom_range(0, 63), 1'b0);
        op.kind = SUR_OP_NEW;
        push_op(op);
      end
      drain();
      hold = 1'b1;
      case (r % 4)
        0: inject_exp(account, 1'b0);
        1: inject_exp(account, 1'b1);
        2: inject_pos(sub, set_of(key, sub), 1'b0);
        default: inject_pos(sub, set_of(key, sub), 1'b1);
      endcase
      @(posedge clk);
      hold = 1'b0;
      for (int i = 0; i < 12; i++) begin
        wait_room();
        handle = pick_handle(account);
        if (handle >= 0 && $urandom_range(0, 3) != 0) begin
          op = report_on(handle, "mixed");
        end else begin
          op = priced_order(account, $urandom_range(0, 1) ? symbol : $urandom_range(0, 63), 1'b0);
          op.kind = SUR_OP_NEW;
        end
        push_op(op);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Short sales
  // ---------------------------------------------------------------------------

  function automatic op_t side_order(int account, int symbol, int qty, int side, bit long_sale);
    op_t op = blank_op();
    op.account   = account;
    op.symbol    = symbol;
    op.qty       = qty;
    op.buy       = side == 1;
    op.short     = side == 3;
    op.long_sale = long_sale;
    op.price     = 10;
    op.notional  = 64'(qty) * op.price;
    return op;
  endfunction

  function automatic op_t fill_op(int handle, int qty);
    op_t op = blank_op();
    op.kind      = SUR_OP_EV_FILL;
    op.handle    = handle;
    op.key_valid = 1'b1;
    op.qty       = qty;
    op.price     = 10;
    return op;
  endfunction

  // push an operation and give its index
  function automatic int queue_op(op_t op);
    if (!account_ok(op) || !symbol_ok(op))
      op.other_ok = 1'b0;
    ops.push_back(op);
    pending.push_back(ops.size() - 1);
    return ops.size() - 1;
  endfunction

  task automatic expect_seen(int id, logic [7:0] reason, string label);
    if (ops[id].reason !== reason)
      fail($sformatf("%s: reason %02h, expected %02h", label, ops[id].reason, reason));
  endtask

  task automatic expect_status(int id, logic [3:0] status, string label);
    if (ops[id].status !== status)
      fail($sformatf("%s: status %b, expected %b", label, ops[id].status, status));
  endtask

  // the handle an order took, after the pipeline has drained
  function automatic int handle_of(int id);
    for (int h = records.size() - 1; h >= 0; h--)
      if (records[h].live && records[h].account == ops[id].account && records[h].symbol == ops[id].symbol
          && records[h].leaves == ops[id].qty && records[h].short == ops[id].short)
        return h;
    return -1;
  endfunction

  // a pair given a locate, with a short sale of 100 accepted on it
  task automatic working_short(int account, int symbol, longint locate, output int id);
    id = queue_op(locate_op(account, symbol, locate));
    drain();
    id = queue_op(side_order(account, symbol, 100, 3, 1'b0));
    drain();
  endtask

  // a symbol whose key has both candidate sets empty and clean
  function automatic int fresh_symbol(int account);
    int key;
    for (int symbol = 100; symbol < SYMBOLS; symbol++) begin
      key = key_of(account, symbol);
      if (!m_pos.exists(key) && m_taken[0][hash0(key)] == 0 && m_taken[1][hash1(key)] == 0
          && bad_pos[0][hash0(key)] == 0 && bad_pos[1][hash1(key)] == 0)
        return symbol;
    end
    fail($sformatf("no symbol of account %0d has both position sets empty", account));
    return 0;
  endfunction

  // Flips in the locate or open short of one way of a set, both in one
  // 64-bit lane for a double.
  task automatic inject_pos_short_fields(int sub, int set, int way, bit double);
    int base;
    int bit_a;
    int bit_b;
    base = way * POS_WAY_W + 1 + KEY_W + SUR_POS_LOCATE;
    do begin
      bit_a = base + $urandom_range(0, SUR_LOCATE_W + SUR_OPEN_SHORT_W - 1);
      bit_b = base + $urandom_range(0, SUR_LOCATE_W + SUR_OPEN_SHORT_W - 1);
    end while (bit_b == bit_a || bit_a / 64 != bit_b / 64);
    if (!double)
      bit_b = -1;
    if (sub != 0)
      dut.u_pos.gen_sub[1].u_table.inject(set, bit_a, bit_b);
    else
      dut.u_pos.gen_sub[0].u_table.inject(set, bit_a, bit_b);
    bad_pos[sub][set] = double ? 2 : 1;
  endtask

  // A LOCATE alone, then again right behind an accepted order on a key of
  // other sets, so that both versions of its outcome are used.
  task automatic locate_both(int account, int symbol, longint delta, logic [3:0] status, string label);
    op_t op;
    int id;
    int other;
    id = queue_op(locate_op(account, symbol, delta));
    drain();
    expect_status(id, status, label);
    other = key_of(account, 0);
    for (int s = 0; s < 64; s++) begin
      other = key_of(account, s);
      if (hash0(other) != hash0(key_of(account, symbol)) && hash1(other) != hash1(key_of(account, symbol))
          && bad_pos[0][hash0(other)] == 0 && bad_pos[1][hash1(other)] == 0
          && (m_pos.exists(other) || m_taken[0][hash0(other)] < SUR_POS_WAYS || m_taken[1][hash1(other)] < SUR_POS_WAYS))
        break;
    end
    op = side_order(account, other >> SUR_ACCT_W, 1, 1, 1'b0);
    id = queue_op(op);
    id = queue_op(locate_op(account, symbol, delta));
    drain();
    if (!ops[id - 1].commit)
      fail($sformatf("%s: the order ahead was not accepted", label));
    expect_status(id, status, {label, " behind an order"});
  endtask

  // The locate and long-sale checks, and the fills and LOCATE commands one
  // slot ahead of an order that must see them.
  task automatic run_short_cases();
    op_t op;
    int account;
    int symbol;
    int key;
    int id [8];
    int handle;
    int keys [$];
    int both [$];
    int seed_key;
    int set;
    int sub;

    // up to the locate and one past it, in consecutive slots
    account = 30 % ACCOUNTS;
    symbol = fresh_symbol(account);
    id[0] = queue_op(locate_op(account, symbol, 150));
    drain();
    expect_status(id[0], 4'b0000, "LC1 LOCATE");
    id[0] = queue_op(side_order(account, symbol, 100, 3, 1'b0));
    id[1] = queue_op(side_order(account, symbol, 50, 3, 1'b0));
    id[2] = queue_op(side_order(account, symbol, 1, 3, 1'b0));
    id[3] = queue_op(side_order(account, symbol + 1, 1, 3, 1'b0));
    drain();
    expect_seen(id[0], SUR_RSN_NONE, "LC1 short 100");
    expect_seen(id[1], SUR_RSN_NONE, "LC1 short 50 up to the locate");
    expect_seen(id[2], SUR_RSN_LOCATE, "LC1 short 1 past the locate");
    expect_seen(id[3], SUR_RSN_LOCATE, "LC1 short on a pair without an entry");

    // the long-sale flag off and on; a short sale is not a long sale
    account = 31 % ACCOUNTS;
    symbol = fresh_symbol(account);
    id[0] = queue_op(side_order(account, symbol, 100, 2, 1'b0));
    id[1] = queue_op(side_order(account, symbol, 100, 2, 1'b1));
    id[2] = queue_op(side_order(account, symbol, 300, 1, 1'b1));
    drain();
    expect_seen(id[0], SUR_RSN_NONE, "long sale, flag off");
    expect_seen(id[1], SUR_RSN_LONG_SALE, "long sale, flag on, nothing held");
    handle = handle_of(id[2]);
    id[0] = queue_op(fill_op(handle, 300));
    id[1] = queue_op(side_order(account, symbol, 200, 2, 1'b1));
    id[2] = queue_op(side_order(account, symbol, 1, 2, 1'b1));
    id[3] = queue_op(side_order(account, symbol, 50, 3, 1'b1));
    drain();
    expect_seen(id[1], SUR_RSN_NONE, "long sale covered by the fill just ahead");
    expect_seen(id[2], SUR_RSN_LONG_SALE, "long sale one past the holding");
    expect_seen(id[3], SUR_RSN_LOCATE, "short sale under the long-sale flag");
    op = side_order(account, symbol, 1, 2, 1'b1);
    op.max_position = 0;
    id[1] = queue_op(op);
    drain();
    expect_seen(id[1], SUR_RSN_POSITION, "POSITION ranks ahead of LONG_SALE");

    // LC2: a fill of 100 on S1, then S2 of 100 in the next slot
    account = 32 % ACCOUNTS;
    symbol = fresh_symbol(account);
    working_short(account, symbol, 150, id[0]);
    handle = handle_of(id[0]);
    id[0] = queue_op(fill_op(handle, 100));
    id[1] = queue_op(side_order(account, symbol, 100, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_LOCATE, "LC2 short after a fill");
    key = key_of(account, symbol);
    if (m_pos[key].locate != 50 || m_pos[key].short != 0)
      fail($sformatf("LC2: locate %0d open short %0d, expected 50 and 0", m_pos[key].locate, m_pos[key].short));

    // LC2 with a LOCATE of -100 just ahead
    account = 33 % ACCOUNTS;
    symbol = fresh_symbol(account);
    working_short(account, symbol, 150, id[0]);
    id[0] = queue_op(locate_op(account, symbol, -100));
    id[1] = queue_op(side_order(account, symbol, 50, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_LOCATE, "LC2 short after a LOCATE of -100");
    id[0] = queue_op(locate_op(account, symbol, 100));
    id[1] = queue_op(side_order(account, symbol, 50, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_NONE, "short after a LOCATE of +100");

    // an overfill just ahead closes the gap between open short and locate
    account = 34 % ACCOUNTS;
    symbol = fresh_symbol(account);
    working_short(account, symbol, 150, id[0]);
    handle = handle_of(id[0]);
    id[0] = queue_op(fill_op(handle, 150));
    id[1] = queue_op(side_order(account, symbol, 10, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_LOCATE, "short after an overfill");

    // LC4: the overfill leaves the locate at -50, and +50 funds nothing
    account = 35 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    working_short(account, symbol, 100, id[0]);
    handle = handle_of(id[0]);
    id[0] = queue_op(fill_op(handle, 150));
    drain();
    if (m_pos[key].locate != -50 || m_pos[key].short != 0)
      fail($sformatf("LC4: locate %0d open short %0d, expected -50 and 0", m_pos[key].locate, m_pos[key].short));
    id[0] = queue_op(locate_op(account, symbol, 50));
    id[1] = queue_op(side_order(account, symbol, 1, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_LOCATE, "LC4 short after +50 on -50");
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();

    // the locate held at both ends of its range, by commands and by a fill
    account = 36 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    id[0] = queue_op(locate_op(account, symbol, LOCATE_MAX));
    drain();
    id[0] = queue_op(locate_op(account, symbol, LOCATE_MAX));
    drain();
    if (m_pos[key].locate != LOCATE_MAX)
      fail($sformatf("locate %0d after two steps of the maximum", m_pos[key].locate));
    id[0] = queue_op(side_order(account, symbol, 100, 3, 1'b0));
    drain();
    handle = handle_of(id[0]);
    id[0] = queue_op(locate_op(account, symbol, LOCATE_MIN));
    drain();
    id[0] = queue_op(locate_op(account, symbol, LOCATE_MIN));
    drain();
    id[0] = queue_op(fill_op(handle, 60));
    drain();
    if (m_pos[key].locate != LOCATE_MIN)
      fail($sformatf("locate %0d after a fill at the minimum", m_pos[key].locate));
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();

    // LC5: a LOCATE on a pair not found beside a set with a double-bit error
    account = 37 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    hold = 1'b1;
    inject_pos(0, hash0(key), 1'b1);
    @(posedge clk);
    hold = 1'b0;
    locate_both(account, symbol, 100, 4'b0001, "LC5 LOCATE beside a double");
    if (m_pos.exists(key))
      fail("LC5: the LOCATE created an entry");
    id[0] = queue_op(side_order(account, symbol, 10, 3, 1'b0));
    drain();
    expect_seen(id[0], SUR_RSN_ECC, "LC5 short sale on the damaged set");

    // a pair found in a clean set while its other set has a double-bit error
    account = 38 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    id[0] = queue_op(locate_op(account, symbol, 10));
    drain();
    sub = m_pos[key].sub;
    hold = 1'b1;
    inject_pos(!sub, set_of(key, !sub), 1'b1);
    @(posedge clk);
    hold = 1'b0;
    locate_both(account, symbol, 5, 4'b0001, "LOCATE found beside a double");
    if (m_pos[key].locate != 20)
      fail($sformatf("LOCATE beside a double: locate %0d, expected 20", m_pos[key].locate));

    // the pair held only in a set with a double-bit error: no write
    hold = 1'b1;
    inject_pos_short_fields(sub, set_of(key, sub), 0, 1'b1);
    @(posedge clk);
    hold = 1'b0;
    locate_both(account, symbol, 5, 4'b0001, "LOCATE on a pair in a damaged set");
    if (bad_pos[sub][set_of(key, sub)] != 2)
      fail("LOCATE on a pair in a damaged set: the model wrote the set");

    // single-bit errors in the locate and open short are corrected
    account = 39 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    working_short(account, symbol, 400, id[0]);
    sub = m_pos[key].sub;
    hold = 1'b1;
    inject_pos_short_fields(sub, set_of(key, sub), 0, 1'b0);
    @(posedge clk);
    hold = 1'b0;
    id[0] = queue_op(side_order(account, symbol, 300, 3, 1'b0));
    id[1] = queue_op(side_order(account, symbol, 1, 3, 1'b0));
    drain();
    expect_seen(id[0], SUR_RSN_NONE, "short up to the locate after a corrected flip");
    expect_seen(id[1], SUR_RSN_LOCATE, "short past the locate after a corrected flip");
    hold = 1'b1;
    inject_pos_short_fields(sub, set_of(key, sub), 0, 1'b1);
    @(posedge clk);
    hold = 1'b0;
    id[0] = queue_op(side_order(account, symbol, 1, 3, 1'b0));
    drain();
    expect_seen(id[0], SUR_RSN_ECC, "short on a double-bit error in the open short");
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();
    push_write(write_op(SUR_OP_CTL_POS_WRITE, account, symbol, true_position(key)), symbol);
    drain();
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();

    // a LOCATE and an order that both create the pair, in adjacent slots,
    // either way round: one entry
    account = 41 % ACCOUNTS;
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    id[0] = queue_op(locate_op(account, symbol, 100));
    id[1] = queue_op(side_order(account, symbol, 100, 3, 1'b0));
    drain();
    expect_seen(id[1], SUR_RSN_NONE, "short right behind the LOCATE that created its pair");
    if (m_taken[0][hash0(key)] + m_taken[1][hash1(key)] != 1)
      fail("LOCATE then order: the pair does not hold exactly one way");
    symbol = fresh_symbol(account);
    key = key_of(account, symbol);
    id[0] = queue_op(side_order(account, symbol, 100, 1, 1'b0));
    id[1] = queue_op(locate_op(account, symbol, 70));
    id[2] = queue_op(side_order(account, symbol, 70, 3, 1'b0));
    id[3] = queue_op(side_order(account, symbol, 1, 3, 1'b0));
    drain();
    expect_status(id[1], 4'b0000, "LOCATE right behind the order that created its pair");
    expect_seen(id[2], SUR_RSN_NONE, "short up to a locate made one slot ahead");
    expect_seen(id[3], SUR_RSN_LOCATE, "short past a locate made two slots ahead");
    if (m_taken[0][hash0(key)] + m_taken[1][hash1(key)] != 1 || m_pos[key].locate != 70)
      fail("order then LOCATE: the pair does not hold one way with a locate of 70");
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();

    // refused: an account or a symbol out of range
    id[0] = queue_op(locate_op(ACCOUNTS + 3, 5, 100));
    drain();
    expect_status(id[0], 4'b1000, "LOCATE of an account out of range");
    if (SYMBOLS < 65536) begin
      id[0] = queue_op(locate_op(3, SYMBOLS + 1, 100));
      drain();
      expect_status(id[0], 4'b1000, "LOCATE of a symbol out of range");
    end

    // NOT_FOUND: both sets of the pair full
    hash_kernel(2, both);
    account = 40 % ACCOUNTS;
    symbol = fresh_symbol(account);
    seed_key = key_of(account, symbol);
    keys.delete();
    keys.push_back(seed_key);
    for (int t = 0; t < 1000 && keys.size() < 2 * SUR_POS_WAYS + 1; t++) begin
      key = seed_key ^ kernel_pick(both);
      if (!(key inside {keys}) && (key >> SUR_ACCT_W) < SYMBOLS && !m_pos.exists(key)
          && hash0(key) == hash0(seed_key) && hash1(key) == hash1(seed_key))
        keys.push_back(key);
    end
    if (keys.size() < 2 * SUR_POS_WAYS + 1)
      fail("no nine keys share both position sets");
    foreach (keys[k]) begin
      if (k < 2 * SUR_POS_WAYS) begin
        id[0] = queue_op(locate_op(keys[k] & ((1 << SUR_ACCT_W) - 1), keys[k] >> SUR_ACCT_W, 20 + k));
        drain();
        expect_status(id[0], 4'b0000, $sformatf("LOCATE %0d on shared sets", k));
      end else begin
        locate_both(keys[k] & ((1 << SUR_ACCT_W) - 1), keys[k] >> SUR_ACCT_W, 20 + k, 4'b0100,
                    "LOCATE on two full sets");
      end
    end
    // A LOCATE that creates its pair, and right behind it an order that
    // creates another pair of the same sets: two ways.
    account = 42 % ACCOUNTS;
    symbol = fresh_symbol(account);
    seed_key = key_of(account, symbol);
    keys.delete();
    keys.push_back(seed_key);
    for (int t = 0; t < 1000 && keys.size() < 2 * SUR_POS_WAYS + 1; t++) begin
      key = seed_key ^ kernel_pick(both);
      if (!(key inside {keys}) && (key >> SUR_ACCT_W) < SYMBOLS && !m_pos.exists(key)
          && hash0(key) == hash0(seed_key) && hash1(key) == hash1(seed_key))
        keys.push_back(key);
    end
    for (int k = 0; k + 1 < keys.size(); k += 2) begin
      id[0] = queue_op(locate_op(keys[k] & ((1 << SUR_ACCT_W) - 1), keys[k] >> SUR_ACCT_W, 30));
      id[1] = queue_op(side_order(keys[k+1] & ((1 << SUR_ACCT_W) - 1), keys[k+1] >> SUR_ACCT_W, 10, 1, 1'b0));
      drain();
      expect_status(id[0], 4'b0000, "LOCATE ahead of an order on the same sets");
      expect_seen(id[1], SUR_RSN_NONE, "order behind a LOCATE on the same sets");
    end
    foreach (keys[k]) begin
      push_read(SUR_OP_CTL_POS_READ, keys[k] & ((1 << SUR_ACCT_W) - 1), keys[k] >> SUR_ACCT_W);
      drain();
    end

    if (write_count["locate_not_found"] == 0 || write_count["locate_double"] == 0
        || write_count["locate_beside_double"] == 0 || write_count["locate_in_double"] == 0)
      fail($sformatf("LOCATE outcomes not all reached: %p", write_count));
  endtask

  // ---------------------------------------------------------------------------
  // Table writes and scrub
  // ---------------------------------------------------------------------------

  // Two flips in one lane of a way's quantities, which leave every valid bit
  // and key as they were, so that the set is found and placed as the model
  // has it.
  task automatic inject_pos_quantities(int sub, int set, bit double);
    int bit_a;
    int bit_b;
    do begin
      bit_a = $urandom_range(0, SUR_POS_WAYS - 1) * POS_WAY_W + 1 + KEY_W + $urandom_range(0, SUR_POS_W - 1);
      bit_b = (bit_a / 64) * 64 + $urandom_range(0, 63);
    end while (bit_b == bit_a || bit_b >= POS_DATA_W || bit_b % POS_WAY_W < 1 + KEY_W);
    if (!double)
      bit_b = -1;
    if (sub != 0)
      dut.u_pos.gen_sub[1].u_table.inject(set, bit_a, bit_b);
    else
      dut.u_pos.gen_sub[0].u_table.inject(set, bit_a, bit_b);
    bad_pos[sub][set] = double ? 2 : 1;
  endtask

  // the exposure record that the live orders and the fills add up to
  function automatic logic [RECORD_W-1:0] true_exposure(int account, logic [11:0] group);
    logic [RECORD_W-1:0] record = '0;
    int working = 0;
    foreach (records[h])
      if (records[h].live && records[h].account == account) begin
        working++;
        if (records[h].buy)
          record[SUR_EXP_OPEN_BUY +: 64] += records[h].reserved;
        else
          record[SUR_EXP_OPEN_SELL +: 64] += records[h].reserved;
      end
    record[SUR_EXP_CREDIT +: 64] = t_credit[account] > 128'(NO_LIMIT) ? NO_LIMIT : t_credit[account][63:0];
    record[SUR_EXP_WORKING +: 16] = working;
    record[SUR_EXP_GROUP +: 12] = group;
    return record;
  endfunction

  // the position record that the live orders and the fills add up to
  function automatic logic [RECORD_W-1:0] true_position(int key);
    logic [RECORD_W-1:0] record = '0;
    foreach (records[h])
      if (records[h].live && key_of(records[h].account, records[h].symbol) == key) begin
        if (records[h].buy)
          record[SUR_POS_OPEN_BUY +: 64] += records[h].leaves;
        else
          record[SUR_POS_OPEN_SELL +: 64] += records[h].leaves;
        if (records[h].short)
          record[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W] += records[h].leaves;
      end
    record[SUR_POS_NET +: 64] = t_net.exists(key) ? t_net[key][63:0] : 64'd0;
    record[SUR_POS_LOCATE +: SUR_LOCATE_W] = t_locate.exists(key) ? t_locate[key][SUR_LOCATE_W-1:0] : '0;
    return record;
  endfunction

  function automatic logic [RECORD_W-1:0] random_record();
    logic [RECORD_W-1:0] record;
    for (int w = 0; w < RECORD_W / 32; w++)
      record[w*32 +: 32] = $urandom;
    return record;
  endfunction

  function automatic op_t write_op(logic [SUR_OP_W-1:0] kind, int account, int symbol, logic [RECORD_W-1:0] record);
    op_t op = blank_op();
    op.kind    = kind;
    op.account = account;
    op.symbol  = symbol;
    op.record  = record;
    return op;
  endfunction

  // A symbol of the account whose key shares a position set with the key
  // given, or the symbol itself when none does.
  function automatic int neighbour(int account, int symbol);
    int key = key_of(account, symbol);
    int other;
    for (int t = 0; t < 64; t++) begin
      other = $urandom_range(0, SYMBOLS < 64 ? SYMBOLS - 1 : 63);
      if (other != symbol && (hash0(key_of(account, other)) == hash0(key)
                              || hash1(key_of(account, other)) == hash1(key)))
        return other;
    end
    return symbol;
  endfunction

  // A write, then orders on its account one, two and three slots behind it,
  // on its key or on another key of one of its sets, which see the written
  // record through the forwarding, then room until the next table command
  // may launch.
  int follow_keys [$];

  task automatic push_write(op_t write, int symbol);
    op_t op;
    int account;
    int key;
    account = write.account < ACCOUNTS ? write.account : 0;
    wait_room();
    push_op(write);
    for (int k = 0; k < LAST_STAGE + 1; k++) begin
      if (k < 3 && $urandom_range(0, 3) != 0) begin
        op = priced_order(account, $urandom_range(0, 1) ? symbol : neighbour(account, symbol), 1'b0);
        // a key of a set the write is to rewrite
        if (follow_keys.size() > 0 && $urandom_range(0, 1)) begin
          key = follow_keys[$urandom_range(0, follow_keys.size() - 1)];
          op.account = key & ((1 << SUR_ACCT_W) - 1);
          op.symbol = key >> SUR_ACCT_W;
        end
        op.group = 0;
        op.other_ok = $urandom_range(0, 5) != 0;
        if ($urandom_range(0, 2) == 0)
          edge_limits(op);
        push_op(op);
      end else begin
        push_idle();
      end
    end
  endtask

  task automatic push_read(logic [SUR_OP_W-1:0] kind, int account, int symbol);
    op_t op = blank_op();
    op.kind = kind;
    op.account = account;
    op.symbol = symbol;
    wait_room();
    push_op(op);
  endtask

  // A pair in way 0 of an empty set of sub-table 0 whose key bits take a
  // double-bit error, so the unit no longer finds it there. The POSITION
  // write must rewrite that set and not place the pair in sub-table 1.
  task automatic run_hidden_pair();
    op_t op;
    int account;
    int symbol;
    int key;
    int set;
    int order;
    account = 453 % ACCOUNTS;
    symbol = 507 % SYMBOLS;
    key = key_of(account, symbol);
    set = hash0(key);
    if (m_pos.exists(key) || m_taken[0][set] != 0 || m_taken[1][hash1(key)] != 0) begin
      fail("hidden pair: its sets are not empty");
      return;
    end

    // one resting buy of 100
    op = blank_op();
    op.account = account;
    op.symbol = symbol;
    push_op(op);
    drain();
    if (!m_pos.exists(key) || m_pos[key].sub != 0) begin
      fail("hidden pair: the first order did not place the pair in sub-table 0");
      return;
    end

    // way 0 key bits
    hold = 1'b1;
    dut.u_pos.gen_sub[0].u_table.inject(set, 4, 5);
    bad_pos[0][set] = 2;
    @(posedge clk);
    hold = 1'b0;

    op = blank_op();
    op.account = account;
    op.symbol = symbol;
    op.qty = 10;
    push_op(op);
    drain();

    op = write_op(SUR_OP_CTL_POS_WRITE, account, symbol, '0);
    op.record[SUR_POS_OPEN_BUY +: 64] = 100;
    push_op(op);
    drain();
    if (bad_pos[0][set] != 0 || !m_pos.exists(key) || m_pos[key].sub != 0 || m_taken[1][hash1(key)] != 0)
      fail("hidden pair: the model did not rewrite the set of sub-table 0");

    // the set is clean again: a buy passes and the read finds the record
    op = blank_op();
    op.account = account;
    op.symbol = symbol;
    op.qty = 10;
    push_op(op);
    order = ops.size() - 1;
    push_read(SUR_OP_CTL_POS_READ, account, symbol);
    drain();
    if (!ops[order].commit)
      fail("hidden pair: the buy after the POSITION write was rejected");
    if (m_pos[key].buy != 110)
      fail($sformatf("hidden pair: open buy %0d after the buy, expected 110", m_pos[key].buy));
  endtask

  // EXPOSURE and POSITION writes: a made-up record, read back and traded on,
  // then the true one; writes that restore a word with a double-bit error,
  // in a position set rewritten whole with its other keys written again;
  // writes to a pair with no free way; refused writes.
  task automatic run_writes(int rounds);
    op_t op;
    int account;
    int symbol;
    int key;
    int sub;
    int kind;
    run_hidden_pair();
    for (int i = 0; i < 200; i++) begin
      wait_room();
      op = priced_order($urandom_range(0, ACCOUNTS - 1), $urandom_range(0, 63), 1'b0);
      op.group = 0;
      push_op(op);
    end
    for (int r = 0; r < rounds; r++) begin
      drain();
      account = $urandom_range(0, ACCOUNTS - 1);
      symbol = $urandom_range(0, 63);
      key = key_of(account, symbol);
      sub = $urandom_range(0, 1);
      kind = r % 6;
      case (kind)
        // a made-up exposure record, then the true one
        0: begin
          op = write_op(SUR_OP_CTL_EXP_WRITE, account, 0, random_record());
          if ($urandom_range(0, 1))
            op.record[SUR_EXP_WORKING +: 16] = $urandom_range(0, 3);
          op.record[SUR_EXP_GROUP +: 12] = $urandom_range(0, 3) == 0 ? 12'd1 : 12'd0;
          push_write(op, symbol);
          push_read(SUR_OP_CTL_EXP_READ, account, 0);
          push_write(write_op(SUR_OP_CTL_EXP_WRITE, account, 0, '0), symbol);
          drain();
          push_write(write_op(SUR_OP_CTL_EXP_WRITE, account, 0, true_exposure(account, 0)), symbol);
        end
        // a made-up position record, then the true one
        1: begin
          op = write_op(SUR_OP_CTL_POS_WRITE, account, symbol, random_record());
          op.record[SUR_POS_OPEN_BUY +: 64] = $urandom_range(0, 5000);
          op.record[SUR_POS_OPEN_SELL +: 64] = $urandom_range(0, 5000);
          op.record[SUR_POS_NET +: 64] = $urandom_range(0, 1) ? 64'($urandom_range(0, 5000)) : -64'($urandom_range(0, 5000));
          op.record[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W] = $urandom_range(0, op.record[SUR_POS_OPEN_SELL +: 32]);
          push_write(op, symbol);
          push_read(SUR_OP_CTL_POS_READ, account, symbol);
          drain();
          push_write(write_op(SUR_OP_CTL_POS_WRITE, account, symbol, true_position(key)), symbol);
        end
        // the exposure word with a double-bit error, restored
        2: begin
          hold = 1'b1;
          inject_exp(account, 1'b1);
          @(posedge clk);
          hold = 1'b0;
          op = priced_order(account, symbol, 1'b0);
          op.group = 0;
          push_op(op);
          push_write(write_op(SUR_OP_CTL_EXP_WRITE, account, 0, true_exposure(account, 0)), symbol);
        end
        // a position set with a double-bit error, restored with its other keys
        3: begin
          hold = 1'b1;
          if (m_pos.exists(key) && $urandom_range(0, 2) != 0)
            sub = m_pos[key].sub;
          inject_pos_quantities(sub, set_of(key, sub), 1'b1);
          @(posedge clk);
          hold = 1'b0;
          op = priced_order(account, symbol, 1'b0);
          op.group = 0;
          push_op(op);
          wiped_keys.delete();
          foreach (m_pos[k])
            if (m_pos[k].sub == sub && set_of(k, sub) == set_of(key, sub) && k != key)
              follow_keys.push_back(k);
          push_write(write_op(SUR_OP_CTL_POS_WRITE, account, symbol, true_position(key)), symbol);
          follow_keys.delete();
          drain();
          if (bad_pos[sub][set_of(key, sub)] != 0) begin
            // the pair was placed in the other set, so a write of a pair
            // whose set it is clears the error
            foreach (m_pos[k])
              if (m_pos[k].sub == sub && set_of(k, sub) == set_of(key, sub)) begin
                push_write(write_op(SUR_OP_CTL_POS_WRITE, k & ((1 << SUR_ACCT_W) - 1), k >> SUR_ACCT_W,
                                    true_position(k)), symbol);
                break;
              end
            drain();
          end
          while (wiped_keys.size() > 0) begin
            key = wiped_keys.pop_front();
            push_write(write_op(SUR_OP_CTL_POS_WRITE, key & ((1 << SUR_ACCT_W) - 1), key >> SUR_ACCT_W,
                                true_position(key)), key >> SUR_ACCT_W);
            drain();
          end
        end
        // a new pair, placed where an order would place it or refused when
        // both sets are full
        4: begin
          symbol = $urandom_range(64, 1023);
          if (!symbol_ok(blank_op()) || symbol >= SYMBOLS)
            symbol = $urandom_range(0, 63);
          push_write(write_op(SUR_OP_CTL_POS_WRITE, account, symbol, true_position(key_of(account, symbol))), symbol);
        end
        // refused writes
        default: begin
          push_write(write_op(SUR_OP_CTL_EXP_WRITE, ACCOUNTS + $urandom_range(0, 50), 0, random_record()), symbol);
          push_write(write_op(SUR_OP_CTL_POS_WRITE, ACCOUNTS + $urandom_range(0, 50), symbol, random_record()), symbol);
          if (SYMBOLS < 65536)
            push_write(write_op(SUR_OP_CTL_POS_WRITE, account, SYMBOLS + $urandom_range(0, 65535 - SYMBOLS),
                                random_record()), symbol);
        end
      endcase
    end
    drain();
    // positions of pairs no order holds stay as written, at zero
    if (write_count["not_found"] == 0 || write_count["rewrite_set"] == 0 || write_count["exposure_double"] == 0
        || write_count["refused"] == 0 || write_count["new"] == 0 || write_count["replace"] == 0)
      fail($sformatf("writes did not reach every case: %p", write_count));
  endtask

  // Single-bit errors in all three words of one key, then orders on it back
  // to back: three findings a cycle, more than one report a cycle can take,
  // so the queue stalls the launch and loses none.
  task automatic run_findings(int rounds);
    op_t op;
    int account;
    int symbol;
    int key;
    for (int r = 0; r < rounds; r++) begin
      drain();
      do begin
        account = $urandom_range(0, ACCOUNTS - 1);
        symbol = $urandom_range(0, SYMBOLS < 64 ? SYMBOLS - 1 : 63);
        key = key_of(account, symbol);
      end while (bad_exp[account] != 0 || bad_pos[0][hash0(key)] != 0 || bad_pos[1][hash1(key)] != 0);
      hold = 1'b1;
      inject_exp(account, 1'b0);
      inject_pos(0, hash0(key), 1'b0);
      inject_pos(1, hash1(key), 1'b0);
      @(posedge clk);
      hold = 1'b0;
      for (int i = 0; i < 16; i++) begin
        op = priced_order(account, symbol, 1'b0);
        op.other_ok = $urandom_range(0, 3) == 0;
        push_op(op);
      end
    end
    drain();
    if (stall_cycles == 0)
      fail("the report queue never stalled the launch");
  endtask

  // Scrub with no traffic: a single is reported once and written back, a
  // double on every pass and never written back. With doubles in every
  // position set the findings outrun the queue, which holds the walks.
  task automatic run_scrub(int rounds);
    op_t op;
    int accounts [$];
    int expected [int];
    int seen [int];
    int limit;
    int report;
    int address;
    bit double;
    for (int i = 0; i < 100; i++) begin
      wait_room();
      op = priced_order($urandom_range(0, ACCOUNTS - 1), $urandom_range(0, 63), 1'b0);
      push_op(op);
    end
    drain();
    hold = 1'b1;
    for (int k = 0; k < 8; k++) begin
      do
        address = $urandom_range(8, ACCOUNTS - 1);
      while (address inside {accounts});
      accounts.push_back(address);
      inject_exp(address, k % 2);
    end
    for (int s = 0; s < POS_SETS; s++)
      for (int sub = 0; sub < 2; sub++)
        if (rounds > 1 || s % 3 == sub)
          inject_pos(sub, s, (s + sub) % 2);
    @(posedge clk);
    hold = 1'b0;
    @(negedge clk);
    scrub_phase = 1'b1;
    laps_seen = 0;
    csr_scrub_en = 1'b1;
    limit = cycle + 100 * (ACCOUNTS + 2 * POS_SETS);
    while (laps_seen < 2 && cycle < limit)
      @(negedge clk);
    csr_scrub_en = 1'b0;
    if (laps_seen != 2)
      fail($sformatf("%0d scrub passes seen, expected 2", laps_seen));
    repeat (4 * POS_SETS + 64)
      @(negedge clk);
    scrub_phase = 1'b0;

    // what each word must have reported
    foreach (scrub_seen[i]) begin
      report = scrub_seen[i];
      if (!seen.exists(report))
        seen[report] = 0;
      seen[report]++;
    end
    foreach (accounts[k]) begin
      report = report_of(bad_exp[accounts[k]] == 2, SUR_TID_EXPOSURE, accounts[k]);
      expected[report] = bad_exp[accounts[k]] == 2 ? 2 : 1;
    end
    for (int s = 0; s < POS_SETS; s++)
      for (int sub = 0; sub < 2; sub++)
        if (bad_pos[sub][s] != 0) begin
          report = report_of(bad_pos[sub][s] == 2, SUR_TID_POSITION, (sub << 15) | s);
          // the position tables walk faster, so a double there is read at
          // least twice
          expected[report] = bad_pos[sub][s] == 2 ? -2 : 1;
        end
    foreach (seen[report])
      if (!expected.exists(report))
        fail($sformatf("scrub report %07h of a clean word", report));
    foreach (expected[report]) begin
      if (!seen.exists(report))
        fail($sformatf("scrub report %07h missing", report));
      else if (expected[report] > 0 ? seen[report] != expected[report] : seen[report] < -expected[report])
        fail($sformatf("scrub report %07h seen %0d times, expected %0d", report, seen[report], expected[report]));
    end
    $display("scrub: %0d reports over %0d words, %0d cycles of scrub hold", scrub_seen.size(), expected.size(),
             hold_cycles);
    if (rounds > 1 && hold_cycles == 0)
      fail("the scrub findings never held the walks");

    // singles were written back, doubles stay
    foreach (bad_exp[a])
      if (bad_exp[a] == 1)
        bad_exp[a] = 0;
    for (int s = 0; s < POS_SETS; s++)
      for (int sub = 0; sub < 2; sub++)
        if (bad_pos[sub][s] == 1)
          bad_pos[sub][s] = 0;
    foreach (accounts[k])
      for (int i = 0; i < 3; i++) begin
        wait_room();
        op = priced_order(accounts[k], $urandom_range(0, 63), 1'b0);
        push_op(op);
        push_read(SUR_OP_CTL_EXP_READ, accounts[k], 0);
      end
    drain();
    scrub_traffic();
  endtask

  // Scrub under traffic on words with single-bit errors. Whether an order or
  // the scrub meets each error first is left open, so their reports are not
  // counted, but a write-back that lands after an order's write would show in
  // the decisions and the final read-back.
  int racy [$];

  task automatic scrub_traffic();
    op_t op;
    int accounts [3];
    int symbols [3];
    int key;
    int limit;
    // settle the reports so far, then leave out the words with a double-bit
    // error, which the scrub reports on every pass
    check_reports();
    ecc_expected.delete();
    ecc_seen.delete();
    foreach (bad_exp[a])
      if (bad_exp[a] == 2)
        racy.push_back(report_of(1'b1, SUR_TID_EXPOSURE, a));
    for (int s = 0; s < POS_SETS; s++)
      for (int sub = 0; sub < 2; sub++)
        if (bad_pos[sub][s] == 2)
          racy.push_back(report_of(1'b1, SUR_TID_POSITION, (sub << 15) | s));
    hold = 1'b1;
    foreach (accounts[k]) begin
      accounts[k] = $urandom_range(0, ACCOUNTS - 1);
      symbols[k] = $urandom_range(0, SYMBOLS < 64 ? SYMBOLS - 1 : 63);
      key = key_of(accounts[k], symbols[k]);
      if (bad_exp[accounts[k]] == 0) begin
        inject_exp(accounts[k], 1'b0);
        racy.push_back(report_of(1'b0, SUR_TID_EXPOSURE, accounts[k]));
      end
      for (int sub = 0; sub < 2; sub++)
        if (bad_pos[sub][set_of(key, sub)] == 0) begin
          inject_pos(sub, set_of(key, sub), 1'b0);
          racy.push_back(report_of(1'b0, SUR_TID_POSITION, (sub << 15) | set_of(key, sub)));
        end
    end
    @(posedge clk);
    hold = 1'b0;
    @(negedge clk);
    laps_seen = 0;
    csr_scrub_en = 1'b1;
    limit = cycle + 100 * (ACCOUNTS + 2 * POS_SETS);
    while (laps_seen < 2 && cycle < limit) begin
      wait_room();
      op = priced_order(accounts[$urandom_range(0, 2)], symbols[$urandom_range(0, 2)], 1'b0);
      op.group = 0;
      op.other_ok = $urandom_range(0, 3) != 0;
      push_op(op);
    end
    // wait_room ends at a rising edge, where a blocking write races the walk
    @(negedge clk);
    csr_scrub_en = 1'b0;
    if (laps_seen < 2)
      fail($sformatf("%0d scrub passes under traffic, expected 2", laps_seen));
    drain();
    // by now every single has been rewritten by an order or by the scrub
    foreach (bad_exp[a])
      if (bad_exp[a] == 1)
        bad_exp[a] = 0;
    for (int s = 0; s < POS_SETS; s++)
      for (int sub = 0; sub < 2; sub++)
        if (bad_pos[sub][s] == 1)
          bad_pos[sub][s] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // End of test: read back every record and compare with the tallies
  // ---------------------------------------------------------------------------

  task automatic read_back();
    op_t op;
    int accounts [$];
    int key;
    logic [127:0] r_buy [ACCOUNTS];
    logic [127:0] r_sell [ACCOUNTS];
    int r_working [ACCOUNTS];
    logic [127:0] q_buy [int];
    logic [127:0] q_sell [int];
    logic [127:0] q_short [int];
    drain();
    if (ACCOUNTS <= 256) begin
      for (int a = 0; a < ACCOUNTS; a++)
        accounts.push_back(a);
    end else begin
      for (int a = 0; a < ACCOUNTS; a++)
        if (t_orders[a] != 0)
          accounts.push_back(a);
    end
    foreach (accounts[i]) begin
      wait_room();
      op = blank_op();
      op.kind = SUR_OP_CTL_EXP_READ;
      op.account = accounts[i];
      push_op(op);
    end
    foreach (m_pos[key]) begin
      wait_room();
      op = blank_op();
      op.kind = SUR_OP_CTL_POS_READ;
      op.account = key & ((1 << SUR_ACCT_W) - 1);
      op.symbol = key >> SUR_ACCT_W;
      push_op(op);
    end
    drain();

    // the sums over the records still live
    for (int a = 0; a < ACCOUNTS; a++) begin
      r_buy[a] = 0;
      r_sell[a] = 0;
      r_working[a] = 0;
    end
    foreach (records[h]) begin
      if (!records[h].live)
        continue;
      key = key_of(records[h].account, records[h].symbol);
      if (!q_buy.exists(key)) begin
        q_buy[key] = 0;
        q_sell[key] = 0;
        q_short[key] = 0;
      end
      r_working[records[h].account]++;
      if (records[h].short)
        q_short[key] += records[h].leaves;
      if (records[h].buy) begin
        r_buy[records[h].account] += records[h].reserved;
        q_buy[key] += records[h].leaves;
      end else begin
        r_sell[records[h].account] += records[h].reserved;
        q_sell[key] += records[h].leaves;
      end
    end
    for (int a = 0; a < ACCOUNTS; a++) begin
      if ({64'd0, m_buy[a]} != r_buy[a] || {64'd0, m_sell[a]} != r_sell[a] || m_working[a] != r_working[a])
        fail($sformatf("account %0d: reserved %0d/%0d working %0d, live orders reserve %0d/%0d count %0d",
                       a, m_buy[a], m_sell[a], m_working[a], r_buy[a], r_sell[a], r_working[a]));
      if (m_credit[a] != (t_credit[a] > 128'(NO_LIMIT) ? NO_LIMIT : t_credit[a][63:0]))
        fail($sformatf("account %0d: credit use %0d, fills sum to %0d", a, m_credit[a], t_credit[a]));
    end
    foreach (m_pos[key]) begin
      if (!q_buy.exists(key)) begin
        q_buy[key] = 0;
        q_sell[key] = 0;
        q_short[key] = 0;
      end
      if (128'(m_pos[key].short) != q_short[key])
        fail($sformatf("key %07h: open short %0d, live short sales hold %0d", key, m_pos[key].short, q_short[key]));
      if (m_pos[key].locate != t_locate[key])
        fail($sformatf("key %07h: locate %0d, commands and fills sum to %0d", key, m_pos[key].locate, t_locate[key]));
      if ({64'd0, m_pos[key].buy} != q_buy[key] || {64'd0, m_pos[key].sell} != q_sell[key])
        fail($sformatf("key %07h: open quantities %0d/%0d, live orders hold %0d/%0d", key, m_pos[key].buy,
                       m_pos[key].sell, q_buy[key], q_sell[key]));
      if (128'(m_pos[key].net) != t_net[key])
        fail($sformatf("key %07h: net %0d, fills sum to %0d", key, m_pos[key].net, t_net[key]));
    end
  endtask

  task automatic check_reports();
    ecc_expected = ecc_expected.find(r) with (!(r inside {racy}));
    ecc_seen = ecc_seen.find(r) with (!(r inside {racy}));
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
      if (rst_n)
        step();
    end
  end

  initial begin
    #(CYCLE_LIMIT * 10);
    $fatal(1, "watchdog: still running after %0d cycles", CYCLE_LIMIT);
  end

  initial begin
    string scenario;
    string major;
    int count;
    errors = 0;
    cycle = 0;
    pos_found_reads = 0;
    launched = 0;
    stall_cycles = 0;
    hold = 1'b0;
    write_busy = 0;
    csr_scrub_en = 1'b0;
    scrub_phase = 1'b0;
    hold_cycles = 0;
    laps_seen = 0;
    if (!$value$plusargs("stall_lag=%d", stall_lag))
      stall_lag = SUR_TBL_LATE - SUR_P_COMMIT;
    for (int k = 0; k <= stall_lag; k++)
      stall_history.push_back(1'b0);
    foreach (stage[k])
      stage[k] = -1;
    for (int a = 0; a < ACCOUNTS; a++) begin
      m_buy[a] = 0;
      m_sell[a] = 0;
      m_credit[a] = 0;
      m_working[a] = 0;
      m_group[a] = 0;
      t_orders[a] = 0;
      t_credit[a] = 0;
      bad_exp[a] = 0;
    end
    for (int s = 0; s < POS_SETS; s++) begin
      m_taken[0][s] = 0;
      m_taken[1][s] = 0;
      bad_pos[0][s] = 0;
      bad_pos[1][s] = 0;
    end
    foreach (reason_count[r])
      reason_count[r] = 0;
    drive_idle_launch();
    map_group_p5 = 'x;
    map_limits_p5 = 'x;
    ari_notional_p9 = 'x;
    vdt_commit_p11 = 1'b0;

    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    if (!$value$plusargs("count=%d", count))
      count = 3000;

    rst_n = 1'b0;
    repeat (5)
      @(posedge clk);
    rst_n = 1'b1;
    while (exp_init_done !== 1'b1)
      @(posedge clk);
    $display("init done after %0d cycles", cycle);
    if (hash0(key_of(42, 7)) != ('h36F6 & (POS_SETS - 1)) || hash1(key_of(42, 7)) != ('h2DE4 & (POS_SETS - 1)))
      fail($sformatf("model hash of account 42 symbol 7: sets %0h %0h, expected the low %0d bits of 36f6 and 2de4",
                     hash0(key_of(42, 7)), hash1(key_of(42, 7)), SET_W));

    case (scenario)
      "same_key": run_same_key(count);
      "limit_drop": run_limit_drop(count);
      "set_share": run_set_share(count);
      "group_move": run_group_move(count);
      "pos_full": run_pos_full(count);
      "ecc": run_ecc(count);
      "load": begin
        full_size_load();
        run_load(count);
      end
      "random": run_random(count);
      "place_full": run_place_full(count);
      "dense": begin
        if (!$value$plusargs("major=%s", major))
          major = "account";
        run_dense(major);
      end
      "ev_fill": run_events(count, "fill");
      "ev_close": run_events(count, "close");
      "ev_credit": run_events(count, "credit");
      "ev_same_key": run_events(count, "same_key");
      "ev_random": run_events(count, "mixed");
      "ev_group_move": run_ev_group_move(count);
      "ev_ecc": run_ev_ecc(count);
      "writes": run_writes(count);
      "short_cases": run_short_cases();
      "ev_short": run_events(count, "short");
      "findings": run_findings(count);
      "scrub": run_scrub(count);
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    read_back();
    check_reports();

    $display("scenario %s: %0d operations, %0d stall cycles, %0d ECC reports, orders passing %0d, failing: group move %0d, working %0d, open buy %0d, open sell %0d, credit %0d, position %0d, full %0d, ecc %0d",
             scenario, launched, stall_cycles, ecc_seen.size(), reason_count[0], reason_count[SUR_RSN_GROUP_MOVE],
             reason_count[SUR_RSN_WORKING_LIMIT], reason_count[SUR_RSN_OPEN_BUY],
             reason_count[SUR_RSN_OPEN_SELL], reason_count[SUR_RSN_CREDIT],
             reason_count[SUR_RSN_POSITION], reason_count[SUR_RSN_POSITION_FULL],
             reason_count[SUR_RSN_ECC]);
    if (event_count.size() != 0)
      $display("reports applied: %0d fills, %0d closes (%0d over the leaves), %0d replace sets, %0d without effect",
               event_count["fill"], event_count["close"], event_count["overfill"], event_count["set"],
               event_count["none"]);
    if (event_count.size() != 0)
      $display("consecutive slots on one account: %0d report pairs on one record, %0d on other records, %0d order and report",
               event_count["pair_record"], event_count["pair_account"], event_count["pair_order"]);
    if (event_count.size() != 0)
      $display("credit use saturated by %0d products of 2^64 or more and %0d sums",
               event_count["saturate_product"], event_count["saturate_sum"]);
    if (write_count.size() != 0)
      $display("writes: %p", write_count);
    $display("short sales: %0d orders failing LOCATE, %0d failing LONG_SALE, %0d fills of short sales (%0d leaving a deficit)",
             reason_count[SUR_RSN_LOCATE], reason_count[SUR_RSN_LONG_SALE], tally(event_count, "short_fill"),
             tally(event_count, "short_fill_deficit"));
    if (scenario == "ev_short" && (reason_count[SUR_RSN_LOCATE] == 0 || reason_count[SUR_RSN_LONG_SALE] == 0
                                   || tally(event_count, "short_fill") == 0 || tally(write_count, "locate_add") == 0))
      fail("short sales never failed LOCATE or LONG_SALE, were never filled, or met no LOCATE");
    if (scenario == "ev_credit" && (event_count["saturate_product"] == 0 || event_count["saturate_sum"] == 0))
      fail("credit use never saturated by a product alone, or never by a sum");
    if (scenario == "ev_same_key" && (event_count["pair_record"] == 0 || event_count["pair_order"] == 0))
      fail("no reports met on one record, or no order met a report, in consecutive slots");
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
