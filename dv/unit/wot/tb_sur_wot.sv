// Unit testbench of the working-order table

`ifndef WOT_ORDERS
`define WOT_ORDERS 32
`endif
`ifndef WOT_INDEX_SETS
`define WOT_INDEX_SETS 16
`endif

module tb_sur_wot;

`include "sur_defs.vh"

  localparam ORDERS     = `WOT_ORDERS;
  localparam INDEX_SETS = `WOT_INDEX_SETS;
  localparam SET_W      = $clog2(INDEX_SETS);
  localparam WAYS       = SUR_INDEX_WAYS;
  localparam KEY_W      = 68;
  localparam DEPTH      = 12;
  localparam WATCHDOG   = 400000;
  localparam MAX_ERRORS = 10;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  reg                         clk;
  reg                         rst_n;
  reg                         op_valid_p0;
  reg  [SUR_OP_W-1:0]         op_kind_p0;
  reg  [SUR_SESSION_W-1:0]    op_session_p0;
  reg  [SUR_DESC_KEEP_W-1:0]  op_desc_p0;
  reg  [SUR_SETS_W-1:0]       op_sets_p0;
  reg  [SUR_TID_W-1:0]        ctl_table_p0;
  reg  [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0;
  reg  [SUR_CTL_DATA_W-1:0]   ctl_data_p0;
  reg                         csr_scrub_en;
  wire                        wot_scrub_lap;
  reg  [SUR_NOTIONAL_W-1:0]   ari_notional_p9;
  reg  [SUR_PRICE_W-1:0]      ari_price_p9;
  reg                         vdt_commit_p11;
  wire [SUR_TOKEN_W-1:0]      wot_token_p11;
  wire [SUR_TOKEN_W-1:0]      wot_orig_token_p11;
  wire                        wot_ev_valid_p4;
  wire [15:0]                 wot_ev_account_p4;
  wire [15:0]                 wot_ev_symbol_p4;
  wire                        wot_ev_sell_p4;
  wire                        wot_ev_short_p4;
  wire [63:0]                 wot_ev_amount_p9;
  wire [1:0]                  wot_ev_close_p9;
  wire [63:0]                 wot_ev_leaves_p9;
  wire [127:0]                wot_ev_reserved_p9;
  wire                        wot_fail_p10;
  wire [SUR_REASON_W-1:0]     wot_reason_p10;
  wire [31:0]                 wot_detail_p10;
  wire                        wot_used_p10;
  wire                        wot_dbe_p10;
  wire                        wot_close_p10;
  wire                        wot_unmark_p10;
  wire                        wot_stall;
  wire                        wot_init_done;
  wire                        wot_ctl_done;
  wire [SUR_CTL_DATA_W-1:0]   wot_ctl_rdata;
  wire [3:0]                  wot_ctl_status;
  wire                        wot_ecc_valid;
  wire                        wot_ecc_double;
  wire [SUR_TID_W-1:0]        wot_ecc_table;
  wire [15:0]                 wot_ecc_addr;

  sur_wot #(
    .ORDERS(ORDERS),
    .INDEX_SETS(INDEX_SETS)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_p0(op_valid_p0),
    .op_kind_p0(op_kind_p0),
    .op_session_p0(op_session_p0),
    .op_desc_p0(op_desc_p0),
    .op_sets_p0(op_sets_p0),
    .ctl_table_p0(ctl_table_p0),
    .ctl_addr_p0(ctl_addr_p0),
    .ctl_data_p0(ctl_data_p0),
    .csr_scrub_en(csr_scrub_en),
    .ari_notional_p9(ari_notional_p9),
    .ari_price_p9(ari_price_p9),
    .vdt_commit_p11(vdt_commit_p11),
    .wot_token_p11(wot_token_p11),
    .wot_orig_token_p11(wot_orig_token_p11),
    .wot_ev_valid_p4(wot_ev_valid_p4),
    .wot_ev_account_p4(wot_ev_account_p4),
    .wot_ev_symbol_p4(wot_ev_symbol_p4),
    .wot_ev_sell_p4(wot_ev_sell_p4),
    .wot_ev_short_p4(wot_ev_short_p4),
    .wot_ev_amount_p9(wot_ev_amount_p9),
    .wot_ev_close_p9(wot_ev_close_p9),
    .wot_ev_leaves_p9(wot_ev_leaves_p9),
    .wot_ev_reserved_p9(wot_ev_reserved_p9),
    .wot_fail_p10(wot_fail_p10),
    .wot_reason_p10(wot_reason_p10),
    .wot_detail_p10(wot_detail_p10),
    .wot_used_p10(wot_used_p10),
    .wot_dbe_p10(wot_dbe_p10),
    .wot_close_p10(wot_close_p10),
    .wot_unmark_p10(wot_unmark_p10),
    .wot_stall(wot_stall),
    .wot_scrub_lap(wot_scrub_lap),
    .wot_init_done(wot_init_done),
    .wot_ctl_done(wot_ctl_done),
    .wot_ctl_rdata(wot_ctl_rdata),
    .wot_ctl_status(wot_ctl_status),
    .wot_ecc_valid(wot_ecc_valid),
    .wot_ecc_double(wot_ecc_double),
    .wot_ecc_table(wot_ecc_table),
    .wot_ecc_addr(wot_ecc_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------
  // operations
  // ---------------------------------------------------------------------

  typedef struct {
    bit [SUR_OP_W-1:0] kind;
    bit [3:0]          session;
    bit [63:0]         client_id;
    bit [63:0]         orig_id;
    bit [15:0]         account;
    bit [15:0]         symbol;
    bit [7:0]          side;
    bit [7:0]          order_type;
    bit [31:0]         qty;
    bit [63:0]         price;
    bit [63:0]         bound;
    bit [31:0]         token;
    bit [15:0]         ctl_addr;
    bit [3:0]          ctl_table;
    bit [16:0]         retire_gen;
    bit                other_reject;
    bit                apply;
    // execution report fields, filled from the model at launch when asked
    bit [7:0]          ev_session;
    bit [31:0]         word2;
    bit [31:0]         ev_leaves;
    bit [31:0]         ev_qty;
    bit [31:0]         exec_id;
    bit                gate;
    bit                fill_fields;
    bit                by_key;
    // reason given by hand, checked against the model at launch
    bit                check_want;
    bit [7:0]          want;
    // read data given by hand, checked against the model at launch
    bit                check_data;
    bit [SUR_ORD_W-1:0] want_data;
  } op_t;

  typedef struct {
    bit                 order;
    bit                 commit;
    bit [7:0]           reason;
    bit                 dbe;
    bit                 check_token;
    bit [31:0]          token;
    bit                 check_orig;
    bit [31:0]          orig_token;
    bit                 read;
    bit                 ctl;
    bit [SUR_ORD_W-1:0] read_data;
    bit [3:0]           read_status;
    bit                 is_event;
    bit                 early;
    bit [31:0]          detail;
    bit                 used;
    bit                 close;
    bit                 unmark;
    bit                 keys;
    bit                 keys_unchecked;
    bit [15:0]          account;
    bit [15:0]          symbol;
    bit                 sell;
    bit                 short;
    bit                 check_amount;
    bit [63:0]          amount;
  } expect_t;

  op_t     ops[$];
  expect_t expects[$];
  int      stage_op[DEPTH];
  int      errors;
  int      cycle;
  int      launched;
  int      last_order_cycle;
  int      accepted;
  int      rejected;
  int      reason_seen[256];
  int      event_reason_seen[256];
  int      events_applied;
  int      short_keys_seen;

  // random mix state
  bit [63:0] pool[$];
  int        random_left;
  int        order_gap;

  // operations known to meet an injected fault, by their place in ops
  bit ecc_double_at[int];
  bit ecc_single_at[int];
  bit ecc_read_double_at[int];

  // ---------------------------------------------------------------------
  // reference model, from the specification
  // ---------------------------------------------------------------------

  typedef struct {
    bit        valid;
    bit [67:0] key;
    bit [14:0] handle;
  } entry_t;

  typedef struct {
    bit [2:0]  state;
    bit [16:0] gen;
    bit [3:0]  session;
    bit        sell;
    bit        short;
    bit        market;
    bit        replacement;
    bit [15:0] account;
    bit [15:0] symbol;
    bit [14:0] link;
    bit        sub;
    bit [1:0]  way;
    bit [31:0] qty;
    bit [31:0] leaves;
    bit [63:0] price;
    bit [63:0] reserved;
    bit [63:0] client_id;
    bit [31:0] exec_id;
  } record_t;

  entry_t    index_table[2][INDEX_SETS][WAYS];
  record_t   records[ORDERS];
  // index ways that hold a double-bit error, and handles retired for good
  bit        bad_way[2][INDEX_SETS][WAYS];
  bit        retired[ORDERS];
  int        retired_at[int];
  int        retire_cycle[int];
  // ECC reports by double flag, table and address
  int        reports_at[bit [20:0]];
  bit        stall_seen;
  int        fresh_next;
  bit [31:0] recycle[$];

  // execution-ID filter: sets of four ways, replaced round robin
  localparam XID_SETS = SUR_EXECID_SETS;
  localparam XID_W    = $clog2(XID_SETS);
  bit        xid_valid[XID_SETS][4];
  bit [31:0] xid_id[XID_SETS][4];
  bit [1:0]  xid_next[XID_SETS];

  // launch cycle of the last take of each handle, for early reports
  int        take_cycle[ORDERS];
  bit        reject_applied;

  `include "sur_hash_ref.svh"

  function automatic int bucket(bit [67:0] key, int sub);
    return hash_ref(key, 68, SET_W, sub);
  endfunction

  task automatic check_hash();
    if (!index_example_ok(13) || !index_example_ok(SET_W))
      $fatal(1, "the hash of the specification's example key is off at %0d sets", INDEX_SETS);
  endtask

  function automatic bit lookup(bit [67:0] key, output bit [14:0] handle);
    for (int sub = 0; sub < 2; sub++) begin
      int set = bucket(key, sub);
      for (int way = 0; way < WAYS; way++) begin
        if (index_table[sub][set][way].valid && index_table[sub][set][way].key == key) begin
          handle = index_table[sub][set][way].handle;
          return 1;
        end
      end
    end
    handle = 0;
    return 0;
  endfunction

  function automatic int taken(bit [67:0] key, int sub);
    int set = bucket(key, sub);
    int count = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (index_table[sub][set][way].valid)
        count++;
    end
    return count;
  endfunction

  function automatic void remove_key(bit [67:0] key);
    for (int sub = 0; sub < 2; sub++) begin
      int set = bucket(key, sub);
      for (int way = 0; way < WAYS; way++) begin
        if (index_table[sub][set][way].valid && index_table[sub][set][way].key == key)
          index_table[sub][set][way] = '{default: 0};
      end
    end
  endfunction

  // ORDER retire: the key's entry goes only if it names the handle, and the
  // handle never returns to the free list
  function automatic void retire(bit [14:0] h, bit [67:0] key, bit [16:0] gen);
    bit [14:0] found_handle;
    if (lookup(key, found_handle) && found_handle == h)
      remove_key(key);
    records[h] = '{default: 0};
    records[h].state = SUR_ST_FREE;
    records[h].gen = gen + 17'd1;
    retired[h] = 1;
    retired_at[h] = launched;
    retire_cycle[h] = cycle;
  endfunction

  function automatic bit handles_free();
    return (fresh_next < ORDERS) || (recycle.size() > 0);
  endfunction

  function automatic bit [31:0] allocate();
    bit [31:0] token;
    if (fresh_next < ORDERS) begin
      token = fresh_next;
      fresh_next++;
    end else begin
      token = recycle.pop_front();
    end
    return token;
  endfunction

  // fewer taken ways first, ties to sub-table 0, lowest free way
  function automatic void insert(bit [67:0] key, bit [14:0] handle, output bit sub_out,
                                 output bit [1:0] way_out);
    int sub = (taken(key, 1) < taken(key, 0)) ? 1 : 0;
    int set = bucket(key, sub);
    for (int way = 0; way < WAYS; way++) begin
      if (!index_table[sub][set][way].valid) begin
        index_table[sub][set][way].valid = 1;
        index_table[sub][set][way].key = key;
        index_table[sub][set][way].handle = handle;
        sub_out = sub;
        way_out = way;
        return;
      end
    end
    $error("model: insert into a full bucket");
  endfunction

  // an ORDER read, which gives only the state and generation of a FREE record
  function automatic bit [SUR_ORD_W-1:0] software_view(record_t r);
    bit [SUR_ORD_W-1:0] data = '0;
    data[SUR_ORD_STATE +: 3]       = r.state;
    data[SUR_ORD_GEN +: 17]        = r.gen;
    if (r.state == SUR_ST_FREE)
      return data;
    data[SUR_ORD_SESSION +: 4]     = r.session;
    data[SUR_ORD_SIDE]             = r.sell;
    data[SUR_ORD_SHORT]            = r.short;
    data[SUR_ORD_IS_MARKET]        = r.market;
    data[SUR_ORD_REPLACEMENT]      = r.replacement;
    data[SUR_ORD_ACCOUNT +: 16]    = r.account;
    data[SUR_ORD_SYMBOL +: 16]     = r.symbol;
    data[SUR_ORD_LINK +: 15]       = r.link;
    data[SUR_ORD_INDEX_WAY +: 2]   = r.way;
    data[SUR_ORD_INDEX_WAY + 2]    = r.sub;
    data[SUR_ORD_QTY +: 32]        = r.qty;
    data[SUR_ORD_LEAVES +: 32]     = r.leaves;
    data[SUR_ORD_PRICE +: 64]      = r.price;
    data[SUR_ORD_RESERVED +: 64]   = r.reserved;
    data[SUR_ORD_CLORDID +: 64]    = r.client_id;
    data[SUR_ORD_EXEC_ID +: 32]    = r.exec_id;
    return data;
  endfunction

  function automatic bit is_close(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_EV_CANCEL_ACK || kind == SUR_OP_EV_EXCH_REJECT
        || kind == SUR_OP_EV_UNSOL_CANCEL || kind == SUR_OP_EV_REPL_CLOSE;
  endfunction

  function automatic bit is_order(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_CANCEL || kind == SUR_OP_REPLACE;
  endfunction

  // The testbench stands in for the price unit: an order is priced at its
  // limit, or at the market bound for a market order, and its notional is
  // the quantity times that price.
  function automatic bit [63:0] order_price(op_t op);
    return (op.order_type == SUR_ORD_MARKET) ? op.bound : op.price;
  endfunction

  function automatic bit [63:0] order_notional(op_t op);
    return op.qty * order_price(op);
  endfunction

  // set while the model runs an order that meets an injected double-bit error
  bit force_ecc;

  // Runs one operation in launch order and returns what the unit must show.
  function automatic expect_t model(op_t op);
    expect_t   e = '{default: 0};
    bit [67:0] key_a;
    bit [67:0] key_b;
    bit [14:0] target;
    bit        found;
    bit        sell = (op.side == SUR_SIDE_SELL) || (op.side == SUR_SIDE_SHORT);
    bit        short = (op.side == SUR_SIDE_SHORT);
    bit        market = (op.order_type == SUR_ORD_MARKET);
    key_b = {op.session, op.client_id};
    key_a = (op.kind == SUR_OP_NEW) ? key_b : {op.session, op.orig_id};
    e.order = is_order(op.kind);

    case (op.kind)
      SUR_OP_NEW: begin
        found = lookup(key_a, target);
        if (force_ecc)                     e.reason = SUR_RSN_ECC;
        else if (found)                    e.reason = SUR_RSN_DUPLICATE_ID;
        else if (taken(key_a, 0) == WAYS && taken(key_a, 1) == WAYS)
                                           e.reason = SUR_RSN_INDEX_FULL;
        else if (!handles_free())          e.reason = SUR_RSN_ORDERS_FULL;
        e.dbe = force_ecc;
        e.commit = (e.reason == 0) && !op.other_reject;
        if (e.commit) begin
          bit [31:0] token = allocate();
          bit [14:0] h = token[14:0];
          bit        sub;
          bit [1:0]  way;
          insert(key_a, h, sub, way);
          records[h] = '{state: SUR_ST_SENT, gen: token[31:15], session: op.session, sell: sell,
                         short: short, market: market, replacement: 0, account: op.account, symbol: op.symbol,
                         link: 0, sub: sub, way: way, qty: op.qty, leaves: op.qty,
                         price: order_price(op), reserved: order_notional(op),
                         client_id: op.client_id, exec_id: 0};
          take_cycle[h] = cycle;
          e.check_token = 1;
          e.token = token;
        end
      end

      SUR_OP_CANCEL, SUR_OP_REPLACE: begin
        bit replace = (op.kind == SUR_OP_REPLACE);
        record_t r;
        found = lookup(key_a, target);
        r = records[target];
        if (force_ecc)
          e.reason = SUR_RSN_ECC;
        else if (!found || r.state == SUR_ST_FREE)
          e.reason = SUR_RSN_UNKNOWN_ORDER;
        else if (r.account != op.account || r.symbol != op.symbol || r.sell != sell || r.short != short
                 || (replace && r.market != market))
          e.reason = SUR_RSN_ORDER_MISMATCH;
        else if (r.state == SUR_ST_CANCEL_SENT || r.state == SUR_ST_REPLACE_SENT || r.replacement)
          e.reason = SUR_RSN_ORDER_CLOSING;
        else if (replace) begin
          bit [14:0] other;
          if (lookup(key_b, other))
            e.reason = SUR_RSN_DUPLICATE_ID;
          else if (taken(key_b, 0) == WAYS && taken(key_b, 1) == WAYS)
            e.reason = SUR_RSN_INDEX_FULL;
          else if (!handles_free())
            e.reason = SUR_RSN_ORDERS_FULL;
        end
        e.dbe = force_ecc;
        e.commit = (e.reason == 0) && !op.other_reject;
        if (e.commit && !replace) begin
          records[target].state = SUR_ST_CANCEL_SENT;
          e.check_token = 1;
          e.token = {records[target].gen, target};
        end
        if (e.commit && replace) begin
          bit [31:0] token = allocate();
          bit [14:0] h = token[14:0];
          bit        sub;
          bit [1:0]  way;
          insert(key_b, h, sub, way);
          records[h] = '{state: SUR_ST_SENT, gen: token[31:15], session: op.session, sell: sell,
                         short: short, market: market, replacement: 1, account: op.account, symbol: op.symbol,
                         link: target, sub: sub, way: way, qty: op.qty, leaves: op.qty,
                         price: order_price(op), reserved: order_notional(op),
                         client_id: op.client_id, exec_id: 0};
          take_cycle[h] = cycle;
          records[target].state = SUR_ST_REPLACE_SENT;
          records[target].link = h;
          e.check_token = 1;
          e.token = token;
          e.check_orig = 1;
          e.orig_token = {records[target].gen, target};
        end
      end

      SUR_OP_CTL_ORDER_READ: begin
        e.read = 1;
        e.commit = 1;
        if (op.ctl_addr >= ORDERS) begin
          e.read_status = 4'b1000;
        end else begin
          e.read_data = software_view(records[op.ctl_addr]);
        end
      end

      SUR_OP_CTL_ORDER_RETIRE: begin
        e.ctl = 1;
        e.commit = 1;
        if (op.ctl_addr >= ORDERS)
          e.read_status = 4'b1000;
        else
          retire(op.ctl_addr[14:0], {op.session, op.client_id}, op.retire_gen);
      end

      SUR_OP_CTL_CLEAR: begin
        e.commit = 1;
        e.ctl = (op.ctl_table == SUR_TID_INDEX) || (op.ctl_table == SUR_TID_EXECID);
        if (op.ctl_table == SUR_TID_EXECID) begin
          for (int w = 0; w < 4; w++)
            xid_valid[op.ctl_addr % XID_SETS][w] = 0;
          xid_next[op.ctl_addr % XID_SETS] = 0;
        end
        if (op.ctl_table == SUR_TID_INDEX) begin
          int sub = op.ctl_addr[15];
          int set = op.ctl_addr[12:0];
          if (set >= INDEX_SETS) begin
            e.read_status = 4'b1000;
          end else begin
            // a bad way stays taken by a key that no lookup reads in this
            // bucket, until the close of the order whose record names it
            for (int way = 0; way < WAYS; way++) begin
              if (bad_way[sub][set][way]) begin
                index_table[sub][set][way] = '{valid: 1, key: 68'((set + 1) % INDEX_SETS), handle: 0};
                bad_way[sub][set][way] = 0;
                e.read_status[0] = 1;
                e.dbe = 1;
              end
            end
          end
        end
      end

      SUR_OP_BAD: begin
        e.commit = 0;
      end

      default: begin
        if (is_report(op.kind) || op.kind == SUR_OP_EV_REPL_RESTORE)
          e = model_event(op);
        else
          e.commit = op.apply;
      end
    endcase
    return e;
  endfunction

  function automatic bit is_report(bit [SUR_OP_W-1:0] kind);
    return kind >= SUR_OP_EV_ACK && kind <= SUR_OP_EV_UNSOL_CANCEL;
  endfunction

  function automatic int xid_set(bit [31:0] id);
    bit [XID_W*3-1:0] padded = '0;
    int               set = 0;
    padded[31:0] = id;
    for (int c = 0; c * XID_W < 32; c++)
      set ^= padded[c*XID_W +: XID_W];
    return set;
  endfunction

  function automatic bit xid_holds(bit [31:0] id);
    int set = xid_set(id);
    for (int w = 0; w < 4; w++) begin
      if (xid_valid[set][w] && xid_id[set][w] == id)
        return 1;
    end
    return 0;
  endfunction

  function automatic void xid_insert(bit [31:0] id);
    int set = xid_set(id);
    xid_valid[set][xid_next[set]] = 1;
    xid_id[set][xid_next[set]] = id;
    xid_next[set]++;
  endfunction

  function automatic void close_order(bit [14:0] h);
    record_t   r = records[h];
    bit [67:0] key = {r.session, r.client_id};
    int        set = bucket(key, r.sub);
    index_table[r.sub][set][r.way] = '{default: 0};
    records[h].state = SUR_ST_FREE;
    records[h].gen = r.gen + 1;
    recycle.push_back({r.gen + 17'd1, h});
  endfunction

  // An execution report against its record, from the event checks, the
  // expected leaves and the lifecycle tables of the specification.
  function automatic expect_t model_event(op_t op);
    expect_t   e = '{default: 0};
    bit [14:0] h = op.token[14:0];
    bit [16:0] g = op.token[31:15];
    record_t   r;
    bit        restore = (op.kind == SUR_OP_EV_REPL_RESTORE);
    bit        filter = !restore && op.kind != SUR_OP_EV_REPL_SET;
    bit        sent_r;
    bit        over;
    bit        closes;
    bit        id_bad;
    bit        leaves_bad;
    bit        state_bad;
    e.is_event = 1;
    if (h < ORDERS)
      r = records[h];
    else
      r = '{default: 0};
    sent_r = (r.state == SUR_ST_SENT) && r.replacement;
    e.keys = is_report(op.kind) && h < ORDERS;
    // A report launched before a retire of its handle commits reads the old
    // record, and its keys, which nothing uses once the report fails, are not
    // those of the free record.
    e.keys_unchecked = h < ORDERS && retire_cycle.exists(int'(h)) && cycle - retire_cycle[int'(h)] <= 11;
    e.account = r.account;
    e.symbol = r.symbol;
    e.sell = r.sell;
    e.short = r.short;
    // a take launched one to seven cycles ahead commits from P4 on
    e.early = h < ORDERS && r.state != SUR_ST_FREE && cycle - take_cycle[h] >= 1
              && cycle - take_cycle[h] <= 7;

    // a double-bit error in the record stops the report before any check
    if (force_ecc) begin
      e.keys_unchecked = 1;
      if (!restore)
        e.reason = SUR_RSN_ECC_DOUBLE;
      e.commit = restore && op.apply;
      if (op.kind == SUR_OP_EV_REPL_REJECT)
        reject_applied = 0;
      return e;
    end

    if (restore) begin
      e.commit = op.apply;
      if (e.commit && reject_applied && h < ORDERS && r.gen == g && r.state == SUR_ST_REPLACE_SENT
          && r.link == op.word2[14:0])
        records[h].state = SUR_ST_WORKING;
      return e;
    end

    over = op.kind == SUR_OP_EV_FILL && op.ev_qty > r.leaves;
    case (op.kind)
      SUR_OP_EV_REPL_CLOSE: id_bad = op.word2[14:0] != r.link;
      SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_REJECT: id_bad = op.ev_qty != r.client_id[31:0];
      default: id_bad = op.word2 != r.client_id[31:0];
    endcase
    case (op.kind)
      SUR_OP_EV_ACK, SUR_OP_EV_CANCEL_REJ: leaves_bad = op.ev_leaves != r.leaves;
      SUR_OP_EV_FILL: leaves_bad = !over && op.ev_leaves != r.leaves - op.ev_qty;
      SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_UNSOL_CANCEL, SUR_OP_EV_EXCH_REJECT: leaves_bad = op.ev_leaves != 0;
      SUR_OP_EV_REPL_SET: leaves_bad = op.ev_leaves > r.leaves;
      default: leaves_bad = 0;
    endcase
    case (op.kind)
      SUR_OP_EV_ACK: state_bad = sent_r || r.state == SUR_ST_WORKING;
      SUR_OP_EV_FILL, SUR_OP_EV_CANCEL_ACK, SUR_OP_EV_UNSOL_CANCEL, SUR_OP_EV_EXCH_REJECT: state_bad = sent_r;
      SUR_OP_EV_REPL_CLOSE: state_bad = r.state != SUR_ST_REPLACE_SENT;
      SUR_OP_EV_REPL_SET, SUR_OP_EV_REPL_REJECT: state_bad = !sent_r;
      default: state_bad = 0;
    endcase

    if (h >= ORDERS || r.state == SUR_ST_FREE || (e.early && r.gen == g))
      e.reason = SUR_RSN_EV_UNKNOWN;
    else if (r.gen != g) begin
      e.reason = SUR_RSN_EV_STALE;
      e.detail = {r.gen, h};
    end else if (op.ev_session != {4'd0, r.session} || id_bad) begin
      e.reason = SUR_RSN_EV_MISMATCH;
      e.detail = r.client_id[31:0];
    end else if (leaves_bad) begin
      e.reason = SUR_RSN_EV_LEAVES;
      e.detail = r.leaves;
    end else if (op.exec_id == r.exec_id || (filter && xid_holds(op.exec_id))) begin
      e.reason = SUR_RSN_EV_DUP_EXEC;
      e.detail = op.exec_id;
    end else if (state_bad) begin
      e.reason = SUR_RSN_EV_STATE;
      e.detail = {28'd0, r.replacement, r.state};
    end else if (over) begin
      e.reason = SUR_RSN_EV_OVERFILL;
      e.detail = r.leaves;
    end
    e.used = h < ORDERS && r.state != SUR_ST_FREE && r.gen == g && !e.early;
    if (e.used && (op.kind == SUR_OP_EV_FILL || op.kind == SUR_OP_EV_REPL_SET)) begin
      e.check_amount = 1;
      e.amount = r.price * ((op.kind == SUR_OP_EV_FILL) ? op.ev_qty : op.ev_leaves);
    end
    closes = (op.kind == SUR_OP_EV_FILL && op.ev_qty >= r.leaves) || op.kind == SUR_OP_EV_CANCEL_ACK
             || op.kind == SUR_OP_EV_UNSOL_CANCEL || op.kind == SUR_OP_EV_EXCH_REJECT
             || op.kind == SUR_OP_EV_REPL_CLOSE || op.kind == SUR_OP_EV_REPL_REJECT
             || (op.kind == SUR_OP_EV_REPL_SET && op.ev_leaves == 0);
    if (e.reason != 0 && e.reason != SUR_RSN_EV_OVERFILL) begin
      e.commit = 0;
    end else begin
      e.close = closes;
      e.unmark = op.kind == SUR_OP_EV_CANCEL_REJ && op.gate;
      e.commit = op.apply;
    end
    if (op.kind == SUR_OP_EV_REPL_REJECT)
      reject_applied = e.commit;
    if (!e.commit)
      return e;

    if (filter)
      xid_insert(op.exec_id);
    if (!(op.kind == SUR_OP_EV_CANCEL_REJ && op.gate))
      records[h].exec_id = op.exec_id;
    if (closes) begin
      if (op.kind == SUR_OP_EV_FILL || op.kind == SUR_OP_EV_REPL_SET) begin
        records[h].leaves = 0;
        records[h].reserved = 0;
      end
      close_order(h);
    end else begin
      case (op.kind)
        SUR_OP_EV_ACK:
          if (r.state == SUR_ST_SENT) records[h].state = SUR_ST_WORKING;
        SUR_OP_EV_FILL: begin
          records[h].leaves = r.leaves - op.ev_qty;
          records[h].reserved = r.reserved - r.price * op.ev_qty;
          if (r.state == SUR_ST_SENT) records[h].state = SUR_ST_WORKING;
        end
        SUR_OP_EV_CANCEL_REJ:
          if (!op.gate && r.state == SUR_ST_CANCEL_SENT) records[h].state = SUR_ST_WORKING;
        SUR_OP_EV_REPL_SET: begin
          records[h].leaves = op.ev_leaves;
          records[h].reserved = r.price * op.ev_leaves;
          records[h].replacement = 0;
          records[h].state = SUR_ST_WORKING;
        end
        default: ;
      endcase
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------
  // launch bus and commit stub
  // ---------------------------------------------------------------------

  function automatic op_t blank();
    op_t op = '{default: 0};
    op.kind = SUR_OP_NONE;
    op.side = SUR_SIDE_BUY;
    op.order_type = SUR_ORD_LIMIT;
    op.qty = 100;
    op.price = 1000000;
    op.bound = 1100000;
    return op;
  endfunction

  task automatic error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS)
      $fatal(1, "too many errors");
  endtask

  task automatic drive(op_t op);
    bit [SUR_DESC_KEEP_W-1:0] desc = '0;
    if (is_order(op.kind)) begin
      desc[SUR_D_MSG +: 8]      = (op.kind == SUR_OP_NEW) ? SUR_MSG_NEW
                                : (op.kind == SUR_OP_CANCEL) ? SUR_MSG_CANCEL : SUR_MSG_REPLACE;
      desc[SUR_D_SIDE +: 8]     = op.side;
      desc[SUR_D_ORD_TYPE +: 8] = op.order_type;
      desc[SUR_D_ACCOUNT +: 16] = op.account;
      desc[SUR_D_SYMBOL +: 16]  = op.symbol;
      desc[SUR_D_QTY +: 32]     = op.qty;
      desc[SUR_D_PRICE +: 64]   = op.price;
      desc[SUR_D_CLORDID +: 64] = op.client_id;
      desc[SUR_D_ORIG_ID +: 64] = op.orig_id;
    end else begin
      desc[SUR_E_TOKEN +: 32]    = op.token;
      desc[SUR_E_SESSION +: 8]   = op.ev_session;
      desc[SUR_E_SYMBOL]         = op.gate;
      desc[SUR_E_TOKEN2 +: 32]   = op.word2;
      desc[SUR_E_LEAVES +: 32]   = op.ev_leaves;
      desc[SUR_E_FILL_QTY +: 32] = op.ev_qty;
      desc[SUR_E_EXEC_ID +: 32]  = op.exec_id;
    end
    op_valid_p0   <= (op.kind != SUR_OP_NONE);
    op_kind_p0    <= op.kind;
    op_session_p0 <= op.session;
    op_desc_p0    <= desc;
    op_sets_p0    <= is_order(op.kind) ? order_sets_ref(op.session, op.client_id, op.orig_id) : '0;
    // a table command's fields stay on the bus until the next command
    if (op.kind >= SUR_OP_CTL_FIRST && op.kind <= SUR_OP_CTL_LAST) begin
      bit [SUR_CTL_DATA_W-1:0] data = '0;
      data[SUR_ORD_SESSION +: 4] = op.session;
      data[SUR_ORD_CLORDID +: 64] = op.client_id;
      data[SUR_ORD_GEN +: 17] = op.retire_gen;
      ctl_addr_p0  <= op.ctl_addr;
      ctl_table_p0 <= op.ctl_table;
      ctl_data_p0  <= data;
    end
  endtask

  int pending_ecc_id;

  // The one record read port: events wait while a read launched four
  // cycles earlier is at P4, as the launch rule of the gate has it.
  bit [7:0] reader_hist;
  bit       event_blocked;

  // launch rules of table writes
  bit [SUR_OP_W-1:0] last_kind;
  int                last_write_cycle = -100;

  // one operation per cycle from the queue, none when it is empty
  always @(posedge clk) begin
    if (rst_n && wot_init_done) begin
      cycle++;
      if (cycle > WATCHDOG)
        $fatal(1, "watchdog: %0d cycles", cycle);

      // commit of the operation leaving P10
      if (stage_op[10] >= 0) begin
        op_t o;
        o = ops[stage_op[10]];
        if (is_order(o.kind))
          vdt_commit_p11 <= !wot_fail_p10 && !o.other_reject;
        else
          vdt_commit_p11 <= expects[stage_op[10]].commit;
      end else begin
        vdt_commit_p11 <= 1'b0;
      end

      for (int k = DEPTH - 1; k > 0; k--)
        stage_op[k] = stage_op[k-1];

      // price and notional at P9, noise beside new orders and replaces
      if (stage_op[9] >= 0 && (ops[stage_op[9]].kind == SUR_OP_NEW
                               || ops[stage_op[9]].kind == SUR_OP_REPLACE)) begin
        ari_price_p9    <= order_price(ops[stage_op[9]]);
        ari_notional_p9 <= order_notional(ops[stage_op[9]]);
      end else begin
        ari_price_p9    <= {$urandom, $urandom};
        ari_notional_p9 <= {$urandom, $urandom};
      end

      if (launched == ops.size() && random_left > 0) begin
        ops.push_back(random_op());
        random_left--;
      end
      event_blocked = reader_hist[3];
      if (launched < ops.size() && !wot_stall && !(event_blocked && reads_at_launch(ops[launched].kind))) begin
        op_t o;
        o = ops[launched];
        reader_hist = {reader_hist[6:0], reads_at_p4(o.kind)};
        if (writes_table(o.kind) && last_kind == SUR_OP_REPLACE)
          error("stimulus: a table write right behind a replace");
        if (o.kind >= SUR_OP_CTL_FIRST && o.kind <= SUR_OP_CTL_LAST && cycle - last_write_cycle < 12)
          error("stimulus: a table command while a table write is in flight");
        if (writes_table(o.kind))
          last_write_cycle = cycle;
        last_kind = o.kind;
        if (is_order(o.kind)) begin
          if (cycle - last_order_cycle < 2)
            error("stimulus: orders closer than two cycles");
          last_order_cycle = cycle;
        end
        if (o.fill_fields) begin
          fill_fields(o);
          ops[launched] = o;
        end
        force_ecc = ecc_double_at.exists(launched);
        expects.push_back(model(o));
        if (o.check_want && expects[launched].reason != o.want)
          error($sformatf("op %0d: the model gives reason %02h, the scenario %02h", launched,
                          expects[launched].reason, o.want));
        if (o.check_data && expects[launched].read_data !== o.want_data)
          error($sformatf("op %0d: the model reads\n  %h\n  the scenario\n  %h", launched,
                          expects[launched].read_data, o.want_data));
        if (ecc_single_at.exists(launched))
          expects[launched].read_status[1] = 1'b1;
        if (ecc_read_double_at.exists(launched)) begin
          expects[launched].read_status[0] = 1'b1;
          expects[launched].dbe = 1'b1;
        end
        force_ecc = 0;
        stage_op[0] = (o.kind == SUR_OP_NONE) ? -1 : launched;
        drive(o);
        launched++;
      end else begin
        reader_hist = {reader_hist[6:0], 1'b0};
        last_kind = SUR_OP_NONE;
        stage_op[0] = -1;
        drive(blank());
      end
    end
  end

  function automatic bit writes_table(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_CTL_ORDER_RETIRE || kind == SUR_OP_CTL_CLEAR;
  endfunction

  function automatic bit reads_at_p4(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_CANCEL || kind == SUR_OP_REPLACE || kind == SUR_OP_CTL_ORDER_READ;
  endfunction

  function automatic bit reads_at_launch(bit [SUR_OP_W-1:0] kind);
    return is_report(kind) || kind == SUR_OP_EV_REPL_RESTORE;
  endfunction

  // results, sampled in the middle of the cycle
  always @(negedge clk) begin
    if (rst_n && wot_init_done) begin
      if (stage_op[10] >= 0) begin
        expect_t e;
        e = expects[stage_op[10]];
        if (wot_reason_p10 !== e.reason)
          error($sformatf("op %0d (%0d): reason %02h, expected %02h", stage_op[10],
                          ops[stage_op[10]].kind, wot_reason_p10, e.reason));
        if (wot_fail_p10 !== (e.reason != 0 && e.reason != SUR_RSN_EV_OVERFILL))
          error($sformatf("op %0d: fail flag wrong", stage_op[10]));
        if (e.is_event) begin
          if (e.reason != 0 && wot_detail_p10 !== e.detail)
            error($sformatf("op %0d: detail %08h, expected %08h", stage_op[10], wot_detail_p10, e.detail));
          if (wot_used_p10 !== e.used)
            error($sformatf("op %0d: used %0d, expected %0d", stage_op[10], wot_used_p10, e.used));
          if (wot_close_p10 !== e.close)
            error($sformatf("op %0d: close %0d, expected %0d", stage_op[10], wot_close_p10, e.close));
          if (wot_unmark_p10 !== e.unmark)
            error($sformatf("op %0d: unmark %0d, expected %0d", stage_op[10], wot_unmark_p10, e.unmark));
        end else if (wot_used_p10 !== 0 || wot_close_p10 !== 0 || wot_unmark_p10 !== 0) begin
          error($sformatf("op %0d: event flags on an order", stage_op[10]));
        end
        if (wot_dbe_p10 !== e.dbe)
          error($sformatf("op %0d: dbe %0d, expected %0d", stage_op[10], wot_dbe_p10, e.dbe));
        if (e.is_event) begin
          event_reason_seen[e.reason]++;
          if (e.commit)
            events_applied++;
        end
        if (e.order) begin
          reason_seen[e.reason]++;
          if (e.reason == 0 && !ops[stage_op[10]].other_reject)
            accepted++;
          else
            rejected++;
        end
      end else if (wot_reason_p10 !== 0 || wot_fail_p10 !== 0) begin
        error("reason without an operation");
      end

      if (stage_op[4] >= 0) begin
        expect_t e;
        e = expects[stage_op[4]];
        if (wot_ev_valid_p4 !== e.keys)
          error($sformatf("op %0d: event keys valid %0d, expected %0d", stage_op[4], wot_ev_valid_p4, e.keys));
        if (e.keys && !e.early && !e.keys_unchecked
            && {wot_ev_account_p4, wot_ev_symbol_p4, wot_ev_sell_p4, wot_ev_short_p4}
               !== {e.account, e.symbol, e.sell, e.short})
          error($sformatf("op %0d: event keys %0d %0d %0d %0d, expected %0d %0d %0d %0d", stage_op[4],
                          wot_ev_account_p4, wot_ev_symbol_p4, wot_ev_sell_p4, wot_ev_short_p4, e.account,
                          e.symbol, e.sell, e.short));
        if (e.keys && !e.early && !e.keys_unchecked && e.short)
          short_keys_seen++;
      end else if (wot_ev_valid_p4 !== 0) begin
        error("event keys without an operation");
      end

      if (stage_op[9] >= 0 && expects[stage_op[9]].check_amount
          && wot_ev_amount_p9 !== expects[stage_op[9]].amount)
        error($sformatf("op %0d: amount %0d, expected %0d", stage_op[9], wot_ev_amount_p9,
                        expects[stage_op[9]].amount));

      if (stage_op[11] >= 0) begin
        expect_t e;
        e = expects[stage_op[11]];
        if (e.commit !== vdt_commit_p11)
          error($sformatf("op %0d: commit %0d, model %0d", stage_op[11], vdt_commit_p11, e.commit));
        if (e.check_token && wot_token_p11 !== e.token)
          error($sformatf("op %0d: token %08h, expected %08h", stage_op[11], wot_token_p11, e.token));
        if (e.check_orig && wot_orig_token_p11 !== e.orig_token)
          error($sformatf("op %0d: orig token %08h, expected %08h", stage_op[11], wot_orig_token_p11,
                          e.orig_token));
        if (wot_ctl_done !== (e.read | e.ctl))
          error($sformatf("op %0d: ctl_done %0d, expected %0d", stage_op[11], wot_ctl_done, e.read | e.ctl));
        if (e.ctl && wot_ctl_status !== e.read_status)
          error($sformatf("op %0d: command status %b, expected %b", stage_op[11], wot_ctl_status,
                          e.read_status));
        if ((ops[stage_op[11]].kind == SUR_OP_NEW || ops[stage_op[11]].kind == SUR_OP_REPLACE)
            && vdt_commit_p11 && retired_at.exists(int'(wot_token_p11[14:0]))
            && stage_op[11] > retired_at[int'(wot_token_p11[14:0])])
          error($sformatf("op %0d: retired handle %0d allocated again", stage_op[11], wot_token_p11[14:0]));
        if (e.read) begin
          // a double-bit error leaves the word uncorrected
          if (!e.read_status[0] && wot_ctl_rdata !== {128'd0, e.read_data})
            error($sformatf("op %0d: order read\n  got %h\n  exp %h", stage_op[11],
                            wot_ctl_rdata[SUR_ORD_W-1:0], e.read_data));
          if (wot_ctl_status !== e.read_status)
            error($sformatf("op %0d: read status %b, expected %b", stage_op[11], wot_ctl_status,
                            e.read_status));
        end
      end else if (wot_ctl_done !== 0) begin
        error("ctl_done without an operation");
      end
    end
  end

  // ---------------------------------------------------------------------
  // stimulus helpers
  // ---------------------------------------------------------------------

  bit [63:0] next_id;

  function automatic bit [63:0] fresh_id();
    next_id = next_id + 64'h0000_0001_0000_0001 + {$urandom, $urandom} % 977;
    return next_id;
  endfunction

  function automatic op_t make_new(bit [3:0] session, bit [63:0] client_id);
    op_t op = blank();
    op.kind = SUR_OP_NEW;
    op.session = session;
    op.client_id = client_id;
    op.account = 16'd7;
    op.symbol = 16'd11;
    return op;
  endfunction

  function automatic op_t make_cancel(bit [3:0] session, bit [63:0] orig_id);
    op_t op = make_new(session, fresh_id());
    op.kind = SUR_OP_CANCEL;
    op.orig_id = orig_id;
    return op;
  endfunction

  function automatic op_t make_replace(bit [3:0] session, bit [63:0] orig_id, bit [63:0] new_id);
    op_t op = make_new(session, new_id);
    op.kind = SUR_OP_REPLACE;
    op.orig_id = orig_id;
    op.qty = 200;
    op.price = 2000000;
    return op;
  endfunction

  function automatic op_t make_close(bit [31:0] token);
    op_t op = blank();
    op.kind = SUR_OP_EV_CANCEL_ACK;
    op.token = token;
    op.apply = 1;
    op.fill_fields = 1;
    return op;
  endfunction

  bit [31:0] next_exec;

  // The fields of a report that fits its record, taken from the model at
  // launch. Stimulus may spoil them afterwards.
  function automatic void fill_fields(ref op_t op);
    bit [14:0] h;
    record_t   r;
    if (op.by_key && lookup({op.session, op.client_id}, h))
      op.token = {records[h].gen, h};
    h = op.token[14:0];
    if (h < ORDERS)
      r = records[h];
    else
      r = '{default: 0};
    next_exec++;
    op.exec_id = next_exec;
    op.ev_session = {4'd0, r.session};
    op.word2 = r.client_id[31:0];
    case (op.kind)
      SUR_OP_EV_ACK, SUR_OP_EV_CANCEL_REJ: op.ev_leaves = r.leaves;
      SUR_OP_EV_FILL: begin
        op.ev_qty = (r.leaves <= 1 || $urandom % 4 == 0) ? r.leaves + $urandom % 2 : 1 + $urandom % (r.leaves - 1);
        if (op.ev_qty == 0) op.ev_qty = 1;
        op.ev_leaves = r.leaves - op.ev_qty;
      end
      SUR_OP_EV_REPL_CLOSE: op.word2 = {records[r.link].gen, r.link};
      SUR_OP_EV_REPL_SET: begin
        op.word2 = {records[r.link].gen, r.link};
        op.ev_qty = r.client_id[31:0];
        op.ev_leaves = ($urandom % 8 == 0) ? 0 : r.leaves - $urandom % (r.leaves + 1) / 2;
      end
      SUR_OP_EV_REPL_REJECT: begin
        op.word2 = {records[r.link].gen, r.link};
        op.ev_qty = r.client_id[31:0];
      end
      SUR_OP_EV_REPL_RESTORE: op.word2 = {records[r.link].gen, r.link};
      default: op.ev_leaves = 0;
    endcase
  endfunction

  function automatic op_t make_read(int handle);
    op_t op = blank();
    op.kind = SUR_OP_CTL_ORDER_READ;
    op.ctl_addr = handle;
    return op;
  endfunction

  // a slot that changes nothing: empty, a reject-only packet or a read
  bit filler_reads = 1;

  function automatic op_t filler();
    op_t op = blank();
    case ($urandom % (filler_reads ? 3 : 2))
      0: op.kind = SUR_OP_NONE;
      1: op.kind = SUR_OP_BAD;
      default: op = make_read($urandom % ORDERS);
    endcase
    return op;
  endfunction

  // queue an order so that it launches exactly distance cycles after the
  // previous order
  task automatic after(int distance, op_t op);
    for (int i = 1; i < distance; i++)
      ops.push_back(filler());
    ops.push_back(op);
  endtask

  // a random ID whose key hashes to the given pair of sets
  function automatic bit [63:0] id_in_buckets(bit [3:0] session, int set0, int set1);
    bit [63:0] id;
    int        tries = 0;
    do begin
      id = fresh_id();
      tries++;
      if (tries > 64 * INDEX_SETS * INDEX_SETS)
        $fatal(1, "no key of session %0d found in sets %0d and %0d", session, set0, set1);
    end while (bucket({session, id}, 0) != set0 || bucket({session, id}, 1) != set1);
    return id;
  endfunction

  // ---------------------------------------------------------------------
  // scenarios
  // ---------------------------------------------------------------------

  // R1: a cancel at every distance finds its order, and a second cancel
  // right behind it sees the first
  task automatic scenario_cancel_distance();
    for (int distance = 2; distance <= 14; distance++) begin
      bit [63:0] id = fresh_id();
      after(2, make_new(4'd3, id));
      after(distance, make_cancel(4'd3, id));
      after(2, make_cancel(4'd3, id));
      settle();
    end
  endtask

  // R1: a duplicate at every distance, as a new order and as a replace
  task automatic scenario_duplicate_distance();
    for (int distance = 2; distance <= 14; distance++) begin
      bit [63:0] id = fresh_id();
      bit [63:0] other = fresh_id();
      after(2, make_new(4'd5, id));
      after(distance, make_new(4'd5, id));
      after(14, make_new(4'd5, other));
      after(distance, make_replace(4'd5, other, id));
      after(14, make_cancel(4'd5, id));
      after(2, make_cancel(4'd5, other));
      settle();
    end
    settle();
  endtask

  // The records hold the price and notional of the order, and a cancel or
  // replace aimed at an unconfirmed replacement is closing at every distance,
  // also while the replacement is still in flight
  task automatic scenario_replacement_target();
    for (int distance = 2; distance <= 14; distance++) begin
      bit [63:0] id = fresh_id();
      bit [63:0] replacement = fresh_id();
      op_t       limit_order = make_new(4'd8, id);
      op_t       market_order = make_new(4'd8, fresh_id());
      limit_order.price = 64'd100_000_000;
      market_order.order_type = SUR_ORD_MARKET;
      market_order.price = 64'd0;
      market_order.bound = 64'd159_155_274;
      after(2, limit_order);
      after(2, market_order);
      after(14, make_replace(4'd8, id, replacement));
      after(distance, make_cancel(4'd8, replacement));
      after(2, make_replace(4'd8, replacement, fresh_id()));
      after(2, make_cancel(4'd8, id));
      settle();
      for (int h = 0; h < ORDERS; h++)
        after(1, make_read(h));
      run_ops();
      close_live();
    end
    settle();
  endtask

  // close every live order, one per cycle
  task automatic close_live();
    for (int h = 0; h < ORDERS; h++) begin
      if (records[h].state != SUR_ST_FREE) begin
        op_t op = make_close({records[h].gen, h[14:0]});
        // an unconfirmed replacement only closes on its reject
        if (records[h].state == SUR_ST_SENT && records[h].replacement)
          op.kind = SUR_OP_EV_REPL_REJECT;
        ops.push_back(op);
      end
    end
    settle();
    run_ops();
  endtask

  // R2: two keys of one bucket pair never claim the same way
  task automatic scenario_bucket_pair();
    for (int distance = 2; distance <= 14; distance++) begin
      // the pair of a random key
      bit [63:0] seed_id = fresh_id();
      int set0 = bucket({4'd1, seed_id}, 0);
      int set1 = bucket({4'd1, seed_id}, 1);
      bit [63:0] first = id_in_buckets(4'd1, set0, set1);
      bit [63:0] second = id_in_buckets(4'd1, set0, set1);
      after(2, make_new(4'd1, first));
      after(distance, make_new(4'd1, second));
      after(2, make_cancel(4'd1, first));
      after(2, make_cancel(4'd1, second));
      for (int h = 0; h < ORDERS; h++)
        after(1, make_read(h));
      settle();
    end
  endtask

  // R2: fill a bucket pair at full rate, then free one way from the slot
  // just ahead of the next insert
  task automatic scenario_index_full();
    int set0 = 3 % INDEX_SETS;
    int set1 = 9 % INDEX_SETS;
    bit [63:0] ids[$];
    for (int i = 0; i < 2 * WAYS + 2; i++)
      ids.push_back(id_in_buckets(4'd2, set0, set1));
    for (int i = 0; i < 2 * WAYS + 1; i++)
      after(2, make_new(4'd2, ids[i]));
    settle();
    for (int h = 0; h < ORDERS; h++)
      after(1, make_read(h));
    // close handle 4 one slot ahead of a new order in the same pair
    ops.push_back(make_close({17'd0, 15'd4}));
    ops.push_back(make_new(4'd2, ids[2 * WAYS + 1]));
    after(2, make_new(4'd2, ids[2 * WAYS]));
    for (int h = 0; h < ORDERS; h++)
      after(1, make_read(h));
    settle();
  endtask

  // allocate every handle, then recycle them in the order they are freed
  task automatic scenario_orders_full();
    bit [63:0] ids[$];
    for (int i = 0; i < ORDERS + 2; i++) begin
      ids.push_back(fresh_id());
      after(2, make_new(4'd4, ids[i]));
    end
    settle();
    // free a few in a scrambled order, the first one slot ahead of a new
    ops.push_back(make_close({17'd0, 15'd5}));
    ops.push_back(make_new(4'd4, fresh_id()));
    ops.push_back(make_close({17'd0, 15'd2}));
    ops.push_back(make_close({17'd0, 15'd9}));
    after(2, make_new(4'd4, fresh_id()));
    after(2, make_new(4'd4, fresh_id()));
    after(2, make_new(4'd4, fresh_id()));
    // a stale token changes nothing
    after(2, make_close({17'd0, 15'd5}));
    after(2, make_new(4'd4, fresh_id()));
    for (int h = 0; h < ORDERS; h++)
      after(1, make_read(h));
    settle();
  endtask

  // a report on the order of a key, its token and fields found at launch
  function automatic op_t make_report(bit [SUR_OP_W-1:0] kind, bit [3:0] session, bit [63:0] id);
    op_t op = blank();
    op.kind = kind;
    op.session = session;
    op.client_id = id;
    op.token = {17'd0, 15'h7FFF};
    op.by_key = 1;
    op.fill_fields = 1;
    op.apply = 1;
    return op;
  endfunction

  // Reports meet orders of their own record at every distance: a report
  // right behind the new order it names (early reports), a cancel right
  // behind a report that changes its target, and a report right behind a
  // cancel or replace of its order.
  task automatic scenario_event_distance();
    filler_reads = 0;
    for (int distance = 1; distance <= 10; distance++) begin
      bit [63:0] id = fresh_id();
      bit [63:0] replacement = fresh_id();
      after(2, make_new(4'd9, id));
      after(distance, make_report(SUR_OP_EV_ACK, 4'd9, id));
      settle();
      after(2, make_replace(4'd9, id, replacement));
      settle();
      // replace ack, then a cancel of the replacement at this distance
      ops.push_back(make_report(SUR_OP_EV_REPL_CLOSE, 4'd9, id));
      ops.push_back(make_report(SUR_OP_EV_REPL_SET, 4'd9, replacement));
      after(distance, make_cancel(4'd9, replacement));
      settle();
      // a cancel reject puts it back to work, then a replace at this distance
      ops.push_back(make_report(SUR_OP_EV_CANCEL_REJ, 4'd9, replacement));
      after(distance, make_replace(4'd9, replacement, fresh_id()));
      settle();
      // a fill right behind the replace, then the replace rejected
      after(2, make_report(SUR_OP_EV_FILL, 4'd9, replacement));
      settle();
      close_live();
    end
    // a report right behind a cancel and a replace of its order
    for (int distance = 1; distance <= 10; distance++) begin
      bit [63:0] id = fresh_id();
      after(2, make_new(4'd10, id));
      settle();
      after(2, make_cancel(4'd10, id));
      after(distance, make_report(SUR_OP_EV_ACK, 4'd10, id));
      after(1, make_report(SUR_OP_EV_CANCEL_REJ, 4'd10, id));
      settle();
      after(2, make_replace(4'd10, id, fresh_id()));
      after(distance, make_report(SUR_OP_EV_FILL, 4'd10, id));
      settle();
      close_live();
    end
    settle();
  endtask

  function automatic op_t with_side(op_t op, bit [7:0] side, bit [7:0] want);
    op.side = side;
    op.check_want = 1;
    op.want = want;
    return op;
  endfunction

  // A cancel reject clears the pending cancel, so a cancel or a replace in
  // the next slot must find the order at work again. The random mix seldom
  // puts the two that close together.
  task automatic scenario_cancel_reject();
    for (int i = 0; i < 2; i++) begin
      bit [63:0] id = fresh_id();
      bit [14:0] h;
      op_t       behind = (i == 0) ? make_cancel(4'd11, id) : make_replace(4'd11, id, fresh_id());

      after(2, make_new(4'd11, id));
      settle();
      ops.push_back(make_report(SUR_OP_EV_ACK, 4'd11, id));
      after(2, make_cancel(4'd11, id));
      settle();

      ops.push_back(make_report(SUR_OP_EV_CANCEL_REJ, 4'd11, id));
      after(1, with_side(behind, SUR_SIDE_BUY, SUR_RSN_NONE));
      settle();
      run_ops();
      if (lookup({4'd11, id}, h))
        after(1, make_read(h));
      settle();
      run_ops();
      close_live();
    end
  endtask

  // A FREE record reads as its state and generation with every other bit
  // zero, after a cancel ack, after a close with a cancel pending and after a
  // retire with a cancel pending, and also right behind the close.
  function automatic op_t free_order(bit [63:0] id);
    op_t op = make_new(4'd2, id);
    op.account = 16'd1;
    op.symbol = 16'd1;
    op.qty = 100;
    op.price = 64'd100_000_000;
    return op;
  endfunction

  function automatic op_t free_cancel(bit [63:0] id);
    op_t op = free_order(fresh_id());
    op.kind = SUR_OP_CANCEL;
    op.orig_id = id;
    return op;
  endfunction

  function automatic op_t free_cancel_ack(bit [14:0] handle, bit [63:0] id, bit [31:0] exec_id);
    op_t op = blank();
    op.kind = SUR_OP_EV_CANCEL_ACK;
    op.token = {17'd0, handle};
    op.ev_session = 8'd2;
    op.word2 = id[31:0];
    op.ev_leaves = 0;
    op.exec_id = exec_id;
    op.apply = 1;
    op.check_want = 1;
    op.want = SUR_RSN_NONE;
    return op;
  endfunction

  function automatic op_t read_free(bit [14:0] handle, bit [16:0] gen);
    op_t op = make_read(handle);
    op.check_data = 1;
    op.want_data = '0;
    op.want_data[SUR_ORD_GEN +: 17] = gen;
    return op;
  endfunction

  task automatic scenario_free_read();
    bit [63:0] ids[3] = '{64'hC000_0001, 64'hC000_0002, 64'hC000_0003};
    bit [14:0] handles[3];
    filler_reads = 0;

    // three orders on handles 0 to 2, the first one with token 0
    for (int i = 0; i < 3; i++)
      after(2, with_side(free_order(ids[i]), SUR_SIDE_BUY, SUR_RSN_NONE));
    settle();
    run_ops();
    for (int i = 0; i < 3; i++) begin
      if (!lookup({4'd2, ids[i]}, handles[i]) || handles[i] != i)
        error($sformatf("free read: order %0d not on handle %0d", i, i));
    end

    // the exchange cancels the first order
    ops.push_back(free_cancel_ack(handles[0], ids[0], 32'd1));
    after(1, read_free(handles[0], 17'd1));
    settle();
    after(1, read_free(handles[0], 17'd1));
    settle();

    // cancels pending on the other two
    after(2, with_side(free_cancel(ids[1]), SUR_SIDE_BUY, SUR_RSN_NONE));
    after(2, with_side(free_cancel(ids[2]), SUR_SIDE_BUY, SUR_RSN_NONE));
    settle();
    after(1, make_read(handles[1]));
    after(1, make_read(handles[2]));
    settle();

    // a retire of the second order, with its key and generation
    ops.push_back(make_retire(handles[1], 4'd2, ids[1], 17'd0));
    settle();
    after(1, read_free(handles[1], 17'd1));
    settle();

    // a cancel ack of the third order
    ops.push_back(free_cancel_ack(handles[2], ids[2], 32'd2));
    after(1, read_free(handles[2], 17'd1));
    settle();
    for (int i = 0; i < 3; i++)
      after(1, read_free(handles[i], 17'd1));
    settle();
    run_ops();
  endtask

  task automatic read_key(bit [3:0] session, bit [63:0] id, bit short);
    bit [14:0] h;
    if (!lookup({session, id}, h))
      error($sformatf("short sale: key %h not in the model", id));
    else if (records[h].short != short || (short && !records[h].sell))
      error($sformatf("short sale: model record %0d has sell %0d short %0d", h, records[h].sell,
                      records[h].short));
    else
      after(1, make_read(h));
  endtask

  // Short sales: the record keeps the marking, a cancel or replace must give
  // the target's side code exactly, and every report of a short sale carries
  // the short bit to P4.
  task automatic scenario_short_sale();
    bit [63:0] short_id = fresh_id();
    bit [63:0] sell_id = fresh_id();
    bit [63:0] buy_id = fresh_id();
    bit [63:0] replacement = fresh_id();
    bit [14:0] live;
    int        keys_before = short_keys_seen;

    after(2, with_side(make_new(4'd6, short_id), SUR_SIDE_SHORT, SUR_RSN_NONE));
    after(2, with_side(make_new(4'd6, sell_id), SUR_SIDE_SELL, SUR_RSN_NONE));
    after(2, with_side(make_new(4'd6, buy_id), SUR_SIDE_BUY, SUR_RSN_NONE));
    settle();
    run_ops();
    read_key(4'd6, short_id, 1);
    read_key(4'd6, sell_id, 0);
    read_key(4'd6, buy_id, 0);

    // every other side code misses, at once and at a distance
    for (int distance = 2; distance <= 6; distance += 4) begin
      after(distance, with_side(make_cancel(4'd6, short_id), SUR_SIDE_SELL, SUR_RSN_ORDER_MISMATCH));
      after(distance, with_side(make_cancel(4'd6, short_id), SUR_SIDE_BUY, SUR_RSN_ORDER_MISMATCH));
      after(distance, with_side(make_replace(4'd6, short_id, fresh_id()), SUR_SIDE_SELL,
                                SUR_RSN_ORDER_MISMATCH));
      after(distance, with_side(make_cancel(4'd6, sell_id), SUR_SIDE_SHORT, SUR_RSN_ORDER_MISMATCH));
      after(distance, with_side(make_replace(4'd6, sell_id, fresh_id()), SUR_SIDE_SHORT,
                                SUR_RSN_ORDER_MISMATCH));
      after(distance, with_side(make_cancel(4'd6, buy_id), SUR_SIDE_SHORT, SUR_RSN_ORDER_MISMATCH));
    end
    settle();

    // an ack, then a replace that keeps the marking
    ops.push_back(make_report(SUR_OP_EV_ACK, 4'd6, short_id));
    after(2, with_side(make_replace(4'd6, short_id, replacement), SUR_SIDE_SHORT, SUR_RSN_NONE));
    settle();
    run_ops();
    read_key(4'd6, replacement, 1);

    // replace ack, then cancels of the replacement around a fill, while it lives
    ops.push_back(make_report(SUR_OP_EV_REPL_CLOSE, 4'd6, short_id));
    ops.push_back(make_report(SUR_OP_EV_REPL_SET, 4'd6, replacement));
    settle();
    run_ops();
    if (lookup({4'd6, replacement}, live)) begin
      after(2, with_side(make_cancel(4'd6, replacement), SUR_SIDE_SELL, SUR_RSN_ORDER_MISMATCH));
      ops.push_back(make_report(SUR_OP_EV_FILL, 4'd6, replacement));
      settle();
      run_ops();
    end
    if (lookup({4'd6, replacement}, live)) begin
      after(2, with_side(make_cancel(4'd6, replacement), SUR_SIDE_SHORT, SUR_RSN_NONE));
      settle();
      ops.push_back(make_report(SUR_OP_EV_CANCEL_ACK, 4'd6, replacement));
    end
    after(2, with_side(make_cancel(4'd6, sell_id), SUR_SIDE_SELL, SUR_RSN_NONE));
    settle();
    run_ops();
    close_live();
    if (short_keys_seen - keys_before < 4)
      error($sformatf("short sale: %0d reports showed the short bit", short_keys_seen - keys_before));
  endtask

  // let every operation in flight commit before the next step
  task automatic settle();
    after(14, blank());
  endtask

  // random mix against the model, drawn at launch so that targets and
  // tokens can follow the orders that are live at that point

  int live_count;
  bit table_writes;
  int retired_count;

  function automatic bit pick_live(output bit [14:0] handle);
    int start = $urandom % ORDERS;
    bit found = 0;
    handle = 0;
    live_count = 0;
    for (int i = 0; i < ORDERS; i++) begin
      int h = (start + i) % ORDERS;
      if (records[h].state != SUR_ST_FREE) begin
        live_count++;
        if (!found)
          handle = h;
        found = 1;
      end
    end
    return found;
  endfunction

  function automatic op_t random_op();
    op_t       op = blank();
    int        pick = $urandom % 100;
    bit [14:0] live;
    bit        have_live = pick_live(live);
    order_gap++;
    if (pool.size() == 0) begin
      for (int i = 0; i < 48; i++)
        pool.push_back(fresh_id());
    end
    if (order_gap >= 2 && pick < 50) begin
      bit [3:0]  session = $urandom % 3;
      bit [63:0] id = pool[$urandom % pool.size()];
      bit [63:0] id2 = pool[$urandom % pool.size()];
      int        which = $urandom % 100;
      if (which < 40) begin
        if (have_live && $urandom % 8 == 0) begin
          session = records[live].session;
          id = records[live].client_id;
        end
        op = make_new(session, id);
      end else begin
        if (have_live && $urandom % 4 != 0) begin
          session = records[live].session;
          id = records[live].client_id;
        end
        if (which < 70)
          op = make_cancel(session, id);
        else
          op = make_replace(session, id, ($urandom % 3 == 0) ? fresh_id() : id2);
      end
      op.account = 7 + ($urandom % 20 == 0);
      op.symbol = 11 + ($urandom % 20 == 0);
      op.side = ($urandom % 20 == 0) ? SUR_SIDE_SELL : ($urandom % 20 == 0) ? SUR_SIDE_SHORT : SUR_SIDE_BUY;
      // a cancel or replace of a live order mostly gives its side code
      if (which >= 40 && have_live && id == records[live].client_id && $urandom % 4 != 0)
        op.side = records[live].short ? SUR_SIDE_SHORT : records[live].sell ? SUR_SIDE_SELL : SUR_SIDE_BUY;
      op.order_type = ($urandom % 20 == 0) ? SUR_ORD_MARKET : SUR_ORD_LIMIT;
      op.qty = 1 + $urandom % 1000;
      op.price = (op.order_type == SUR_ORD_MARKET) ? 64'd0 : 64'(1 + $urandom % 5000) * 64'd10_000;
      op.bound = (64'd1 + $urandom) << ($urandom % 12);
      op.other_reject = ($urandom % 8 == 0);
      if ($urandom % 16 == 0)
        pool[$urandom % pool.size()] = fresh_id();
      order_gap = 0;
    end else if ($urandom % 100 < ((live_count >= ORDERS - 1) ? 45 : (live_count > ORDERS * 3 / 4) ? 10 : 5)) begin
      op = random_event(have_live, live);
    end else if (pick % 50 < 25) begin
      op = make_read($urandom % (ORDERS + 2));
    end else if (pick % 50 < 35) begin
      op.kind = SUR_OP_BAD;
    end else if (pick % 50 < 38) begin
      op.kind = SUR_OP_EV_REF_PRICE;
      op.token = $urandom;
      op.apply = 1;
    end else if (table_writes && pick % 50 < 40) begin
      op = random_table_write(have_live, live);
    end else begin
      op = random_event(have_live, live);
    end
    // one table command at a time once a write is in flight, as the
    // registers hold it, and no table write right behind a replace
    if (op.kind >= SUR_OP_CTL_FIRST && op.kind <= SUR_OP_CTL_LAST
        && (cycle - last_write_cycle < 12 || (writes_table(op.kind) && last_kind == SUR_OP_REPLACE))) begin
      op = blank();
      op.kind = SUR_OP_BAD;
    end
    return op;
  endfunction

  // random table writes: a retire of a live order, with its own key or a
  // wrong one, while few handles are retired, or an INDEX clear of a bucket

  function automatic op_t random_table_write(bit have_live, bit [14:0] live);
    op_t op = blank();
    if (have_live && retired_count < ORDERS / 4 && $urandom % 2 == 0) begin
      record_t r = records[live];
      op = make_retire(live, r.session, ($urandom % 4 == 0) ? pool[$urandom % pool.size()] : r.client_id, r.gen);
      retired_count++;
    end else begin
      op = make_index_clear($urandom % 2, $urandom % INDEX_SETS);
    end
    return op;
  endfunction

  // second operation of a replace ack or reject, launched when its turn comes
  bit  second_waiting;
  op_t second_op;

  function automatic op_t random_event(bit have_live, bit [14:0] live);
    op_t       op = blank();
    bit [14:0] h = (have_live && $urandom % 8 != 0) ? live : $urandom % (ORDERS + 2);
    record_t   r = (h < ORDERS) ? records[h] : '{default: 0};
    bit [31:0] recent = next_exec;
    if (second_waiting && $urandom % 4 != 0) begin
      second_waiting = 0;
      op = second_op;
      fill_fields(op);
      op.fill_fields = 0;
      op.apply = ($urandom % 16 != 0);
      return op;
    end
    op.token = {r.gen, h};
    if (r.state == SUR_ST_REPLACE_SENT && $urandom % 2 == 0 && !second_waiting) begin
      op.kind = SUR_OP_EV_REPL_CLOSE;
      second_op = blank();
      second_op.kind = SUR_OP_EV_REPL_SET;
      second_op.token = {records[r.link].gen, r.link};
      second_waiting = 1;
    end else if (r.state == SUR_ST_SENT && r.replacement && $urandom % 2 == 0 && !second_waiting) begin
      op.kind = SUR_OP_EV_REPL_REJECT;
      second_op = blank();
      second_op.kind = SUR_OP_EV_REPL_RESTORE;
      second_op.token = {records[r.link].gen, r.link};
      second_waiting = 1;
    end else begin
      case ($urandom % 9)
        0: op.kind = SUR_OP_EV_ACK;
        1, 2: op.kind = SUR_OP_EV_FILL;
        3: op.kind = SUR_OP_EV_CANCEL_ACK;
        4: op.kind = SUR_OP_EV_UNSOL_CANCEL;
        5: op.kind = SUR_OP_EV_EXCH_REJECT;
        6: op.kind = SUR_OP_EV_CANCEL_REJ;
        7: op.kind = SUR_OP_EV_REPL_CLOSE;
        default: op.kind = ($urandom % 2) ? SUR_OP_EV_REPL_SET : SUR_OP_EV_REPL_REJECT;
      endcase
    end
    fill_fields(op);
    op.gate = (op.kind == SUR_OP_EV_CANCEL_REJ) && ($urandom % 3 == 0);
    op.apply = ($urandom % 8 != 0);
    case ($urandom % 24)
      0: op.token[31:15] = op.token[31:15] + 1;
      1: op.token[14:0] = $urandom % (ORDERS + 2);
      2: op.ev_session = op.ev_session + 1;
      3: op.word2 = op.word2 ^ 32'd1;
      4: op.ev_leaves = op.ev_leaves + 1;
      5: op.exec_id = (recent > 8) ? recent - $urandom % 8 : op.exec_id;
      6: op.exec_id = h < ORDERS ? records[h].exec_id : op.exec_id;
      7: op.ev_qty = op.ev_qty ^ 32'd1;
      default: ;
    endcase
    if (op.exec_id == 0)
      op.exec_id = 32'hFFFF_FFFF;
    return op;
  endfunction

  function automatic op_t make_retire(int handle, bit [3:0] session, bit [63:0] client_id, bit [16:0] gen);
    op_t op = blank();
    op.kind = SUR_OP_CTL_ORDER_RETIRE;
    op.ctl_table = SUR_TID_ORDER;
    op.ctl_addr = handle;
    op.session = session;
    op.client_id = client_id;
    op.retire_gen = gen;
    return op;
  endfunction

  function automatic op_t make_index_clear(int sub, int set);
    op_t op = blank();
    op.kind = SUR_OP_CTL_CLEAR;
    op.ctl_table = SUR_TID_INDEX;
    op.ctl_addr = index_addr(sub, set);
    return op;
  endfunction

  // Retire a live order, with and without a cancel in flight, and meet it
  // at every distance with a cancel, a new order of its key, a close and a
  // replace. A retire whose key names another handle leaves that entry, and
  // no retired handle is ever allocated again.
  task automatic scenario_retire();
    filler_reads = 0;
    for (int distance = 1; distance <= 12; distance++) begin
      bit [63:0] id = fresh_id();
      bit [67:0] key = {4'd12, id};
      bit [14:0] h;
      after(2, make_new(4'd12, id));
      settle();
      run_ops();
      void'(lookup(key, h));
      if (distance % 2 == 0) begin
        after(2, make_cancel(4'd12, id));
        settle();
        run_ops();
      end
      ops.push_back(make_retire(h, 4'd12, id, records[h].gen));
      case (distance % 4)
        0: after(distance, make_cancel(4'd12, id));
        1: after(distance, make_new(4'd12, id));
        2: after(distance, make_close({records[h].gen, h}));
        default: after(distance, make_replace(4'd12, id, fresh_id()));
      endcase
      settle();
      after(1, make_read(h));
      settle();
      run_ops();
      if (records[h].state != SUR_ST_FREE || !retired[h])
        error($sformatf("model: handle %0d not retired", h));
      close_live();
    end

    begin
      bit [63:0] first = fresh_id();
      bit [63:0] second = fresh_id();
      bit [14:0] first_handle;
      bit [14:0] second_handle;
      after(2, make_new(4'd12, first));
      after(2, make_new(4'd12, second));
      settle();
      run_ops();
      void'(lookup({4'd12, first}, first_handle));
      void'(lookup({4'd12, second}, second_handle));
      ops.push_back(make_retire(first_handle, 4'd12, second, records[first_handle].gen));
      settle();
      after(2, make_cancel(4'd12, first));
      after(2, make_cancel(4'd12, second));
      after(2, make_new(4'd12, first));
      settle();
      after(1, make_read(first_handle));
      settle();
      after(1, make_read(second_handle));
      settle();
      run_ops();
      close_live();
    end

    for (int i = 0; i < ORDERS + 2; i++)
      after(2, make_new(4'd13, fresh_id()));
    settle();
    for (int h = 0; h < ORDERS; h++)
      after(1, make_read(h));
    settle();
  endtask

  // INDEX clear: a way with a double-bit error stays taken and matches no key,
  // a corrected way is kept, and a way written after the clear read it keeps
  // the new entry.
  task automatic scenario_index_clear();
    int expected[bit [20:0]];
    filler_reads = 0;

    begin
      bit [63:0] id = fresh_id();
      bit [67:0] key = {4'd14, id};
      bit [14:0] h;
      int        sub;
      int        set;
      int        way;
      after(2, make_new(4'd14, id));
      settle();
      run_ops();
      void'(lookup(key, h));
      sub = records[h].sub;
      way = records[h].way;
      set = bucket(key, sub);
      inject_bucket(sub, set, way, 7, 30);
      bad_way[sub][set][way] = 1;
      inject_bucket(sub, set, (way + 1) % WAYS, 9, -1);
      mark_single();
      after(2, make_index_clear(sub, set));
      settle();
      run_ops();
      expected[{index_addr(sub, set), SUR_TID_INDEX, 1'b1}] = 1;
      expected[{index_addr(sub, set), SUR_TID_INDEX, 1'b0}] = 1;
      expect_reports(expected);
      expected.delete();

      // the order is gone from the index, and its key is free again
      after(2, make_cancel(4'd14, id));
      after(2, make_new(4'd14, id));
      settle();
      run_ops();
      expected[{index_addr(sub, set), SUR_TID_INDEX, 1'b0}] = 2;
      expect_reports(expected);
      expected.delete();
      inject_bucket(sub, set, (way + 1) % WAYS, 9, -1);
      close_live();
      expect_reports(expected);
    end

    begin
      bit [63:0] id = fresh_id();
      bit [67:0] key = {4'd15, id};
      int        sub = (taken(key, 1) < taken(key, 0)) ? 1 : 0;
      int        set = bucket(key, sub);
      int        way = 0;
      int        position;
      while (index_table[sub][set][way].valid)
        way++;
      after(2, make_new(4'd15, id));
      position = ops.size() - 1;
      after(3, make_index_clear(sub, set));
      ecc_read_double_at[ops.size() - 1] = 1;
      settle();
      fork
        begin
          wait (launched > position + 2);
          @(negedge clk);
          inject_bucket(sub, set, way, 11, 40);
        end
      join_none
      run_ops();
      expected[{index_addr(sub, set), SUR_TID_INDEX, 1'b1}] = 1;
      expect_reports(expected);
      expected.delete();

      // the new order's entry was kept
      after(2, make_cancel(4'd15, id));
      settle();
      run_ops();
      expect_reports(expected);
      close_live();
    end

    // a double in an empty way of sub-table 1 is fenced, and an order of
    // that bucket reads it clean afterwards
    begin
      bit [63:0] id;
      int        set;
      do begin
        id = fresh_id();
      end while (taken({4'd9, id}, 0) != 0);
      set = bucket({4'd9, id}, 1);
      inject_bucket(1, set, 3, 13, 60);
      bad_way[1][set][3] = 1;
      after(2, make_index_clear(1, set));
      settle();
      run_ops();
      expected[{index_addr(1, set), SUR_TID_INDEX, 1'b1}] = 1;
      expect_reports(expected);
      expected.delete();
      after(2, make_new(4'd9, id));
      settle();
      run_ops();
      expect_reports(expected);
      close_live();
    end

    // an EXECID clear is answered at P11 without an error
    begin
      op_t op = blank();
      op.kind = SUR_OP_CTL_CLEAR;
      op.ctl_table = SUR_TID_EXECID;
      op.ctl_addr = 5;
      after(2, op);
    end
    settle();
  endtask

  // Several findings in one cycle: single-bit errors in all eight ways of a
  // key's buckets and in its record, read by cancels every second cycle,
  // which fill the report queue past its mark. Every finding is reported.
  task automatic scenario_ecc_burst();
    localparam CANCELS = 8;
    bit [63:0] id = fresh_id();
    bit [67:0] key = {4'd6, id};
    bit [14:0] h;
    int        set0 = bucket(key, 0);
    int        set1 = bucket(key, 1);
    int        expected[bit [20:0]];
    filler_reads = 0;
    after(2, make_new(4'd6, id));
    settle();
    run_ops();
    void'(lookup(key, h));
    expect_reports(expected);
    for (int way = 0; way < WAYS; way++) begin
      inject_bucket(0, set0, way, 3 + way, -1);
      inject_bucket(1, set1, way, 20 + way, -1);
    end
    inject_record(bank_of(h, $clog2(ORDERS)), h >> 2, 17, -1);
    stall_seen = 0;
    for (int i = 0; i < CANCELS; i++)
      after(2, make_cancel(4'd6, id));
    settle();
    run_ops();
    expected[{index_addr(0, set0), SUR_TID_INDEX, 1'b0}] = WAYS * CANCELS;
    expected[{index_addr(1, set1), SUR_TID_INDEX, 1'b0}] = WAYS * CANCELS;
    expected[{16'(h), SUR_TID_ORDER, 1'b0}] = CANCELS;
    expect_reports(expected);
    if (!stall_seen)
      error("the report queue never asked for a stall");
  endtask

  // Scrub: single-bit errors in every index word and in a live record are
  // reported once and written back, so a later read finds them clean; the
  // scrub findings fill the queue past its scrub mark, which holds the walk.
  // A double-bit error is reported on every lap and never written back.
  int  unit_laps;
  bit  lap_last;
  bit  scrub_hold_seen;

  always @(posedge clk) begin
    if (rst_n && wot_scrub_lap) begin
      unit_laps++;
      if (lap_last)
        error("unit lap pulse longer than a cycle");
    end
    lap_last = wot_scrub_lap;
    if (rst_n && dut.ecc_scrub_hold)
      scrub_hold_seen = 1;
  end

  task automatic scrub_laps(int laps);
    int start = cycle;
    unit_laps = 0;
    csr_scrub_en <= 1;
    while (unit_laps < laps) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        error("no scrub lap");
        break;
      end
    end
    csr_scrub_en <= 0;
    repeat (40) @(posedge clk);
  endtask

  task automatic scenario_scrub();
    int        expected[bit [20:0]];
    bit [63:0] id = fresh_id();
    bit [63:0] probe;
    bit [14:0] h;
    filler_reads = 0;
    after(2, make_new(4'd7, id));
    settle();
    run_ops();
    void'(lookup({4'd7, id}, h));
    expect_reports(expected);

    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < INDEX_SETS; set++)
        for (int way = 0; way < WAYS; way++)
          inject_bucket(sub, set, way, 2 + way + 4 * sub, -1);
    inject_record(bank_of(h, $clog2(ORDERS)), h >> 2, 40, -1);
    scrub_hold_seen = 0;
    scrub_laps(2);
    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < INDEX_SETS; set++)
        expected[{index_addr(sub, set), SUR_TID_INDEX, 1'b0}] = WAYS;
    expected[{16'(h), SUR_TID_ORDER, 1'b0}] = 1;
    expect_reports(expected);
    expected.delete();
    if (!scrub_hold_seen)
      error("the scrub findings never held the walk");

    // written back: a read of the record and a cancel through both buckets are clean
    after(1, make_read(h));
    after(2, make_cancel(4'd7, id));
    settle();
    run_ops();
    expect_reports(expected);

    // a double-bit error stays, found again on every lap
    do begin
      probe = fresh_id();
    end while (bucket({4'd7, probe}, 0) != 3 % INDEX_SETS);
    inject_bucket(0, 3 % INDEX_SETS, 1, 5, 50);
    scrub_laps(2);
    if (!reports_at.exists({index_addr(0, 3 % INDEX_SETS), SUR_TID_INDEX, 1'b1})
        || reports_at[{index_addr(0, 3 % INDEX_SETS), SUR_TID_INDEX, 1'b1}] < 2)
      error("a double-bit error not reported on every lap");
    reports_at.delete();
    mark_double();
    after(2, make_new(4'd7, probe));
    settle();
    run_ops();
    expected[{index_addr(0, 3 % INDEX_SETS), SUR_TID_INDEX, 1'b1}] = 1;
    expect_reports(expected);
    inject_bucket(0, 3 % INDEX_SETS, 1, 5, 50);
    close_live();
  endtask

  task automatic scenario_random(int count);
    order_gap = 2;
    random_left = count;
    wait (random_left == 0);
    settle();
  endtask

  // double- and single-bit errors in the index and the records
  task automatic run_ecc();
    bit [63:0] id = fresh_id();
    bit [63:0] other = fresh_id();
    int        set0 = bucket({4'd6, id}, 0);
    int        handle_bank0 = bank_of(0, $clog2(ORDERS));
    int        handle_bank1 = bank_of(1, $clog2(ORDERS));
    filler_reads = 0;

    // a double-bit error in a word of the key's index bucket
    after(2, make_new(4'd6, id));
    settle();
    run_ops();
    inject_index(0, 2, bank_of(set0, SET_W), set0 >> 2, 3, 40);
    mark_double();
    after(2, make_new(4'd6, id));
    settle();
    run_ops();
    expect_report(1, SUR_TID_INDEX, {3'b000, 13'(set0)});
    inject_index(0, 2, bank_of(set0, SET_W), set0 >> 2, 3, 40);

    // a single-bit error in a record is corrected on a control read
    inject_record(handle_bank0, 0, 77, -1);
    mark_single();
    after(2, make_read(0));
    settle();
    run_ops();
    expect_report(0, SUR_TID_ORDER, 16'd0);
    inject_record(handle_bank0, 0, 77, -1);

    // a double-bit error in the record a cancel reads
    after(2, make_new(4'd6, other));
    settle();
    run_ops();
    inject_record(handle_bank1, 0, 5, 40);
    mark_double();
    after(2, make_cancel(4'd6, other));
    settle();
    run_ops();
    expect_report(1, SUR_TID_ORDER, 16'd1);
    mark_double_read();
    after(2, make_read(1));
    settle();
    run_ops();
    inject_record(handle_bank1, 0, 5, 40);

    // and the order is still there to cancel
    after(2, make_cancel(4'd6, other));
    settle();
    run_ops();

    // a double-bit error in the record a report reads stops the report,
    // and once the word is mended the same report applies
    begin
      bit [63:0] third = fresh_id();
      int        handle_bank2 = bank_of(2, $clog2(ORDERS));
      after(2, make_new(4'd6, third));
      settle();
      run_ops();
      inject_record(handle_bank2, 0, 9, 60);
      mark_double();
      after(2, make_report(SUR_OP_EV_ACK, 4'd6, third));
      settle();
      run_ops();
      expect_report(1, SUR_TID_ORDER, 16'd2);
      inject_record(handle_bank2, 0, 9, 60);
      after(2, make_report(SUR_OP_EV_ACK, 4'd6, third));
      after(2, make_report(SUR_OP_EV_CANCEL_ACK, 4'd6, third));
      settle();
    end
  endtask

  function automatic int bank_of(int address, int width);
    int result = 0;
    for (int s = 0; s < (width + 1) / 2; s++)
      result ^= (address >> (2 * s)) & 3;
    return result;
  endfunction

  // the operation the next after() queues is known to meet the fault
  task automatic mark_double();
    ecc_double_at[ops.size() + 1] = 1;
  endtask

  task automatic mark_single();
    ecc_single_at[ops.size() + 1] = 1;
  endtask

  task automatic mark_double_read();
    ecc_read_double_at[ops.size() + 1] = 1;
  endtask

`define WOT_INJECT_WAY(G) \
      G: case (bank) \
        0: dut.u_index.gen_way[G].u_tbl.gen_bank[0].ram.inject(row, bit_a, bit_b); \
        1: dut.u_index.gen_way[G].u_tbl.gen_bank[1].ram.inject(row, bit_a, bit_b); \
        2: dut.u_index.gen_way[G].u_tbl.gen_bank[2].ram.inject(row, bit_a, bit_b); \
        default: dut.u_index.gen_way[G].u_tbl.gen_bank[3].ram.inject(row, bit_a, bit_b); \
      endcase

  task automatic inject_index(int sub, int way, int bank, int row, int bit_a, int bit_b);
    case (sub * WAYS + way)
      `WOT_INJECT_WAY(0)
      `WOT_INJECT_WAY(1)
      `WOT_INJECT_WAY(2)
      `WOT_INJECT_WAY(3)
      `WOT_INJECT_WAY(4)
      `WOT_INJECT_WAY(5)
      `WOT_INJECT_WAY(6)
      default: case (bank)
        0: dut.u_index.gen_way[7].u_tbl.gen_bank[0].ram.inject(row, bit_a, bit_b);
        1: dut.u_index.gen_way[7].u_tbl.gen_bank[1].ram.inject(row, bit_a, bit_b);
        2: dut.u_index.gen_way[7].u_tbl.gen_bank[2].ram.inject(row, bit_a, bit_b);
        default: dut.u_index.gen_way[7].u_tbl.gen_bank[3].ram.inject(row, bit_a, bit_b);
      endcase
    endcase
  endtask

  // a word of an index bucket, by sub-table, set and way
  task automatic inject_bucket(int sub, int set, int way, int bit_a, int bit_b);
    inject_index(sub, way, bank_of(set, SET_W), set >> 2, bit_a, bit_b);
  endtask

  task automatic inject_pending(int bank, int row, int bit_a, int bit_b);
    case (bank)
      0: dut.u_store.u_pend.gen_bank[0].ram.inject(row, bit_a, bit_b);
      1: dut.u_store.u_pend.gen_bank[1].ram.inject(row, bit_a, bit_b);
      2: dut.u_store.u_pend.gen_bank[2].ram.inject(row, bit_a, bit_b);
      default: dut.u_store.u_pend.gen_bank[3].ram.inject(row, bit_a, bit_b);
    endcase
  endtask

  task automatic inject_record(int bank, int row, int bit_a, int bit_b);
    case (bank)
      0: dut.u_store.u_rec.gen_bank[0].ram.inject(row, bit_a, bit_b);
      1: dut.u_store.u_rec.gen_bank[1].ram.inject(row, bit_a, bit_b);
      2: dut.u_store.u_rec.gen_bank[2].ram.inject(row, bit_a, bit_b);
      default: dut.u_store.u_rec.gen_bank[3].ram.inject(row, bit_a, bit_b);
    endcase
  endtask

  // ECC reports seen since the last check
  int        report_count;
  bit        report_double;
  bit [3:0]  report_table;
  bit [15:0] report_addr;


  always @(posedge clk) begin
    if (rst_n && wot_stall && wot_init_done)
      stall_seen = 1;
    if (rst_n && wot_ecc_valid)
      reports_at[{wot_ecc_addr, wot_ecc_table, wot_ecc_double}]++;
    if (rst_n && wot_ecc_valid) begin
      report_count++;
      report_double = wot_ecc_double;
      report_table = wot_ecc_table;
      report_addr = wot_ecc_addr;
    end
  end

  task automatic expect_report(bit double, bit [3:0] table_id, bit [15:0] addr);
    if (report_count == 0)
      error("no ECC report");
    else if (report_double !== double || report_table !== table_id || report_addr !== addr)
      error($sformatf("ECC report double %0d table %0d addr %h, expected %0d %0d %h", report_double,
                      report_table, report_addr, double, table_id, addr));
    report_count = 0;
  endtask

  // every report since the last check, counted by double flag, table and address
  task automatic expect_reports(int expected[bit [20:0]]);
    foreach (expected[entry]) begin
      int seen = reports_at.exists(entry) ? reports_at[entry] : 0;
      if (seen != expected[entry])
        error($sformatf("ECC reports of table %0d addr %h double %0d: %0d, expected %0d", entry[4:1],
                        entry[20:5], entry[0], seen, expected[entry]));
    end
    foreach (reports_at[entry]) begin
      if (!expected.exists(entry))
        error($sformatf("unexpected ECC reports of table %0d addr %h double %0d: %0d", entry[4:1],
                        entry[20:5], entry[0], reports_at[entry]));
    end
    reports_at.delete();
    report_count = 0;
  endtask

  function automatic bit [15:0] index_addr(int sub, int set);
    return {sub[0], 2'b00, 13'(set)};
  endfunction

  task automatic run_ops();
    while (launched < ops.size() || stage_op_busy())
      @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  function automatic bit stage_op_busy();
    for (int k = 0; k < DEPTH; k++) begin
      if (stage_op[k] >= 0)
        return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------
  // run
  // ---------------------------------------------------------------------

  string scenario;
  int    random_count;

  initial begin
    errors = 0;
    cycle = 0;
    launched = 0;
    last_order_cycle = -10;
    next_id = 64'h1234_5678_0000_0000;
    fresh_next = 0;
    force_ecc = 0;
    for (int k = 0; k < DEPTH; k++)
      stage_op[k] = -1;
    op_valid_p0 = 0;
    op_kind_p0 = 0;
    op_session_p0 = 0;
    op_desc_p0 = 0;
    op_sets_p0 = 0;
    ctl_addr_p0 = 0;
    ctl_table_p0 = 0;
    ctl_data_p0 = 0;
    csr_scrub_en = 0;
    ari_price_p9 = 0;
    ari_notional_p9 = 0;
    vdt_commit_p11 = 0;
    rst_n = 0;
    check_hash();
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    table_writes = $test$plusargs("table_writes");
    if (!$value$plusargs("count=%d", random_count))
      random_count = 4000;
    repeat (3) @(posedge clk);
    rst_n = 1;
    wait (wot_init_done === 1'b1);
    @(posedge clk);
    if ($test$plusargs("scrub"))
      csr_scrub_en <= 1;

    case (scenario)
      "cancel_distance":    scenario_cancel_distance();
      "duplicate_distance": scenario_duplicate_distance();
      "replacement_target": scenario_replacement_target();
      "bucket_pair":        scenario_bucket_pair();
      "index_full":         scenario_index_full();
      "orders_full":        scenario_orders_full();
      "random":             scenario_random(random_count);
      "event_distance":     scenario_event_distance();
      "ecc":                run_ecc();
      "ecc_burst":          scenario_ecc_burst();
      "retire":             scenario_retire();
      "index_clear":        scenario_index_clear();
      "scrub":              scenario_scrub();
      "short_sale":         scenario_short_sale();
      "cancel_reject":      scenario_cancel_reject();
      "free_read":          scenario_free_read();
      default:              $fatal(1, "unknown scenario %s", scenario);
    endcase
    run_ops();

    $display("scenario %s: %0d operations, %0d orders accepted, %0d rejected, %0d cycles", scenario,
             launched, accepted, rejected, cycle);
    for (int r = 1; r < 256; r++) begin
      if (reason_seen[r] > 0)
        $display("  reason %02h: %0d", r, reason_seen[r]);
    end
    $display("  %0d execution reports applied, %0d reports of short sales checked at P4", events_applied,
             short_keys_seen);
    if (scenario == "random" && short_keys_seen == 0)
      error("no report of a short sale was checked at P4");
    for (int r = 0; r < 256; r++) begin
      if (event_reason_seen[r] > 0)
        $display("  event alarm %02h: %0d", r, event_reason_seen[r]);
    end
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
