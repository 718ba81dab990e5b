// Working-order table under execution reports: lifecycle, alarms and replace pairs against a serial model

`ifndef WOTEVT_ORDERS
`define WOTEVT_ORDERS 16
`endif
`ifndef WOTEVT_INDEX_SETS
`define WOTEVT_INDEX_SETS 16
`endif

module tb_sur_wot_evt;

`include "sur_defs.vh"

  localparam int ORDERS     = `WOTEVT_ORDERS;
  localparam int INDEX_SETS = `WOTEVT_INDEX_SETS;
  localparam int XID_SETS   = SUR_EXECID_SETS;
  localparam int XID_W      = $clog2(XID_SETS);
  localparam int LAST_STAGE = SUR_P_COMMIT;
  localparam int SETTLE     = 26;
  localparam int MAX_CYCLES = 2_000_000;
  localparam int MAX_ERRORS = 30;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                        clk;
  logic                        rst_n;
  logic                        op_valid_p0;
  logic [SUR_OP_W-1:0]         op_kind_p0;
  logic [SUR_SESSION_W-1:0]    op_session_p0;
  logic [SUR_DESC_KEEP_W-1:0]  op_desc_p0;
  logic [SUR_SETS_W-1:0]       op_sets_p0;
  logic [SUR_TID_W-1:0]        ctl_table_p0;
  logic [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0;
  logic [SUR_CTL_DATA_W-1:0]   ctl_data_p0;
  logic                        csr_scrub_en;
  logic                        wot_scrub_lap;
  logic [SUR_NOTIONAL_W-1:0]   ari_notional_p9;
  logic [SUR_PRICE_W-1:0]      ari_price_p9;
  logic                        vdt_commit_p11;
  logic [SUR_TOKEN_W-1:0]      wot_token_p11;
  logic [SUR_TOKEN_W-1:0]      wot_orig_token_p11;
  logic                        wot_fail_p10;
  logic [SUR_REASON_W-1:0]     wot_reason_p10;
  logic [31:0]                 wot_detail_p10;
  logic                        wot_used_p10;
  logic                        wot_dbe_p10;
  logic                        wot_close_p10;
  logic                        wot_unmark_p10;
  logic                        wot_ev_valid_p4;
  logic [15:0]                 wot_ev_account_p4;
  logic [15:0]                 wot_ev_symbol_p4;
  logic                        wot_ev_sell_p4;
  logic                        wot_ev_short_p4;
  logic [63:0]                 wot_ev_amount_p9;
  logic [1:0]                  wot_ev_close_p9;
  logic [63:0]                 wot_ev_leaves_p9;
  logic [127:0]                wot_ev_reserved_p9;
  logic                        wot_stall;
  logic                        wot_init_done;
  logic                        wot_ctl_done;
  logic [SUR_CTL_DATA_W-1:0]   wot_ctl_rdata;
  logic [3:0]                  wot_ctl_status;
  logic                        wot_ecc_valid;
  logic                        wot_ecc_double;
  logic [SUR_TID_W-1:0]        wot_ecc_table;
  logic [15:0]                 wot_ecc_addr;

  sur_wot #(
    .ORDERS     (ORDERS),
    .INDEX_SETS (INDEX_SETS)
  ) dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .op_valid_p0        (op_valid_p0),
    .op_kind_p0         (op_kind_p0),
    .op_session_p0      (op_session_p0),
    .op_desc_p0         (op_desc_p0),
    .op_sets_p0         (op_sets_p0),
    .ctl_table_p0       (ctl_table_p0),
    .ctl_addr_p0        (ctl_addr_p0),
    .ctl_data_p0        (ctl_data_p0),
    .csr_scrub_en       (csr_scrub_en),
    .ari_notional_p9    (ari_notional_p9),
    .ari_price_p9       (ari_price_p9),
    .vdt_commit_p11     (vdt_commit_p11),
    .wot_token_p11      (wot_token_p11),
    .wot_orig_token_p11 (wot_orig_token_p11),
    .wot_fail_p10       (wot_fail_p10),
    .wot_reason_p10     (wot_reason_p10),
    .wot_detail_p10     (wot_detail_p10),
    .wot_used_p10       (wot_used_p10),
    .wot_dbe_p10        (wot_dbe_p10),
    .wot_close_p10      (wot_close_p10),
    .wot_unmark_p10     (wot_unmark_p10),
    .wot_ev_valid_p4    (wot_ev_valid_p4),
    .wot_ev_account_p4  (wot_ev_account_p4),
    .wot_ev_symbol_p4   (wot_ev_symbol_p4),
    .wot_ev_sell_p4     (wot_ev_sell_p4),
    .wot_ev_short_p4    (wot_ev_short_p4),
    .wot_ev_amount_p9   (wot_ev_amount_p9),
    .wot_ev_close_p9    (wot_ev_close_p9),
    .wot_ev_leaves_p9   (wot_ev_leaves_p9),
    .wot_ev_reserved_p9 (wot_ev_reserved_p9),
    .wot_stall          (wot_stall),
    .wot_scrub_lap      (wot_scrub_lap),
    .wot_init_done      (wot_init_done),
    .wot_ctl_done       (wot_ctl_done),
    .wot_ctl_rdata      (wot_ctl_rdata),
    .wot_ctl_status     (wot_ctl_status),
    .wot_ecc_valid      (wot_ecc_valid),
    .wot_ecc_double     (wot_ecc_double),
    .wot_ecc_table      (wot_ecc_table),
    .wot_ecc_addr       (wot_ecc_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Serial model
  // ---------------------------------------------------------------------------

  typedef struct {
    int          state;
    bit          repl;
    int          gen;
    int          session;
    bit          sell;
    bit          short;
    int          account;
    int          symbol;
    bit [63:0]   clordid;
    bit [31:0]   leaves;
    bit [63:0]   price;
    bit [63:0]   reserved;
    int          link;
    bit [31:0]   last_exec;
  } rec_t;

  typedef struct {
    bit          valid [SUR_EXECID_WAYS];
    bit [31:0]   id [SUR_EXECID_WAYS];
    int          next;
  } xset_t;

  class model_c;
    rec_t  rec [ORDERS];
    int    free_list [$];
    int    index [bit [67:0]];
    xset_t filter [int];

    function new();
      for (int h = 0; h < ORDERS; h++) begin
        rec[h] = '{default: 0};
        free_list.push_back(h);
      end
    endfunction

    // records, free list and index; the filter is shared
    function model_c clone();
      model_c copy = new();
      copy.rec = rec;
      copy.free_list = free_list;
      copy.index = index;
      copy.filter = filter;
      return copy;
    endfunction
  endclass

  // one test operation: an order, an event operation or a gap
  typedef struct {
    bit [SUR_OP_W-1:0] kind;
    // orders
    int          session;
    bit [63:0]   clordid;
    int          target;
    int          account;
    int          symbol;
    bit          sell;
    bit          short;
    bit [31:0]   qty;
    bit [63:0]   price;
    bit          other_reject;
    bit [31:0]   token;
    // events: the intent, then the beat made at launch
    int          form;
    int          ref_a;
    int          faults;
    int          first;
    bit [255:0]  beat;
    // outcome
    bit          launched;
    bit          commit;
    bit          applied;
    bit          shadow_applied;
    int          launch_cycle;
    // a fixed fill quantity or replace-ack leaves instead of a random one
    bit          fixed;
    bit [31:0]   fixed_value;
    bit          exec_fixed;
    bit [31:0]   exec_value;
  } op_t;

  typedef struct {
    bit          fail;
    bit [7:0]    reason;
    bit [31:0]   detail;
    bit          applies;
    bit          close;
    bit          unmark;
    bit          used;
    bit          dbe;
    bit          live;
    int          h;
    int          new_state;
    bit [31:0]   leaves_before;
    bit [63:0]   reserved_before;
    int          target;
  } res_t;

  // event forms, the rows of the lifecycle table
  localparam int F_ACK = 0;
  localparam int F_FILL_PART = 1;
  localparam int F_FILL_ALL = 2;
  localparam int F_FILL_OVER = 3;
  localparam int F_CANCEL_ACK = 4;
  localparam int F_UNSOL = 5;
  localparam int F_EXCH_REJECT = 6;
  localparam int F_CANCEL_REJ = 7;
  localparam int F_CANCEL_REJ_GATE = 8;
  localparam int F_RACK_ORIG = 9;
  localparam int F_RACK_REPL = 10;
  localparam int F_RREJ_REPL = 11;
  localparam int F_REF_PRICE = 12;
  localparam int F_GARBAGE = 13;
  localparam int FORMS = 14;
  localparam int ROWS = 12;

  // faults of an event intent
  localparam int X_HANDLE = 1;
  localparam int X_STALE = 2;
  localparam int X_SESSION = 4;
  localparam int X_CLORDID = 8;
  localparam int X_LEAVES = 16;
  localparam int X_DUP_LAST = 32;
  localparam int X_DUP_RECENT = 64;
  localparam int X_LINK = 128;

  // lifecycle columns
  localparam int C_FREE = 0;
  localparam int C_SENT = 1;
  localparam int C_SENT_R = 2;
  localparam int C_WORKING = 3;
  localparam int C_CANCEL_SENT = 4;
  localparam int C_REPLACE_SENT = 5;

  model_c m;
  model_c shadow;
  op_t    ops [$];
  int     plan [$];
  int     stage [0:LAST_STAGE];
  int     errors;
  int     cycle;
  int     launched;
  int     last_order_cycle;
  bit     closer_at [int];
  bit     stall_q;
  bit     hold;
  bit [31:0] exec_next;
  bit [31:0] recent_exec [$];
  int     creator [ORDERS];

  // EXECID sets holding a double-bit error, and the request that the injector
  // bound into sur_wot_xid serves
  bit     poisoned [int];
  int     xid_reports_expected;
  int     xid_reports_seen;
  event   xid_inject_now;
  int     xid_inject_set;
  int     xid_inject_bit_a;
  int     xid_inject_bit_b;
  bit     xid_inject_done;
  int     reason_count [256];
  int     visited [ROWS][6];
  int     restores_applied;
  int     restores_skipped;
  int     between_pairs;
  int     checks_p9;
  int     checks_v1;
  bit     trace;
  int     veto_percent;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS)
      $fatal(1, "too many errors");
  endfunction

  function automatic bit is_order(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_CANCEL || kind == SUR_OP_REPLACE;
  endfunction

  function automatic bit is_event(bit [SUR_OP_W-1:0] kind);
    return kind >= SUR_OP_EV_ACK && kind <= SUR_OP_EV_REPL_RESTORE;
  endfunction

  // execution reports that go into the filter
  function automatic bit inserts(bit [SUR_OP_W-1:0] kind);
    case (kind)
      SUR_OP_EV_ACK, SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_REPL_CLOSE, SUR_OP_EV_REPL_REJECT,
      SUR_OP_EV_CANCEL_REJ, SUR_OP_EV_EXCH_REJECT, SUR_OP_EV_UNSOL_CANCEL: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // reports that are checked against their record
  function automatic bit is_report(bit [SUR_OP_W-1:0] kind);
    return inserts(kind) || kind == SUR_OP_EV_REPL_SET;
  endfunction

  function automatic int fold(bit [31:0] id);
    int folded = 0;
    for (int c = 0; c * XID_W < 32; c++)
      folded ^= int'((64'(id) >> (c * XID_W)) & ((64'd1 << XID_W) - 1));
    return folded;
  endfunction

  function automatic bit filter_holds(model_c s, bit [31:0] id, bit extra_valid, bit [31:0] extra);
    xset_t set;
    int f = fold(id);
    if (s.filter.exists(f))
      set = s.filter[f];
    else
      set = '{default: 0};
    if (extra_valid && fold(extra) == f) begin
      set.valid[set.next] = 1'b1;
      set.id[set.next] = extra;
      set.next = (set.next + 1) % SUR_EXECID_WAYS;
    end
    for (int w = 0; w < SUR_EXECID_WAYS; w++)
      if (set.valid[w] && set.id[w] == id)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic void filter_insert(model_c s, bit [31:0] id);
    xset_t set;
    int f = fold(id);
    if (s.filter.exists(f))
      set = s.filter[f];
    else
      set = '{default: 0};
    set.valid[set.next] = 1'b1;
    set.id[set.next] = id;
    set.next = (set.next + 1) % SUR_EXECID_WAYS;
    s.filter[f] = set;
  endfunction

  `include "sur_hash_ref.svh"

  function automatic void check_hash();
    if (!index_example_ok(13) || !index_example_ok($clog2(INDEX_SETS)))
      $fatal(1, "the hash of the specification's example key is off at %0d sets", INDEX_SETS);
  endfunction

  function automatic bit [67:0] key_of(int session, bit [63:0] clordid);
    return {4'(session), clordid};
  endfunction

  function automatic bit closing(rec_t r);
    return r.state == SUR_ST_CANCEL_SENT || r.state == SUR_ST_REPLACE_SENT || (r.state == SUR_ST_SENT && r.repl);
  endfunction

  function automatic int column_of(rec_t r);
    case (r.state)
      SUR_ST_FREE: return C_FREE;
      SUR_ST_SENT: return r.repl ? C_SENT_R : C_SENT;
      SUR_ST_WORKING: return C_WORKING;
      SUR_ST_CANCEL_SENT: return C_CANCEL_SENT;
      default: return C_REPLACE_SENT;
    endcase
  endfunction

  // the outcome of an operation on a state, without changing it
  function automatic res_t evaluate(op_t op, model_c s, bit extra_valid, bit [31:0] extra);
    res_t res;
    rec_t r;
    bit [31:0] token;
    bit [31:0] token2;
    bit [31:0] leaves;
    bit [31:0] quantity;
    bit [31:0] exec_id;
    bit        mismatch;
    bit        leaves_bad;
    bit        dup;
    bit        state_bad;
    int        next;
    bit        closes;

    res = '{default: 0};
    res.h = -1;
    res.target = -1;
    case (op.kind)
      SUR_OP_NEW: begin
        if (s.index.exists(key_of(op.session, op.clordid)))
          res.reason = SUR_RSN_DUPLICATE_ID;
        else if (s.free_list.size() == 0)
          res.reason = SUR_RSN_ORDERS_FULL;
        else
          res.h = s.free_list[0];
        res.fail = res.reason != SUR_RSN_NONE;
        res.applies = !res.fail;
        return res;
      end
      SUR_OP_CANCEL, SUR_OP_REPLACE: begin
        if (!s.index.exists(key_of(op.session, ops[op.target].clordid)))
          res.reason = SUR_RSN_UNKNOWN_ORDER;
        else begin
          res.target = s.index[key_of(op.session, ops[op.target].clordid)];
          if (closing(s.rec[res.target]))
            res.reason = SUR_RSN_ORDER_CLOSING;
          else if (op.kind == SUR_OP_REPLACE && s.index.exists(key_of(op.session, op.clordid)))
            res.reason = SUR_RSN_DUPLICATE_ID;
          else if (op.kind == SUR_OP_REPLACE && s.free_list.size() == 0)
            res.reason = SUR_RSN_ORDERS_FULL;
          else if (op.kind == SUR_OP_REPLACE)
            res.h = s.free_list[0];
        end
        res.fail = res.reason != SUR_RSN_NONE;
        res.applies = !res.fail;
        return res;
      end
      default: ;
    endcase

    if (!is_event(op.kind) || op.kind == SUR_OP_EV_REF_PRICE || op.kind == SUR_OP_EV_BAD)
      return res;

    token = op.beat[SUR_E_TOKEN +: 32];
    token2 = op.beat[SUR_E_TOKEN2 +: 32];
    leaves = op.beat[SUR_E_LEAVES +: 32];
    quantity = op.beat[SUR_E_FILL_QTY +: 32];
    exec_id = op.beat[SUR_E_EXEC_ID +: 32];

    // The second operation of a replace reject restores the original only
    // when the first one was applied and the original's generation still
    // matches, and never raises an alarm.
    if (op.kind == SUR_OP_EV_REPL_RESTORE) begin
      res.h = token[14:0];
      if (res.h < ORDERS && (s == shadow ? ops[op.first].shadow_applied : ops[op.first].applied)
          && s.rec[res.h].gen == int'(token[31:15])
          && s.rec[res.h].state == SUR_ST_REPLACE_SENT
          && s.rec[res.h].link == int'(token2[14:0])) begin
        res.applies = 1'b1;
        res.new_state = SUR_ST_WORKING;
      end
      return res;
    end

    res.dbe = inserts(op.kind) && poisoned.exists(fold(exec_id));
    if (token[14:0] >= ORDERS) begin
      res.reason = SUR_RSN_EV_UNKNOWN;
      res.fail = 1'b1;
      return res;
    end
    res.h = token[14:0];
    r = s.rec[res.h];
    res.leaves_before = r.leaves;
    res.reserved_before = r.reserved;
    if (r.state == SUR_ST_FREE) begin
      res.reason = SUR_RSN_EV_UNKNOWN;
      res.fail = 1'b1;
      return res;
    end
    if (r.gen != int'(token[31:15])) begin
      res.reason = SUR_RSN_EV_STALE;
      res.detail = {17'(r.gen), 15'(res.h)};
      res.fail = 1'b1;
      return res;
    end
    res.live = 1'b1;
    res.used = 1'b1;
    if (res.dbe) begin
      res.reason = SUR_RSN_ECC_DOUBLE;
      res.fail = 1'b1;
      return res;
    end

    case (op.kind)
      SUR_OP_EV_REPL_CLOSE: mismatch = int'(token2[14:0]) != r.link;
      SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_REJECT: mismatch = op.beat[SUR_E_NEW_ID_LO +: 32] != r.clordid[31:0];
      default: mismatch = op.beat[SUR_E_CLORDID_LO +: 32] != r.clordid[31:0];
    endcase
    mismatch |= int'(op.beat[SUR_E_SESSION +: 8]) != r.session;

    case (op.kind)
      SUR_OP_EV_ACK, SUR_OP_EV_CANCEL_REJ: leaves_bad = leaves != r.leaves;
      SUR_OP_EV_FILL: leaves_bad = quantity <= r.leaves && leaves != r.leaves - quantity;
      SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_UNSOL_CANCEL, SUR_OP_EV_EXCH_REJECT: leaves_bad = leaves != 0;
      SUR_OP_EV_REPL_SET: leaves_bad = leaves > r.leaves;
      default: leaves_bad = 1'b0;
    endcase

    dup = exec_id == r.last_exec;
    if (op.kind != SUR_OP_EV_REPL_SET)
      dup |= filter_holds(s, exec_id, extra_valid, extra);

    next = r.state;
    closes = 1'b0;
    state_bad = 1'b0;
    case (op.kind)
      SUR_OP_EV_ACK:
        if (r.state == SUR_ST_SENT && !r.repl) next = SUR_ST_WORKING;
        else if (r.state == SUR_ST_SENT || r.state == SUR_ST_WORKING) state_bad = 1'b1;
      SUR_OP_EV_FILL:
        if (r.state == SUR_ST_SENT && r.repl) state_bad = 1'b1;
        else if (quantity >= r.leaves) closes = 1'b1;
        else if (r.state == SUR_ST_SENT) next = SUR_ST_WORKING;
      SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_UNSOL_CANCEL, SUR_OP_EV_EXCH_REJECT:
        if (r.state == SUR_ST_SENT && r.repl) state_bad = 1'b1;
        else closes = 1'b1;
      SUR_OP_EV_CANCEL_REJ:
        if (op.beat[16]) res.unmark = 1'b1;
        else if (r.state == SUR_ST_CANCEL_SENT) next = SUR_ST_WORKING;
      SUR_OP_EV_REPL_CLOSE:
        if (r.state == SUR_ST_REPLACE_SENT) closes = 1'b1;
        else state_bad = 1'b1;
      SUR_OP_EV_REPL_SET:
        if (r.state == SUR_ST_SENT && r.repl) begin
          next = SUR_ST_WORKING;
          closes = leaves == 0;
        end else state_bad = 1'b1;
      SUR_OP_EV_REPL_REJECT:
        if (r.state == SUR_ST_SENT && r.repl) closes = 1'b1;
        else state_bad = 1'b1;
      default: ;
    endcase

    if (mismatch) begin
      res.reason = SUR_RSN_EV_MISMATCH;
      res.detail = r.clordid[31:0];
    end else if (leaves_bad) begin
      res.reason = SUR_RSN_EV_LEAVES;
      res.detail = r.leaves;
    end else if (dup) begin
      res.reason = SUR_RSN_EV_DUP_EXEC;
      res.detail = exec_id;
    end else if (state_bad) begin
      res.reason = SUR_RSN_EV_STATE;
      res.detail = {28'd0, r.repl, 3'(r.state)};
    end else if (op.kind == SUR_OP_EV_FILL && quantity > r.leaves) begin
      res.reason = SUR_RSN_EV_OVERFILL;
      res.detail = r.leaves;
    end
    res.fail = res.reason != SUR_RSN_NONE && res.reason != SUR_RSN_EV_OVERFILL;
    res.applies = !res.fail;
    res.close = closes && res.applies;
    res.unmark = res.unmark && res.applies;
    res.new_state = next;
    return res;
  endfunction

  function automatic void close_order(model_c s, int h);
    s.index.delete(key_of(s.rec[h].session, s.rec[h].clordid));
    s.rec[h].state = SUR_ST_FREE;
    s.rec[h].gen = (s.rec[h].gen + 1) % (1 << SUR_GEN_W);
    s.free_list.push_back(h);
  endfunction

  // the effect of an operation that commits
  function automatic void apply(op_t op, model_c s, res_t res, bit with_filter);
    rec_t r;
    bit [31:0] leaves;
    bit [31:0] quantity;
    bit [31:0] exec_id;
    if (!res.applies)
      return;
    case (op.kind)
      SUR_OP_NEW, SUR_OP_REPLACE: begin
        void'(s.free_list.pop_front());
        r = s.rec[res.h];
        r.state = SUR_ST_SENT;
        r.repl = op.kind == SUR_OP_REPLACE;
        r.session = op.session;
        r.sell = op.sell;
        r.short = op.short;
        r.account = op.account;
        r.symbol = op.symbol;
        r.clordid = op.clordid;
        r.leaves = op.qty;
        r.price = op.price;
        r.reserved = 64'(op.qty) * op.price;
        r.link = op.kind == SUR_OP_REPLACE ? res.target : 0;
        r.last_exec = 0;
        s.rec[res.h] = r;
        s.index[key_of(op.session, op.clordid)] = res.h;
        if (op.kind == SUR_OP_REPLACE) begin
          s.rec[res.target].state = SUR_ST_REPLACE_SENT;
          s.rec[res.target].link = res.h;
        end
        return;
      end
      SUR_OP_CANCEL: begin
        s.rec[res.target].state = SUR_ST_CANCEL_SENT;
        return;
      end
      SUR_OP_EV_REPL_RESTORE: begin
        s.rec[res.h].state = SUR_ST_WORKING;
        return;
      end
      default: ;
    endcase
    if (!is_report(op.kind) || res.h < 0)
      return;

    leaves = op.beat[SUR_E_LEAVES +: 32];
    quantity = op.beat[SUR_E_FILL_QTY +: 32];
    exec_id = op.beat[SUR_E_EXEC_ID +: 32];
    r = s.rec[res.h];
    r.last_exec = exec_id;
    if (op.kind == SUR_OP_EV_FILL && !res.close) begin
      r.leaves -= quantity;
      r.reserved -= 64'(quantity) * r.price;
    end
    if (op.kind == SUR_OP_EV_REPL_SET) begin
      r.reserved -= 64'(r.leaves - leaves) * r.price;
      r.leaves = leaves;
      r.repl = 1'b0;
    end
    r.state = res.new_state;
    s.rec[res.h] = r;
    if (res.close)
      close_order(s, res.h);
    if (with_filter && inserts(op.kind))
      filter_insert(s, exec_id);
  endfunction

  // ---------------------------------------------------------------------------
  // Launch, with the beat of an event made from the state it will meet
  // ---------------------------------------------------------------------------

  function automatic bit [31:0] token_of_handle(model_c s, int h);
    return {17'(s.rec[h].gen), 15'(h)};
  endfunction

  function automatic bit [31:0] fresh_exec();
    exec_next = exec_next * 32'd1103515245 + 32'd12345;
    if (exec_next == 32'd0)
      exec_next = 32'd7;
    return exec_next;
  endfunction

  // the beat of an event intent against the serial state at its launch
  function automatic bit [255:0] make_beat(op_t op);
    bit [255:0] beat;
    bit [31:0]  token;
    bit [31:0]  token2;
    int         h;
    int         other;
    rec_t       r;
    rec_t       o;
    bit [31:0]  quantity;
    bit [31:0]  leaves;
    bit         pair;

    beat = '0;
    pair = op.form == F_RACK_ORIG || op.form == F_RACK_REPL || op.form == F_RREJ_REPL;
    token = ops[op.ref_a].token;
    h = token[14:0];
    r = shadow.rec[h];
    other = r.link;
    o = shadow.rec[other];
    token2 = token_of_handle(shadow, other);
    beat[SUR_E_SESSION +: 8] = 8'(r.session);
    beat[SUR_E_CLORDID_LO +: 32] = r.clordid[31:0];
    beat[SUR_E_EXEC_ID +: 32] = fresh_exec();
    beat[SUR_E_PRICE +: 64] = 64'($urandom_range(1, 1000000));
    case (op.form)
      F_ACK: begin
        beat[SUR_E_TYPE +: 8] = SUR_EV_ACK;
        leaves = r.leaves;
      end
      F_FILL_PART, F_FILL_ALL, F_FILL_OVER: begin
        beat[SUR_E_TYPE +: 8] = SUR_EV_FILL;
        if (op.form == F_FILL_ALL || r.leaves == 0)
          quantity = r.leaves == 0 ? 32'd1 : r.leaves;
        else if (op.form == F_FILL_PART)
          quantity = r.leaves > 1 ? $urandom_range(1, r.leaves - 1) : 32'd1;
        else
          quantity = r.leaves + $urandom_range(1, 50);
        if (op.fixed)
          quantity = op.fixed_value;
        beat[SUR_E_FILL_QTY +: 32] = quantity;
        leaves = quantity <= r.leaves ? r.leaves - quantity : $urandom_range(0, 9);
      end
      F_CANCEL_ACK, F_UNSOL, F_EXCH_REJECT: begin
        beat[SUR_E_TYPE +: 8] = op.form == F_CANCEL_ACK ? SUR_EV_CANCEL_ACK :
                                op.form == F_UNSOL ? SUR_EV_UNSOL_CANCEL : SUR_EV_EXCH_REJECT;
        leaves = 32'd0;
      end
      F_CANCEL_REJ, F_CANCEL_REJ_GATE: begin
        beat[SUR_E_TYPE +: 8] = SUR_EV_CANCEL_REJ;
        beat[16] = op.form == F_CANCEL_REJ_GATE;
        leaves = r.leaves;
      end
      F_RACK_ORIG: begin
        // the original named, its replacement in token 2
        beat[SUR_E_TYPE +: 8] = SUR_EV_REPLACE_ACK;
        leaves = $urandom_range(0, 2) == 0 ? o.leaves : 32'($urandom_range(0, o.leaves));
        if (op.fixed)
          leaves = op.fixed_value;
        beat[SUR_E_NEW_ID_LO +: 32] = o.clordid[31:0];
      end
      F_RACK_REPL: begin
        // the replacement named by token 2, the one its link names first
        beat[SUR_E_TYPE +: 8] = SUR_EV_REPLACE_ACK;
        leaves = $urandom_range(0, 2) == 0 ? r.leaves : 32'($urandom_range(0, r.leaves));
        beat[SUR_E_NEW_ID_LO +: 32] = r.clordid[31:0];
        beat[SUR_E_SESSION +: 8] = 8'(r.session);
        beat[SUR_E_CLORDID_LO +: 32] = o.clordid[31:0];
        {token, token2} = {token2, token};
      end
      F_RREJ_REPL: begin
        beat[SUR_E_TYPE +: 8] = SUR_EV_REPLACE_REJ;
        leaves = $urandom_range(0, 100);
        beat[SUR_E_NEW_ID_LO +: 32] = r.clordid[31:0];
      end
      default: leaves = 32'd0;
    endcase
    if (op.faults & X_LEAVES)
      leaves = leaves + 32'd1;
    beat[SUR_E_LEAVES +: 32] = leaves;
    if (op.faults & X_SESSION)
      beat[SUR_E_SESSION +: 8] = 8'((r.session + 1) % SUR_SESSIONS);
    if ((op.faults & X_CLORDID) && pair)
      beat[SUR_E_NEW_ID_LO] = ~beat[SUR_E_NEW_ID_LO];
    else if (op.faults & X_CLORDID)
      beat[SUR_E_CLORDID_LO] = ~beat[SUR_E_CLORDID_LO];
    if (op.faults & X_DUP_LAST)
      beat[SUR_E_EXEC_ID +: 32] = r.last_exec != 0 ? r.last_exec : beat[SUR_E_EXEC_ID +: 32];
    if (op.exec_fixed)
      beat[SUR_E_EXEC_ID +: 32] = op.exec_value;
    if ((op.faults & X_DUP_RECENT) && recent_exec.size() > 0)
      beat[SUR_E_EXEC_ID +: 32] = recent_exec[$urandom_range(0, recent_exec.size() - 1)];
    if (op.faults & X_HANDLE)
      token[14:0] = 15'(ORDERS + $urandom_range(0, 32767 - ORDERS));
    if (op.faults & X_STALE)
      token[31:15] = token[31:15] + 17'($urandom_range(1, 2));
    if ((op.faults & X_LINK) && pair)
      token2[14:0] = 15'((token2[14:0] + 1) % ORDERS);
    beat[SUR_E_TOKEN +: 32] = token;
    // token 2 takes the place of the client order ID
    if (pair)
      beat[SUR_E_TOKEN2 +: 32] = token2;
    return beat;
  endfunction

  function automatic bit [SUR_OP_W-1:0] kind_of_form(int form, bit second);
    case (form)
      F_ACK: return SUR_OP_EV_ACK;
      F_FILL_PART, F_FILL_ALL, F_FILL_OVER: return SUR_OP_EV_FILL;
      F_CANCEL_ACK: return SUR_OP_EV_CANCEL_ACK;
      F_UNSOL: return SUR_OP_EV_UNSOL_CANCEL;
      F_EXCH_REJECT: return SUR_OP_EV_EXCH_REJECT;
      F_CANCEL_REJ, F_CANCEL_REJ_GATE: return SUR_OP_EV_CANCEL_REJ;
      F_RACK_ORIG, F_RACK_REPL: return second ? SUR_OP_EV_REPL_SET : SUR_OP_EV_REPL_CLOSE;
      F_RREJ_REPL: return second ? SUR_OP_EV_REPL_RESTORE : SUR_OP_EV_REPL_REJECT;
      F_REF_PRICE: return SUR_OP_EV_REF_PRICE;
      default: return SUR_OP_EV_BAD;
    endcase
  endfunction

  function automatic bit [SUR_DESC_KEEP_W-1:0] order_desc(op_t op);
    bit [SUR_DESC_KEEP_W-1:0] desc;
    desc = '0;
    desc[SUR_D_MSG +: 8] = op.kind == SUR_OP_NEW ? SUR_MSG_NEW : op.kind == SUR_OP_CANCEL ? SUR_MSG_CANCEL :
                           SUR_MSG_REPLACE;
    desc[SUR_D_SIDE +: 8] = op.short ? SUR_SIDE_SHORT : op.sell ? SUR_SIDE_SELL : SUR_SIDE_BUY;
    desc[SUR_D_ORD_TYPE +: 8] = SUR_ORD_LIMIT;
    desc[SUR_D_ACCOUNT +: 16] = 16'(op.account);
    desc[SUR_D_SYMBOL +: 16] = 16'(op.symbol);
    desc[SUR_D_QTY +: 32] = op.qty;
    desc[SUR_D_PRICE +: 64] = op.price;
    desc[SUR_D_CLORDID +: 64] = op.clordid;
    if (op.kind != SUR_OP_NEW)
      desc[SUR_D_ORIG_ID +: 64] = ops[op.target].clordid;
    return desc;
  endfunction

  task automatic drive_idle();
    op_valid_p0 = 1'b0;
    op_kind_p0 = SUR_OP_NONE;
    op_session_p0 = '0;
    op_desc_p0 = '0;
    op_sets_p0 = '0;
    ctl_addr_p0 = '0;
    ctl_table_p0 = '0;
    ctl_data_p0 = '0;
    csr_scrub_en = 1'b0;
  endtask

  // No exchange answers before the verdict has left, so an event waits until
  // the orders behind both its tokens are 24 cycles old.
  function automatic bit young_handle(int h);
    return h >= 0 && h < ORDERS && creator[h] >= 0 && ops[creator[h]].launch_cycle > cycle - SUR_P_VERDICT - 2;
  endfunction

  function automatic bit too_young(op_t op);
    int h;
    if (op.ref_a < 0 || op.first >= 0)
      return 1'b0;
    h = ops[op.ref_a].token[14:0];
    if (op.form == F_RACK_ORIG || op.form == F_RACK_REPL || op.form == F_RREJ_REPL)
      return young_handle(h) || young_handle(shadow.rec[h].link);
    return young_handle(h);
  endfunction

  // serial outcome at launch, for the beats of later events
  task automatic launch(int index);
    op_t  op;
    res_t res;
    op = ops[index];
    if (is_event(op.kind)) begin
      if (op.first >= 0) begin
        // second operation: the first one's beat with its tokens swapped
        op.beat = ops[op.first].beat;
        op.beat[SUR_E_TOKEN +: 32] = ops[op.first].beat[SUR_E_TOKEN2 +: 32];
        op.beat[SUR_E_TOKEN2 +: 32] = ops[op.first].beat[SUR_E_TOKEN +: 32];
      end else if (op.kind == SUR_OP_EV_REF_PRICE) begin
        op.beat = '0;
        op.beat[SUR_E_TYPE +: 8] = SUR_EV_REF_PRICE;
        op.beat[SUR_E_SYMBOL +: 16] = 16'($urandom_range(0, 99));
        op.beat[SUR_E_PRICE +: 64] = 64'($urandom_range(1, 99999));
      end else if (op.kind == SUR_OP_EV_BAD) begin
        op.beat = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
      end else begin
        op.beat = make_beat(op);
      end
      op_session_p0 = op.beat[SUR_E_SESSION +: SUR_SESSION_W];
      op_desc_p0 = '0;
      op_desc_p0[255:0] = op.beat;
      op_sets_p0 = '0;
      if (inserts(op.kind) && poisoned.exists(fold(op.beat[SUR_E_EXEC_ID +: 32])))
        xid_reports_expected++;
      if (inserts(op.kind)) begin
        recent_exec.push_back(op.beat[SUR_E_EXEC_ID +: 32]);
        if (recent_exec.size() > 6)
          void'(recent_exec.pop_front());
      end
    end else begin
      op_session_p0 = 4'(op.session);
      op_desc_p0 = order_desc(op);
      op_sets_p0 = order_sets_ref(4'(op.session), op_desc_p0[SUR_D_CLORDID +: 64], op_desc_p0[SUR_D_ORIG_ID +: 64]);
    end
    op_valid_p0 = 1'b1;
    op_kind_p0 = op.kind;
    op.launched = 1'b1;
    ops[index] = op;

    res = evaluate(op, shadow, 1'b0, 32'd0);
    // another unit's reject or double-bit error keeps the operation from committing
    if (op.other_reject)
      res.applies = 1'b0;
    if (op.kind == SUR_OP_EV_BAD)
      res.applies = 1'b0;
    if ((op.kind == SUR_OP_NEW || op.kind == SUR_OP_REPLACE) && res.applies) begin
      ops[index].token = token_of_handle(shadow, res.h);
      creator[res.h] = index;
    end
    ops[index].launch_cycle = cycle;
    ops[index].shadow_applied = res.applies;
    apply(ops[index], shadow, res, 1'b1);
    ops[index].commit = res.applies;
    if (op.kind == SUR_OP_CANCEL || op.kind == SUR_OP_REPLACE)
      closer_at[cycle] = 1'b1;
    if (is_order(op.kind))
      last_order_cycle = cycle;
    launched++;
  endtask

  // ---------------------------------------------------------------------------
  // Pipeline and checks, once a cycle at the falling edge
  // ---------------------------------------------------------------------------

  res_t p10_res;
  bit   p10_valid;

  task automatic step();
    int   next;
    op_t  op;
    res_t res;

    for (int k = LAST_STAGE; k > 0; k--)
      stage[k] = stage[k - 1];
    stage[0] = -1;
    cycle++;

    // P11: the commit picked a cycle ago
    vdt_commit_p11 = 1'b0;
    if (stage[LAST_STAGE] >= 0) begin
      op = ops[stage[LAST_STAGE]];
      vdt_commit_p11 = op.commit;
      res = evaluate(op, m, 1'b0, 32'd0);
      if (op.commit) begin
        ops[stage[LAST_STAGE]].applied = res.applies;
        apply(ops[stage[LAST_STAGE]], m, res, 1'b1);
      end
    end

    // P0 launch under the rules of sur_evt: packets two cycles apart, no
    // event four cycles after a cancel or replace
    drive_idle();
    if (!hold && !stall_q && plan.size() > 0) begin
      next = plan[0];
      if (next < 0) begin
        void'(plan.pop_front());
      end else if (is_order(ops[next].kind) && last_order_cycle == cycle - 1) begin
      end else if (is_event(ops[next].kind) && closer_at.exists(cycle - 4)) begin
      end else if (is_event(ops[next].kind) && too_young(ops[next])) begin
      end else begin
        void'(plan.pop_front());
        stage[0] = next;
        launch(next);
      end
    end

    // P9 price and notional of an order
    ari_price_p9 = '0;
    ari_notional_p9 = '0;
    if (stage[SUR_P_FORWARD] >= 0 && is_order(ops[stage[SUR_P_FORWARD]].kind)) begin
      ari_price_p9 = ops[stage[SUR_P_FORWARD]].price;
      ari_notional_p9 = 64'(ops[stage[SUR_P_FORWARD]].qty) * ops[stage[SUR_P_FORWARD]].price;
    end

    #1;
    if (stage[LAST_STAGE] >= 0)
      check_p11(stage[LAST_STAGE]);
    p10_valid = 1'b0;
    if (stage[SUR_P_DECIDE] >= 0)
      check_p10(stage[SUR_P_DECIDE]);
    if (stage[SUR_P_FORWARD] >= 0)
      check_p9(stage[SUR_P_FORWARD]);
    if (stage[SUR_P_EV_KEYS] >= 0)
      check_p4(stage[SUR_P_EV_KEYS]);
    else if (wot_ev_valid_p4 !== 1'b0)
      fail($sformatf("ev_valid %b with nothing at P4", wot_ev_valid_p4));
  endtask

  task automatic check_p11(int index);
    op_t op = ops[index];
    if ((op.kind == SUR_OP_NEW || op.kind == SUR_OP_REPLACE) && op.commit && op.applied
        && wot_token_p11 !== op.token)
      fail($sformatf("op %0d kind %0d: token %08h, expected %08h", index, op.kind, wot_token_p11, op.token));
  endtask

  task automatic check_p10(int index);
    op_t  op;
    res_t res;
    op = ops[index];
    res = evaluate(op, m, 1'b0, 32'd0);
    p10_res = res;
    p10_valid = 1'b1;
    if (trace)
      $display("%0d P10 op %0d kind %0d form %0d session %0d clordid %h target %0d token %08h/%08h exec %08h: model %02h h %0d target %0d, seen %02h fail %b detail %08h",
               cycle, index, op.kind, op.form, is_event(op.kind) ? int'(op.beat[SUR_E_SESSION +: 8]) : op.session,
               op.clordid, op.target, is_event(op.kind) ? op.beat[SUR_E_TOKEN +: 32] : op.token,
               op.beat[SUR_E_TOKEN2 +: 32], op.beat[SUR_E_EXEC_ID +: 32], res.reason, res.h, res.target,
               wot_reason_p10, wot_fail_p10, wot_detail_p10);

    if (is_report(op.kind) && res.h >= 0 && res.h < ORDERS) begin
      for (int row = 0; row < ROWS; row++)
        if (op.form == row && ((row == F_RACK_REPL) == (op.first >= 0))
            && (res.reason == SUR_RSN_NONE || res.reason == SUR_RSN_EV_STATE || res.reason == SUR_RSN_EV_OVERFILL
                || (res.reason == SUR_RSN_EV_UNKNOWN && m.rec[res.h].state == SUR_ST_FREE)))
          visited[row][column_of(m.rec[res.h])]++;
    end

    if (op.kind == SUR_OP_EV_BAD) begin
      ops[index].commit = 1'b0;
      return;
    end
    if (wot_fail_p10 !== 1'b0 && wot_fail_p10 !== 1'b1)
      fail($sformatf("op %0d: wot_fail_p10 unknown", index));
    if (is_order(op.kind)) begin
      // later events name the token that the serial model gives
      if ((op.kind == SUR_OP_NEW || op.kind == SUR_OP_REPLACE) && res.applies && !op.other_reject) begin
        ops[index].token = token_of_handle(m, res.h);
        creator[res.h] = index;
      end
      if (wot_reason_p10 !== res.reason)
        fail($sformatf("op %0d kind %0d: reason %02h, expected %02h", index, op.kind, wot_reason_p10, res.reason));
      ops[index].commit = !wot_fail_p10 && !op.other_reject;
      return;
    end

    ops[index].commit = !wot_fail_p10 && !op.other_reject;
    if (op.kind == SUR_OP_EV_REF_PRICE) begin
      if (wot_fail_p10 !== 1'b0 || wot_reason_p10 !== SUR_RSN_NONE)
        fail($sformatf("op %0d REF_PRICE: fail %b reason %02h", index, wot_fail_p10, wot_reason_p10));
      return;
    end
    if (op.kind == SUR_OP_EV_REPL_RESTORE) begin
      if (res.applies) restores_applied++;
      else restores_skipped++;
      if (wot_reason_p10 !== SUR_RSN_NONE || (res.applies && wot_fail_p10 !== 1'b0))
        fail($sformatf("op %0d restore of %08h (applies %b): fail %b reason %02h", index,
                       op.beat[SUR_E_TOKEN +: 32], res.applies, wot_fail_p10, wot_reason_p10));
      return;
    end

    reason_count[res.reason]++;
    if (wot_reason_p10 !== res.reason || wot_fail_p10 !== res.fail
        || (res.reason != SUR_RSN_NONE && res.reason != SUR_RSN_ECC_DOUBLE && wot_detail_p10 !== res.detail))
      fail($sformatf("op %0d kind %0d token %08h exec %08h: reason %02h fail %b detail %08h, expected %02h %b %08h",
                     index, op.kind, op.beat[SUR_E_TOKEN +: 32], op.beat[SUR_E_EXEC_ID +: 32], wot_reason_p10,
                     wot_fail_p10, wot_detail_p10, res.reason, res.fail, res.detail));
    if (res.applies && (wot_close_p10 !== res.close || wot_unmark_p10 !== res.unmark))
      fail($sformatf("op %0d kind %0d: close %b unmark %b, expected %b %b", index, op.kind, wot_close_p10,
                     wot_unmark_p10, res.close, res.unmark));
    if (wot_used_p10 !== res.used)
      fail($sformatf("op %0d kind %0d: used %b, expected %b", index, op.kind, wot_used_p10, res.used));
    if (wot_dbe_p10 !== res.dbe)
      fail($sformatf("op %0d kind %0d exec %08h: dbe %b, expected %b", index, op.kind, op.beat[SUR_E_EXEC_ID +: 32],
                     wot_dbe_p10, res.dbe));
  endtask

  task automatic check_version(int index, int v, res_t res);
    op_t op = ops[index];
    if (res.h < 0 || res.h >= ORDERS)
      return;
    if (res.live && (wot_ev_leaves_p9[32*v +: 32] !== res.leaves_before
                     || wot_ev_reserved_p9[64*v +: 64] !== res.reserved_before))
      fail($sformatf("op %0d kind %0d version %0d: leaves %0d reserved %0d, expected %0d %0d", index, op.kind, v,
                     wot_ev_leaves_p9[32*v +: 32], wot_ev_reserved_p9[64*v +: 64], res.leaves_before,
                     res.reserved_before));
    if (res.applies && wot_ev_close_p9[v] !== res.close)
      fail($sformatf("op %0d kind %0d version %0d: close %b, expected %b", index, op.kind, v, wot_ev_close_p9[v],
                     res.close));
  endtask

  task automatic check_p9(int index);
    op_t    op;
    op_t    ahead;
    res_t   base;
    res_t   taken;
    model_c view;
    bit     extra_valid;
    rec_t   r;
    op = ops[index];
    if (!is_report(op.kind))
      return;
    checks_p9++;
    base = evaluate(op, m, 1'b0, 32'd0);
    check_version(index, 0, base);
    if (base.live && (op.kind == SUR_OP_EV_FILL || op.kind == SUR_OP_EV_REPL_SET)) begin
      r = m.rec[base.h];
      if (wot_ev_amount_p9 !== 64'(r.price * (op.kind == SUR_OP_EV_FILL ? op.beat[SUR_E_FILL_QTY +: 32] :
                                                op.beat[SUR_E_LEAVES +: 32])))
        fail($sformatf("op %0d kind %0d: amount %0d", index, op.kind, wot_ev_amount_p9));
    end

    // the same with the operation at P10 applied as if it commits
    if (stage[SUR_P_DECIDE] < 0 || !p10_valid) begin
      check_version(index, 1, base);
      return;
    end
    ahead = ops[stage[SUR_P_DECIDE]];
    if (ahead.kind == SUR_OP_EV_REF_PRICE || ahead.kind == SUR_OP_EV_BAD) begin
      check_version(index, 1, base);
      return;
    end
    if (!p10_res.applies)
      return;
    view = m.clone();
    ahead.applied = p10_res.applies;
    apply(ahead, view, p10_res, 1'b0);
    extra_valid = inserts(ahead.kind);
    taken = evaluate(op, view, extra_valid, ahead.beat[SUR_E_EXEC_ID +: 32]);
    check_version(index, 1, taken);
    checks_v1++;
  endtask

  // reports checked at P4, by short bit and kind
  int short_keys [2][32];

  task automatic check_p4(int index);
    op_t  op;
    int   h;
    bit   expected;
    op = ops[index];
    if (is_order(op.kind) && wot_ev_valid_p4 !== 1'b0)
      fail($sformatf("op %0d kind %0d: ev_valid %b for an order", index, op.kind, wot_ev_valid_p4));
    if (!is_event(op.kind) || op.kind == SUR_OP_EV_REPL_RESTORE)
      return;
    h = op.beat[SUR_E_TOKEN +: 15];
    expected = is_report(op.kind) && h < ORDERS;
    if (wot_ev_valid_p4 !== expected)
      fail($sformatf("op %0d kind %0d: ev_valid %b, expected %b", index, op.kind, wot_ev_valid_p4, expected));
    else if (expected && (wot_ev_account_p4 !== 16'(m.rec[h].account) || wot_ev_symbol_p4 !== 16'(m.rec[h].symbol)
                          || wot_ev_sell_p4 !== m.rec[h].sell || wot_ev_short_p4 !== m.rec[h].short))
      fail($sformatf("op %0d kind %0d: keys %0d %0d %b %b, expected %0d %0d %b %b", index, op.kind,
                     wot_ev_account_p4, wot_ev_symbol_p4, wot_ev_sell_p4, wot_ev_short_p4, m.rec[h].account,
                     m.rec[h].symbol, m.rec[h].sell, m.rec[h].short));
    else if (expected)
      short_keys[m.rec[h].short][op.kind]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      stall_q <= wot_stall;
      if (wot_ecc_valid === 1'b1) begin
        if (wot_ecc_double === 1'b1 && wot_ecc_table === SUR_TID_EXECID
            && poisoned.exists(int'(wot_ecc_addr)))
          xid_reports_seen++;
        else
          fail($sformatf("unexpected ECC report: double %b table %0d address %0d", wot_ecc_double, wot_ecc_table,
                         wot_ecc_addr));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  bit [63:0] clordid_next;

  function automatic int push(op_t op);
    if (op.kind != SUR_OP_EV_REPL_RESTORE && op.kind != SUR_OP_EV_REPL_SET)
      op.other_reject = $urandom_range(0, 99) < veto_percent;
    ops.push_back(op);
    plan.push_back(ops.size() - 1);
    return ops.size() - 1;
  endfunction

  function automatic void gap(int cycles);
    repeat (cycles)
      plan.push_back(-1);
  endfunction

  function automatic op_t blank();
    op_t op;
    op = '{default: 0};
    op.target = -1;
    op.ref_a = -1;
    op.first = -1;
    return op;
  endfunction

  function automatic int new_order();
    op_t op = blank();
    int  side;
    op.kind = SUR_OP_NEW;
    op.session = $urandom_range(0, SUR_SESSIONS - 1);
    clordid_next = clordid_next + 64'h0000_0001_0000_0003;
    op.clordid = clordid_next;
    op.account = $urandom_range(0, 999);
    op.symbol = $urandom_range(0, 999);
    side = $urandom_range(SUR_SIDE_BUY, SUR_SIDE_SHORT);
    op.sell = side != SUR_SIDE_BUY;
    op.short = side == SUR_SIDE_SHORT;
    op.qty = $urandom_range(2, 500);
    op.price = $urandom_range(1, 100000);
    return push(op);
  endfunction

  // cancel or replace of the order that an earlier NEW or REPLACE created
  function automatic int order_on(bit [SUR_OP_W-1:0] kind, int target);
    op_t op = blank();
    op.kind = kind;
    op.target = target;
    op.session = ops[target].session;
    op.account = ops[target].account;
    op.symbol = ops[target].symbol;
    op.sell = ops[target].sell;
    op.short = ops[target].short;
    if (kind == SUR_OP_REPLACE) begin
      clordid_next = clordid_next + 64'h0000_0001_0000_0003;
      op.clordid = clordid_next;
      op.qty = $urandom_range(2, 500);
      op.price = $urandom_range(1, 100000);
    end else begin
      op.clordid = ops[target].clordid;
    end
    return push(op);
  endfunction

  // an event on the order created by ref_a; a replace ack or reject is two
  function automatic int event_on(int form, int ref_a, int faults = 0);
    op_t op = blank();
    int first;
    op.kind = kind_of_form(form, 1'b0);
    op.form = form;
    op.ref_a = ref_a;
    op.faults = faults;
    first = push(op);
    if (form == F_RACK_ORIG || form == F_RACK_REPL || form == F_RREJ_REPL) begin
      op.kind = kind_of_form(form, 1'b1);
      op.first = first;
      void'(push(op));
    end
    return first;
  endfunction

  function automatic void settle();
    gap(SETTLE);
  endfunction

  // After a mismatch the launch-time state can differ from the checked one,
  // so it is taken again whenever the pipeline is empty.
  task automatic drain();
    while (plan.size() > 0)
      @(negedge clk);
    repeat (LAST_STAGE + 4)
      @(negedge clk);
    shadow = m.clone();
  endtask

  // close every live order with a clean unsolicited cancel
  function automatic bit is_live(int i);
    return (ops[i].kind == SUR_OP_NEW || ops[i].kind == SUR_OP_REPLACE) && ops[i].commit
           && shadow.rec[ops[i].token[14:0]].state != SUR_ST_FREE
           && shadow.rec[ops[i].token[14:0]].gen == int'(ops[i].token[31:15]);
  endfunction

  // An unconfirmed replacement takes no cancel, so it is rejected first,
  // which gives its original back.
  task automatic close_all();
    drain();
    foreach (ops[i])
      if (is_live(i) && shadow.rec[ops[i].token[14:0]].state == SUR_ST_SENT && shadow.rec[ops[i].token[14:0]].repl)
        void'(event_on(F_RREJ_REPL, i));
    foreach (ops[i])
      if (is_live(i) && !(shadow.rec[ops[i].token[14:0]].state == SUR_ST_SENT && shadow.rec[ops[i].token[14:0]].repl))
        void'(event_on(F_UNSOL, i));
    settle();
    drain();
    foreach (ops[i])
      if (is_live(i))
        void'(event_on(F_UNSOL, i));
    settle();
    drain();
  endtask

  // an order in one lifecycle column; returns the operation that names it
  task automatic build_column(int column, output int named);
    int n;
    int r;
    n = new_order();
    settle();
    case (column)
      C_FREE: begin
        void'(event_on(F_CANCEL_ACK, n));
        named = n;
      end
      C_SENT: named = n;
      C_WORKING: begin
        void'(event_on(F_ACK, n));
        named = n;
      end
      C_CANCEL_SENT: begin
        void'(event_on(F_ACK, n));
        void'(order_on(SUR_OP_CANCEL, n));
        named = n;
      end
      default: begin
        void'(event_on(F_ACK, n));
        r = order_on(SUR_OP_REPLACE, n);
        named = column == C_SENT_R ? r : n;
      end
    endcase
    settle();
  endtask

  // every row of the event table in every column, each followed by an ACK
  task automatic run_lifecycle(int rounds);
    int named;
    for (int round = 0; round < rounds; round++)
      for (int row = 0; row < ROWS; row++)
        for (int column = 0; column < 6; column++) begin
          build_column(column, named);
          drain();
          void'(event_on(row, named));
          gap($urandom_range(0, 2));
          void'(event_on(F_ACK, named));
          settle();
          close_all();
        end
  endtask

  // random faults on each row, so that several checks fail at once
  task automatic run_priority(int count);
    int named;
    int faults;
    for (int n = 0; n < count; n++) begin
      build_column($urandom_range(0, 5), named);
      drain();
      repeat (4) begin
        faults = $urandom_range(0, 255);
        if ($urandom_range(0, 3) != 0)
          faults &= ~(X_HANDLE | X_STALE);
        void'(event_on($urandom_range(0, ROWS - 1), named, faults));
        gap($urandom_range(0, 1));
      end
      settle();
      close_all();
    end
  endtask

  // one execution ID on two reports at distances 1 to 13, on one order or two
  task automatic run_duplicates(int rounds);
    int a;
    int b;
    int first;
    for (int r = 0; r < rounds; r++) begin
      a = new_order();
      b = new_order();
      settle();
      first = event_on(F_ACK, a);
      gap(r % 13);
      void'(event_on(r % 2 == 0 ? F_FILL_PART : F_CANCEL_REJ, r % 3 == 0 ? a : b, X_DUP_RECENT));
      void'(event_on(F_FILL_PART, a, X_DUP_LAST));
      // the second operation of a replace ack checks its record only
      void'(event_on(F_ACK, b));
      settle();
      close_all();
    end
  endtask

  // replace acks and rejects, clean and not, with orders between their operations
  task automatic run_replace(int rounds);
    int n;
    int r;
    int form;
    for (int k = 0; k < rounds; k++) begin
      n = new_order();
      settle();
      void'(event_on(F_ACK, n));
      r = order_on(SUR_OP_REPLACE, n);
      settle();
      form = k % 2 == 0 ? F_RACK_ORIG : F_RREJ_REPL;
      if (k % 4 == 1)
        // op 1 fails, so the restore must leave the original alone
        void'(event_on(F_RREJ_REPL, r, X_CLORDID));
      else if (k % 8 == 4)
        // op 1 fails on its link, op 2 still confirms the replacement
        void'(event_on(F_RACK_ORIG, n, X_LINK));
      else begin
        void'(event_on(form, form == F_RACK_ORIG ? n : r, k % 8 == 6 ? X_LEAVES : 0));
        if (k % 3 == 0) begin
          // an order that lands between the two operations
          plan.insert(plan.size() - 1, ops.size());
          ops.push_back(blank());
          ops[ops.size() - 1].kind = SUR_OP_NEW;
          ops[ops.size() - 1].session = $urandom_range(0, SUR_SESSIONS - 1);
          clordid_next = clordid_next + 64'h0000_0001_0000_0003;
          ops[ops.size() - 1].clordid = clordid_next;
          ops[ops.size() - 1].qty = 10;
          ops[ops.size() - 1].price = 100;
          between_pairs++;
        end
      end
      gap($urandom_range(0, 2));
      void'(event_on(F_ACK, n));
      void'(event_on(F_ACK, r));
      void'(event_on(F_FILL_PART, n));
      void'(event_on(F_FILL_PART, r));
      settle();
      close_all();
    end
  endtask

  // fills in the slot before and after a replace of one order, then the ack
  task automatic run_fill_replace(int rounds);
    int n;
    int r;
    for (int k = 0; k < rounds; k++) begin
      n = new_order();
      settle();
      void'(event_on(F_ACK, n));
      gap(2);
      if (k % 2 == 0) begin
        void'(event_on(k % 4 == 0 ? F_FILL_PART : F_FILL_ALL, n));
        r = order_on(SUR_OP_REPLACE, n);
      end else begin
        r = order_on(SUR_OP_REPLACE, n);
        void'(event_on(k % 4 == 1 ? F_FILL_PART : F_FILL_ALL, n));
      end
      settle();
      void'(event_on(F_RACK_ORIG, n));
      gap(1);
      void'(event_on(F_FILL_PART, r));
      settle();
      close_all();
    end
  endtask

  // runs of events on one order in consecutive cycles
  task automatic run_consecutive(int rounds);
    int n;
    int forms [$] = '{F_FILL_PART, F_FILL_PART, F_CANCEL_REJ, F_ACK, F_CANCEL_REJ_GATE, F_FILL_ALL, F_FILL_PART,
                      F_CANCEL_ACK, F_UNSOL};
    for (int k = 0; k < rounds; k++) begin
      n = new_order();
      settle();
      void'(event_on(F_ACK, n));
      for (int e = 0; e < 5 + k % 4; e++)
        void'(event_on(forms[$urandom_range(0, forms.size() - 1)], n, $urandom_range(0, 7) == 0 ? X_LEAVES : 0));
      if (k % 3 == 0) begin
        void'(order_on(SUR_OP_CANCEL, n));
        gap(1);
        void'(event_on(F_CANCEL_REJ, n));
        void'(event_on(F_CANCEL_ACK, n));
      end
      settle();
      close_all();
    end
  endtask

  // an event on one order, then a cancel or replace of another one 1 to 12
  // slots later
  task automatic run_event_order(int rounds);
    int a;
    int b;
    int forms [3] = '{F_ACK, F_FILL_PART, F_UNSOL};
    for (int k = 0; k < rounds; k++) begin
      a = new_order();
      b = new_order();
      settle();
      void'(event_on(F_ACK, a));
      settle();
      void'(event_on(forms[k % 3], b));
      gap(k % 12);
      void'(order_on(k % 2 == 0 ? SUR_OP_CANCEL : SUR_OP_REPLACE, a));
      settle();
      close_all();
    end
  endtask

  // a cancel of one order, events behind it, then a cancel or replace of
  // another order four slots after the first cancel
  task automatic run_cancel_events_order(int rounds);
    int a;
    int b;
    int c;
    for (int k = 0; k < rounds; k++) begin
      a = new_order();
      b = new_order();
      c = new_order();
      settle();
      void'(event_on(F_ACK, a));
      void'(event_on(F_ACK, b));
      void'(event_on(F_ACK, c));
      settle();
      void'(order_on(SUR_OP_CANCEL, a));
      if (k % 2 == 0) void'(event_on(F_CANCEL_REJ, c));
      else gap(1);
      if (k % 4 < 2) void'(event_on(F_REF_PRICE, c));
      else gap(1);
      void'(event_on((k / 4) % 2 == 0 ? F_UNSOL : F_ACK, a));
      void'(order_on((k / 8) % 2 == 0 ? SUR_OP_REPLACE : SUR_OP_CANCEL, b));
      settle();
      close_all();
    end
  endtask

  // The worked example of the specification: a buy of 100 at 10.00 replaced
  // by 100 at 10.05, 40 filled in the slot after the replace, then the ack
  // at 60 leaves 603,000,000 reserved on the replacement.
  task automatic run_example(int rounds);
    int a;
    int r;
    int fill;
    int ack;
    int h;
    for (int k = 0; k < rounds; k++) begin
      a = new_order();
      ops[a].sell = 1'b0;
      ops[a].short = 1'b0;
      ops[a].qty = 100;
      ops[a].price = 64'd10_000_000;
      settle();
      void'(event_on(F_ACK, a));
      settle();
      r = order_on(SUR_OP_REPLACE, a);
      ops[r].qty = 100;
      ops[r].price = 64'd10_050_000;
      fill = event_on(F_FILL_PART, a);
      ops[fill].fixed = 1'b1;
      ops[fill].fixed_value = 40;
      settle();
      ack = event_on(F_RACK_ORIG, a);
      ops[ack].fixed = 1'b1;
      ops[ack].fixed_value = 60;
      settle();
      // the probe shows the reservation at P9
      void'(event_on(F_CANCEL_REJ, r));
      drain();
      h = ops[r].token[14:0];
      if (m.rec[h].leaves != 60 || m.rec[h].reserved != 64'd603_000_000 || m.rec[h].state != SUR_ST_WORKING)
        fail($sformatf("example: replacement leaves %0d reserved %0d state %0d, expected 60 603000000 %0d",
                       m.rec[h].leaves, m.rec[h].reserved, m.rec[h].state, SUR_ST_WORKING));
      if (m.rec[ops[a].token[14:0]].state != SUR_ST_FREE)
        fail("example: the original is still live");
      close_all();
    end
  endtask

  `include "ecc_lane_pick.svh"

  function automatic bit [31:0] exec_in_set(int set);
    bit [31:0] id;
    do begin
      id = fresh_exec();
      id[XID_W-1:0] = id[XID_W-1:0] ^ XID_W'(fold(id)) ^ XID_W'(set);
    end while (id == 32'd0);
    return id;
  endfunction

  // a double-bit error in one EXECID set, then reports that read it on live,
  // stale and replaced orders
  task automatic run_ecc(int rounds);
    int a;
    int b;
    int r;
    int set;
    int e;
    int forms [3] = '{F_ACK, F_FILL_PART, F_CANCEL_REJ};
    for (int k = 0; k < rounds; k++) begin
      a = new_order();
      b = new_order();
      settle();
      void'(event_on(F_ACK, a));
      void'(event_on(F_ACK, b));
      r = order_on(SUR_OP_REPLACE, b);
      settle();
      drain();
      do
        set = $urandom_range(0, XID_SETS - 1);
      while (poisoned.exists(set));
      pick_bits(SUR_XID_W, xid_inject_bit_a, xid_inject_bit_b);
      xid_inject_set = set;
      xid_inject_done = 1'b0;
      ->xid_inject_now;
      wait (xid_inject_done);
      poisoned[set] = 1'b1;
      e = event_on(forms[k % 3], a);
      ops[e].exec_fixed = 1'b1;
      ops[e].exec_value = exec_in_set(set);
      e = event_on(F_RACK_ORIG, b);
      ops[e].exec_fixed = 1'b1;
      ops[e].exec_value = exec_in_set(set);
      ops[e + 1].exec_fixed = 1'b1;
      ops[e + 1].exec_value = ops[e].exec_value;
      // a token of a closed order reads the set without using it
      e = event_on(F_ACK, k == 0 ? a : ops.size() - 40 > 0 ? 0 : a, X_STALE);
      ops[e].exec_fixed = 1'b1;
      ops[e].exec_value = exec_in_set(set);
      gap(2);
      void'(event_on(F_FILL_PART, a));
      settle();
      close_all();
    end
  endtask

  // handles closed and taken again, old tokens stale or unknown
  task automatic run_recycle(int rounds);
    int old [$];
    int n;
    for (int k = 0; k < rounds; k++) begin
      for (int i = 0; i < ORDERS / 2; i++)
        old.push_back(new_order());
      settle();
      close_all();
      for (int i = 0; i < ORDERS / 4; i++)
        void'(new_order());
      settle();
      for (int i = 0; i < 6; i++)
        void'(event_on($urandom_range(0, 8), old[$urandom_range(0, old.size() - 1)]));
      n = new_order();
      settle();
      void'(event_on(F_ACK, n));
      settle();
      close_all();
      if (old.size() > 40)
        old = old[old.size() - 40:$];
    end
  endtask

  // a random mix on a few live orders
  task automatic run_random(int count);
    int live [$];
    int pick;
    int row;
    for (int n = 0; n < count; n++) begin
      if (live.size() < 4 || $urandom_range(0, 9) == 0) begin
        live.push_back(new_order());
        settle();
      end
      pick = live[$urandom_range(0, live.size() - 1)];
      case ($urandom_range(0, 19))
        0: void'(order_on(SUR_OP_CANCEL, pick));
        1: live.push_back(order_on(SUR_OP_REPLACE, pick));
        2: void'(event_on(F_REF_PRICE, pick));
        3: void'(event_on(F_GARBAGE, pick));
        default: begin
          row = $urandom_range(0, ROWS - 1);
          void'(event_on(row, pick, $urandom_range(0, 5) == 0 ? (1 << $urandom_range(0, 7)) : 0));
        end
      endcase
      if ($urandom_range(0, 3) == 0)
        gap($urandom_range(1, 3));
      if (n % 40 == 39) begin
        settle();
        drain();
        live = live.find(x) with (shadow.rec[ops[x].token[14:0]].state != SUR_ST_FREE && ops[x].commit
                                 && shadow.rec[ops[x].token[14:0]].gen == int'(ops[x].token[31:15]));
        if (live.size() > ORDERS / 2) begin
          close_all();
          live.delete();
        end
      end
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition)
      fail($sformatf("scenario did not reach: %s", what));
  endfunction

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
    string scenario;
    int count;
    int missing;
    bit expected_cell;

    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    if (!$value$plusargs("count=%d", count))
      count = 10;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("veto=%d", veto_percent))
      veto_percent = 0;
    m = new();
    shadow = new();
    foreach (creator[h])
      creator[h] = -1;
    foreach (stage[k])
      stage[k] = -1;
    exec_next = 32'h1234_5677;
    clordid_next = 64'h0100_0000_0000_0000;
    last_order_cycle = -10;
    hold = 1'b0;
    stall_q = 1'b0;
    check_hash();
    drive_idle();
    vdt_commit_p11 = 1'b0;
    ari_price_p9 = '0;
    ari_notional_p9 = '0;
    rst_n = 1'b0;
    repeat (5)
      @(posedge clk);
    rst_n = 1'b1;
    while (wot_init_done !== 1'b1)
      @(posedge clk);

    fork
      begin
        repeat (MAX_CYCLES)
          @(posedge clk);
        $fatal(1, "still running after %0d cycles", MAX_CYCLES);
      end
      begin
        case (scenario)
          "lifecycle": run_lifecycle(count);
          "priority": run_priority(count);
          "duplicates": run_duplicates(count);
          "replace": run_replace(count);
          "fill_replace": run_fill_replace(count);
          "consecutive": run_consecutive(count);
          "recycle": run_recycle(count);
          "event_order": run_event_order(count);
          "cancel_events_order": run_cancel_events_order(count);
          "example": run_example(count);
          "ecc": run_ecc(count);
          "random": run_random(count);
          default: fail($sformatf("unknown scenario %s", scenario));
        endcase
        drain();
      end
    join_any
    disable fork;

    case (scenario)
      "lifecycle": begin
        missing = 0;
        for (int row = 0; row < ROWS; row++)
          for (int column = 0; column < 6; column++) begin
            if (visited[row][column] == 0) begin
              missing++;
              $display("lifecycle cell not reached: row %0d column %0d", row, column);
            end
          end
        require(missing == 0, "every cell of the event table");
      end
      "priority": require(reason_count[SUR_RSN_EV_MISMATCH] > 0 && reason_count[SUR_RSN_EV_LEAVES] > 0
                          && reason_count[SUR_RSN_EV_DUP_EXEC] > 0 && reason_count[SUR_RSN_EV_STATE] > 0
                          && reason_count[SUR_RSN_EV_STALE] > 0 && reason_count[SUR_RSN_EV_UNKNOWN] > 0,
                          "every alarm of the unit");
      "duplicates": require(reason_count[SUR_RSN_EV_DUP_EXEC] > 0, "duplicate execution IDs");
      "replace": require(restores_applied > 0 && restores_skipped > 0 && between_pairs > 0,
                         "restores applied and skipped, orders between two operations");
      "ecc": require(reason_count[SUR_RSN_ECC_DOUBLE] > 0 && xid_reports_seen == xid_reports_expected
                     && xid_reports_seen > 0, $sformatf("double-bit EXECID errors, %0d of %0d reports",
                                                        xid_reports_seen, xid_reports_expected));
      "random", "lifecycle", "replace", "fill_replace": begin
        require(short_keys[1][SUR_OP_EV_FILL] > 0 && short_keys[0][SUR_OP_EV_FILL] > 0,
                "fills of short sales and of other orders");
        require(short_keys[1][SUR_OP_EV_CANCEL_ACK] + short_keys[1][SUR_OP_EV_EXCH_REJECT]
                + short_keys[1][SUR_OP_EV_UNSOL_CANCEL] > 0, "closes of short sales");
        if (scenario != "lifecycle")
          require(short_keys[1][SUR_OP_EV_REPL_CLOSE] > 0 && short_keys[1][SUR_OP_EV_REPL_SET] > 0,
                  "replace acks of short sales");
      end
      "recycle": require(reason_count[SUR_RSN_EV_STALE] > 0 && reason_count[SUR_RSN_EV_UNKNOWN] > 0,
                         "stale and unknown tokens");
      default: ;
    endcase
    require(checks_p9 > 0 && checks_v1 > 0, "checks at P9 in both versions");

    $display("scenario %s: %0d operations, %0d cycles, P9 checks %0d (with the one ahead %0d), restores %0d applied %0d skipped",
             scenario, launched, cycle, checks_p9, checks_v1, restores_applied, restores_skipped);
    $display("alarms: none %0d, unknown %0d, stale %0d, mismatch %0d, leaves %0d, dup %0d, state %0d, overfill %0d",
             reason_count[0], reason_count[SUR_RSN_EV_UNKNOWN], reason_count[SUR_RSN_EV_STALE],
             reason_count[SUR_RSN_EV_MISMATCH], reason_count[SUR_RSN_EV_LEAVES], reason_count[SUR_RSN_EV_DUP_EXEC],
             reason_count[SUR_RSN_EV_STATE], reason_count[SUR_RSN_EV_OVERFILL]);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

// Bound into the filter, so that the testbench needs no instance path inside
// sur_wot to reach its table.
module wotevt_xid_inject;
  always @(tb_sur_wot_evt.xid_inject_now) begin
    u_table.inject(tb_sur_wot_evt.xid_inject_set, tb_sur_wot_evt.xid_inject_bit_a, tb_sur_wot_evt.xid_inject_bit_b);
    tb_sur_wot_evt.xid_inject_done = 1'b1;
  end
endmodule

bind sur_wot_xid wotevt_xid_inject u_inject ();
