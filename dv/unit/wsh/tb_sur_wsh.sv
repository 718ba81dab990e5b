// Unit testbench of the wash-trade matcher

`ifndef WSH_WASH_SETS
`define WSH_WASH_SETS 16
`endif
`ifndef WSH_ORDERS
`define WSH_ORDERS 256
`endif
`ifndef WSH_SYMBOLS
`define WSH_SYMBOLS 64
`endif

module tb_sur_wsh;

`include "sur_defs.vh"

  localparam WASH_SETS  = `WSH_WASH_SETS;
  localparam ORDERS     = `WSH_ORDERS;
  localparam SYMBOLS    = `WSH_SYMBOLS;
  localparam SET_W      = $clog2(WASH_SETS);
  localparam WAYS       = SUR_WASH_WAYS;
  localparam SLOTS      = SUR_WASH_SLOTS;
  localparam KEY_W      = SUR_WASH_KEY_W;
  localparam DEPTH      = 12;
  localparam MAX_ERRORS = 40;

  localparam [SUR_TID_W-1:0] TID_WASH     = SUR_TID_WASH;
  localparam [SUR_TID_W-1:0] TID_WASH_LOC = SUR_TID_WASH_LOC;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  reg                          clk;
  reg                          rst_n;
  reg                          op_valid_p0;
  reg  [SUR_OP_W-1:0]          op_kind_p0;
  reg  [SUR_REASON_W-1:0]      op_reason_p0;
  reg  [SUR_SESSION_W-1:0]     op_session_p0;
  reg  [SUR_DESC_KEEP_W-1:0]   op_desc_p0;
  reg  [SUR_TID_W-1:0]         ctl_table_p0;
  reg  [SUR_CTL_ADDR_W-1:0]    ctl_addr_p0;
  reg                          csr_scrub_en;
  reg  [SUR_CTL_DATA_W-1:0]    ctl_data_p0;
  reg  [SUR_GROUP_W-1:0]       map_group_p2;
  reg                          map_group_known_p2;
  reg  [SUR_POLICY_W-1:0]      map_policy_p5;
  reg  [SUR_TOKEN_W-1:0]       wot_token_p11;
  reg                          wot_close_p10;
  reg                          wot_unmark_p10;
  reg                          vdt_commit_p11;
  reg                          vdt_mark_p11;
  wire                         wsh_fail_p10;
  wire [SUR_REASON_W-1:0]      wsh_reason_p10;
  wire                         wsh_dbe_p10;
  wire                         wsh_cancel_p10;
  wire [SLOTS-1:0]             wsh_cancel_mask_p11;
  wire [SLOTS*SUR_GC_W-1:0]    wsh_cancel_slots_p11;
  wire                         wsh_stall;
  wire                         wsh_init_done;
  wire                         wsh_scrub_lap;
  wire                         wsh_ctl_done;
  wire [SUR_CTL_DATA_W-1:0]    wsh_ctl_rdata;
  wire [3:0]                   wsh_ctl_status;
  wire                         wsh_ecc_valid;
  wire                         wsh_ecc_double;
  wire [SUR_TID_W-1:0]         wsh_ecc_table;
  wire [15:0]                  wsh_ecc_addr;

  sur_wsh #(
    .SYMBOLS(SYMBOLS),
    .ORDERS(ORDERS),
    .WASH_SETS(WASH_SETS)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_p0(op_valid_p0),
    .op_kind_p0(op_kind_p0),
    .op_session_p0(op_session_p0),
    .op_desc_p0(op_desc_p0),
    .ctl_table_p0(ctl_table_p0),
    .ctl_addr_p0(ctl_addr_p0),
    .ctl_data_p0(ctl_data_p0),
    .csr_scrub_en(csr_scrub_en),
    .map_group_p2(map_group_p2),
    .map_group_known_p2(map_group_known_p2),
    .map_policy_p5(map_policy_p5),
    .wot_token_p11(wot_token_p11),
    .wot_close_p10(wot_close_p10),
    .wot_unmark_p10(wot_unmark_p10),
    .vdt_commit_p11(vdt_commit_p11),
    .vdt_mark_p11(vdt_mark_p11),
    .wsh_fail_p10(wsh_fail_p10),
    .wsh_reason_p10(wsh_reason_p10),
    .wsh_dbe_p10(wsh_dbe_p10),
    .wsh_cancel_p10(wsh_cancel_p10),
    .wsh_cancel_mask_p11(wsh_cancel_mask_p11),
    .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
    .wsh_stall(wsh_stall),
    .wsh_init_done(wsh_init_done),
    .wsh_scrub_lap(wsh_scrub_lap),
    .wsh_ctl_done(wsh_ctl_done),
    .wsh_ctl_rdata(wsh_ctl_rdata),
    .wsh_ctl_status(wsh_ctl_status),
    .wsh_ecc_valid(wsh_ecc_valid),
    .wsh_ecc_double(wsh_ecc_double),
    .wsh_ecc_table(wsh_ecc_table),
    .wsh_ecc_addr(wsh_ecc_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int launched;
  int max_cycles = 2000000;

  mem_watchdog #(
    .STALL_CYCLES(20000),
    .MAX_CYCLES(4000000)
  ) u_watchdog (
    .clk(clk),
    .progress(launched)
  );

  // ---------------------------------------------------------------------
  // operations and what the unit must show for them
  // ---------------------------------------------------------------------

  typedef struct {
    bit [SUR_OP_W-1:0] kind;
    bit [3:0]          session;
    bit                sell;
    bit                short;
    bit                market;
    bit [63:0]         price;
    bit [15:0]         symbol;
    bit [11:0]         group;
    bit                known;
    bit [1:0]          policy;
    bit                other_fail;
    // events: the close or mark clear aims at the order launched as target
    // when target is 0 or more, else at token
    int                target;
    int                decoy;
    bit [31:0]         token;
    bit [31:0]         token2;
    bit                close;
    bit                unmark;
    bit                apply;
    bit                force_flags;
    // WASH reads and clears, and ORDER retires by the handle in ctl_addr
    bit [15:0]         ctl_addr;
    bit [2:0]          read_way;
    bit                read_sell;
    bit [3:0]          read_slot;
  } op_t;

  typedef struct {
    bit                     order;
    bit                     event_op;
    bit                     read;
    bit                     clear;
    bit                     fail;
    bit [7:0]               reason;
    bit                     dbe;
    bit                     cancel;
    bit                     commit;
    bit                     mark;
    bit [SLOTS-1:0]         mask;
    bit [SLOTS*SUR_GC_W-1:0] slots;
    bit [31:0]              token;
    bit                     close;
    bit                     unmark;
    bit [3:0]               status;
    bit                     entry_valid;
    bit                     data_bad;
    bit [KEY_W-1:0]         key;
    bit [SUR_WS_W-1:0]      slot_word;
    op_t                    op;
  } expect_t;

  expect_t expects[$];
  int      stage[DEPTH];
  int      errors;
  int      cycle;
  int      last_order_cycle;
  int      order_count;
  int      reason_seen[256];
  int      mark_count;
  int      close_count;
  int      stall_cycles;
  bit      in_reset;

  // ---------------------------------------------------------------------
  // reference model of the wash store, from the specification
  // ---------------------------------------------------------------------

  typedef struct {
    bit        valid;
    bit        pending;
    bit        market;
    bit [3:0]  session;
    bit [31:0] token;
    bit [62:0] price;
    bit        short;
  } slot_t;

  typedef struct {
    bit             valid;
    bit [KEY_W-1:0] key;
  } tag_t;

  typedef struct {
    bit       sub;
    bit [11:0] set;
    bit [2:0] way;
  } loc_t;

  tag_t  tags[2][WASH_SETS][WAYS];
  slot_t slots[2][WASH_SETS][WAYS][2][SLOTS];
  loc_t  locs[ORDERS];

  // injected errors by word: 0 none, 1 single, 2 double. The slots of an
  // entry may sit in more than one word, one per side.
  int tag_error[2][WASH_SETS][WAYS];
  int payload_error[2][WASH_SETS][WAYS][2];
  int loc_error[ORDERS];

  // ECC reports, expected and seen, by {double, table, address}
  int reports_expected[bit [20:0]];
  int reports_seen[bit [20:0]];

  // the working-order side the testbench plays: live tokens and handles
  bit        live[ORDERS];
  bit [31:0] live_token[ORDERS];
  int        taken_at[ORDERS];
  bit [16:0] generation[ORDERS];
  int        fresh_next;
  int        recycle[$];
  int        live_count;
  int        live_list[$];
  int        live_place[ORDERS];
  bit [31:0] op_token[int];

  `include "sur_hash_ref.svh"

  function automatic int hash_bits(bit [KEY_W-1:0] key, int sub, int width);
    return hash_ref(key, KEY_W, width, sub);
  endfunction

  function automatic int hash_set(bit [KEY_W-1:0] key, int sub);
    return hash_bits(key, sub, SET_W);
  endfunction

  function automatic bit [KEY_W-1:0] wash_key(bit [11:0] group, bit [15:0] symbol);
    return {group, symbol[SUR_SYM_W-1:0]};
  endfunction

  function automatic int taken(int sub, int set);
    int count = 0;
    for (int way = 0; way < WAYS; way++)
      if (tags[sub][set][way].valid)
        count++;
    return count;
  endfunction

  function automatic bit find_entry(bit [KEY_W-1:0] key, output loc_t loc);
    for (int sub = 0; sub < 2; sub++) begin
      int set = hash_set(key, sub);
      for (int way = 0; way < WAYS; way++) begin
        if (tags[sub][set][way].valid && tags[sub][set][way].key == key) begin
          loc = '{sub: sub, set: set, way: way};
          return 1;
        end
      end
    end
    loc = '{default: 0};
    return 0;
  endfunction

  function automatic bit [SUR_WS_W-1:0] slot_bits(slot_t s);
    bit [SUR_WS_W-1:0] word = '0;
    word[SUR_WS_VALID]                    = s.valid;
    word[SUR_WS_PENDING]                  = s.pending;
    word[SUR_WS_MARKET]                   = s.market;
    word[SUR_WS_SESSION+:SUR_SESSION_W]   = s.session;
    word[SUR_WS_TOKEN+:SUR_TOKEN_W]       = s.token;
    word[SUR_WS_PRICE+:SUR_WS_PRICE_W]    = s.price;
    word[SUR_WS_SHORT]                    = s.short;
    return word;
  endfunction

  // A finding is reported as the read saw the word (seen) and decides as the
  // word stands after every operation ahead (kind). TBL_STATUS gives what
  // the read saw, word by word.
  bit status_single;
  bit status_double;

  function automatic void note_read(bit [3:0] table_id, int address, int kind, int seen, inout bit single,
                                    inout bit double);
    if (seen != 0)
      reports_expected[{seen == 2, table_id, address[15:0]}]++;
    if (seen == 1)
      status_single = 1;
    if (seen == 2)
      status_double = 1;
    if (kind == 1)
      single = 1;
    if (kind == 2)
      double = 1;
  endfunction

  // Both halves of a payload word make one word, and the tags of the eight
  // ways of a set one tag word, so each gives at most one finding.
  function automatic void note_payload(loc_t loc, inout bit single, inout bit double);
    int kind = 0;
    int seen = 0;
    for (int side = 0; side < 2; side++) begin
      kind = (payload_error[loc.sub][loc.set][loc.way][side] > kind) ? payload_error[loc.sub][loc.set][loc.way][side]
                                                                     : kind;
      seen = (payload_seen(loc.sub, loc.set, loc.way, side) > seen) ? payload_seen(loc.sub, loc.set, loc.way, side)
                                                                     : seen;
    end
    note_read(TID_WASH, {loc.sub, 3'd0, loc.set}, kind, seen, single, double);
  endfunction

  // A read of a word that the operation no longer has by its decision counts
  // what it saw and decides nothing.
  function automatic void note_payload_read(loc_t loc);
    int seen = 0;
    bit single = 0;
    bit double = 0;
    for (int side = 0; side < 2; side++)
      seen = (payload_seen(loc.sub, loc.set, loc.way, side) > seen) ? payload_seen(loc.sub, loc.set, loc.way, side)
                                                                     : seen;
    note_read(TID_WASH, {loc.sub, 3'd0, loc.set}, 0, seen, single, double);
  endfunction

  function automatic void note_tags(int sub, int set, inout bit single, inout bit double);
    int kind = 0;
    int seen = 0;
    for (int way = 0; way < WAYS; way++) begin
      kind = (tag_error[sub][set][way] > kind) ? tag_error[sub][set][way] : kind;
      seen = (tag_seen(sub, set, way) > seen) ? tag_seen(sub, set, way) : seen;
    end
    note_read(TID_WASH, {sub[0], 3'd0, set[11:0]}, kind, seen, single, double);
  endfunction

  // Words written while an operation's read was in flight: the read saw the
  // error the write removed. A read at stage r returns the old word when the
  // write at P11 of an operation launched d cycles earlier comes at or after
  // it, that is d < 11 - r + 1.
  localparam TAG_WINDOW = 10;
  localparam PAYLOAD_WINDOW = 7;
  localparam LOC_WINDOW = 12;

  int tag_prior[2][WASH_SETS][WAYS];
  int tag_written[2][WASH_SETS][WAYS];
  int payload_prior[2][WASH_SETS][WAYS][2];
  int payload_written[2][WASH_SETS][WAYS];
  int loc_prior[ORDERS];
  int retired_at[ORDERS];
  loc_t retired_loc[ORDERS];
  int loc_written[ORDERS];

  // Tag changes of the last cycles, for the place an order reads its payload
  // word at: the tags as left by the operations six or more slots ahead.
  localparam PAYLOAD_READ_AHEAD = 6;

  typedef struct {
    int   cycle;
    tag_t old_tag;
    int   old_error;
  } tag_change_t;

  tag_t        tag_shadow[2][WASH_SETS][WAYS];
  tag_change_t tag_changes[2][WASH_SETS][WAYS][$];

  function automatic void log_tag(int sub, int set, int way);
    while (tag_changes[sub][set][way].size() > 0 && cycle - tag_changes[sub][set][way][0].cycle > 20)
      void'(tag_changes[sub][set][way].pop_front());
    tag_changes[sub][set][way].push_back('{cycle: cycle, old_tag: tag_shadow[sub][set][way],
                                           old_error: tag_error[sub][set][way]});
    tag_shadow[sub][set][way] = tags[sub][set][way];
  endfunction

  function automatic bit find_entry_read(bit [KEY_W-1:0] key, output loc_t loc);
    for (int sub = 0; sub < 2; sub++) begin
      int set = hash_set(key, sub);
      for (int way = 0; way < WAYS; way++) begin
        tag_t tag = tags[sub][set][way];
        int   error = tag_error[sub][set][way];
        for (int i = tag_changes[sub][set][way].size() - 1; i >= 0; i--) begin
          if (cycle - tag_changes[sub][set][way][i].cycle >= PAYLOAD_READ_AHEAD)
            break;
          tag = tag_changes[sub][set][way][i].old_tag;
          error = tag_changes[sub][set][way][i].old_error;
        end
        // a tag with a double-bit error matches no key
        if (tag.valid && tag.key == key && error != 2) begin
          loc = '{sub: sub, set: set, way: way};
          return 1;
        end
      end
    end
    loc = '{default: 0};
    return 0;
  endfunction

  function automatic void wrote_tag(int sub, int set, int way);
    log_tag(sub, set, way);
    if (tag_error[sub][set][way] != 0) begin
      tag_prior[sub][set][way] = tag_error[sub][set][way];
      tag_written[sub][set][way] = cycle;
    end
    tag_error[sub][set][way] = 0;
  endfunction

  function automatic void wrote_payload(int sub, int set, int way);
    if (payload_error[sub][set][way][0] != 0 || payload_error[sub][set][way][1] != 0) begin
      payload_prior[sub][set][way] = payload_error[sub][set][way];
      payload_written[sub][set][way] = cycle;
    end
    payload_error[sub][set][way] = '{0, 0};
  endfunction

  function automatic void wrote_loc(int handle);
    if (loc_error[handle] != 0) begin
      loc_prior[handle] = loc_error[handle];
      loc_written[handle] = cycle;
    end
    loc_error[handle] = 0;
  endfunction

  function automatic int tag_seen(int sub, int set, int way);
    if (tag_error[sub][set][way] != 0 || cycle - tag_written[sub][set][way] >= TAG_WINDOW)
      return tag_error[sub][set][way];
    return tag_prior[sub][set][way];
  endfunction

  function automatic int payload_seen(int sub, int set, int way, int side);
    if (payload_error[sub][set][way][side] != 0 || cycle - payload_written[sub][set][way] >= PAYLOAD_WINDOW)
      return payload_error[sub][set][way][side];
    return payload_prior[sub][set][way][side];
  endfunction

  function automatic int loc_seen(int handle);
    if (loc_error[handle] != 0 || cycle - loc_written[handle] >= LOC_WINDOW)
      return loc_error[handle];
    return loc_prior[handle];
  endfunction

  function automatic bit crosses(bit sell, bit market, bit [62:0] price, slot_t resting);
    if (!resting.valid)
      return 0;
    if (market || resting.market)
      return 1;
    return sell ? (resting.price >= price) : (resting.price <= price);
  endfunction

  function automatic int free_handle();
    if (fresh_next < ORDERS)
      return fresh_next;
    if (recycle.size() > 0)
      return recycle[0];
    return -1;
  endfunction

  function automatic bit [31:0] take_handle();
    int handle;
    if (fresh_next < ORDERS) begin
      handle = fresh_next;
      fresh_next++;
    end else begin
      handle = recycle.pop_front();
    end
    live[handle] = 1;
    live_token[handle] = {generation[handle], handle[14:0]};
    taken_at[handle] = cycle;
    live_count++;
    live_place[handle] = live_list.size();
    live_list.push_back(handle);
    return live_token[handle];
  endfunction

  function automatic void give_handle(int handle);
    if (!live[handle])
      return;
    live[handle] = 0;
    generation[handle]++;
    live_count--;
    live_list[live_place[handle]] = live_list[live_list.size()-1];
    live_place[live_list[live_place[handle]]] = live_place[handle];
    void'(live_list.pop_back());
    recycle.push_back(handle);
  endfunction

  function automatic void model_reset();
    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < WASH_SETS; set++)
        for (int way = 0; way < WAYS; way++) begin
          tags[sub][set][way] = '{default: 0};
          tag_shadow[sub][set][way] = '{default: 0};
          tag_changes[sub][set][way].delete();
          tag_error[sub][set][way] = 0;
          payload_error[sub][set][way] = '{0, 0};
          tag_written[sub][set][way] = -100;
          payload_written[sub][set][way] = -100;
          for (int side = 0; side < 2; side++)
            for (int slot = 0; slot < SLOTS; slot++)
              slots[sub][set][way][side][slot] = '{default: 0};
        end
    for (int h = 0; h < ORDERS; h++) begin
      locs[h] = '{default: 0};
      loc_error[h] = 0;
      loc_written[h] = -100;
      retired_at[h] = -100;
      live[h] = 0;
      generation[h] = 0;
    end
    fresh_next = 0;
    recycle.delete();
    live_count = 0;
    live_list.delete();
    op_token.delete();
    reports_expected.delete();
    reports_seen.delete();
  endfunction

  // new orders and replacements
  function automatic expect_t model_order(int id, op_t op);
    expect_t        e = '{default: 0};
    bit [KEY_W-1:0] key = wash_key(op.group, op.symbol);
    bit [62:0]      price = op.market ? 63'd0 : op.price[62:0];
    bit             single = 0;
    bit             double = 0;
    bit             found;
    loc_t           loc;
    int             own = op.sell;
    int             other = !op.sell;
    bit [SLOTS-1:0] crossing = '0;
    bit             any_pending = 0;
    int             handle;

    e.order = 1;
    e.op = op;
    if (op.known && op.symbol < SYMBOLS) begin
      for (int sub = 0; sub < 2; sub++)
        note_tags(sub, hash_set(key, sub), single, double);
      // The payload word is read at the entry that the tags show after the
      // operations six or more slots ahead, and it counts what it saw there.
      // The order decides on its entry after every operation ahead. A
      // double-bit error in the tag of the entry's own way hides the key.
      begin
        loc_t read_loc;
        bit   read_found = find_entry_read(key, read_loc);
        found = find_entry(key, loc);
        if (read_found && found && read_loc == loc && tag_error[loc.sub][loc.set][loc.way] != 2)
          note_payload(loc, single, double);
        else if (read_found)
          note_payload_read(read_loc);
      end

      if (double) begin
        e.fail = 1;
        e.reason = SUR_RSN_ECC;
        e.dbe = 1;
      end else begin
        bit side_full = found;
        if (found) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            slot_t resting = slots[loc.sub][loc.set][loc.way][other][slot];
            if (!slots[loc.sub][loc.set][loc.way][own][slot].valid)
              side_full = 0;
            if (crosses(op.sell, op.market, price, resting)) begin
              crossing[slot] = 1;
              if (resting.pending)
                any_pending = 1;
            end
          end
        end
        if (!found && taken(0, hash_set(key, 0)) == WAYS && taken(1, hash_set(key, 1)) == WAYS)
          e.reason = SUR_RSN_WASH_SET_FULL;
        else if (side_full)
          e.reason = SUR_RSN_WASH_SIDE_FULL;
        else if (any_pending)
          e.reason = SUR_RSN_WASH_PENDING;
        else if (crossing != 0)
          e.reason = (op.policy == SUR_POLICY_CANCEL_OLD) ? SUR_RSN_WASH_RETRY : SUR_RSN_WASH_CROSS;
        e.fail = (e.reason != 0);
        e.cancel = (e.reason == SUR_RSN_WASH_RETRY)
                || (e.reason == SUR_RSN_WASH_CROSS && op.policy == SUR_POLICY_BOTH);
      end
    end

    // the working-order side refuses the order when no handle is free
    handle = free_handle();
    if (handle < 0)
      op.other_fail = 1;
    e.op = op;
    e.commit = !e.fail && !op.other_fail;
    e.mark = e.cancel && !op.other_fail;

    if (e.commit && op.known && op.symbol < SYMBOLS) begin
      int free_slot = -1;
      e.token = take_handle();
      op_token[id] = e.token;
      if (!found) begin
        int set0 = hash_set(key, 0);
        int set1 = hash_set(key, 1);
        loc.sub = (taken(1, set1) < taken(0, set0)) ? 1 : 0;
        loc.set = loc.sub ? set1 : set0;
        for (int way = WAYS - 1; way >= 0; way--)
          if (!tags[loc.sub][loc.set][way].valid)
            loc.way = way;
        tags[loc.sub][loc.set][loc.way] = '{valid: 1, key: key};
        wrote_tag(loc.sub, loc.set, loc.way);
        for (int side = 0; side < 2; side++)
          for (int slot = 0; slot < SLOTS; slot++)
            slots[loc.sub][loc.set][loc.way][side][slot] = '{default: 0};
      end
      for (int slot = SLOTS - 1; slot >= 0; slot--)
        if (!slots[loc.sub][loc.set][loc.way][own][slot].valid)
          free_slot = slot;
      slots[loc.sub][loc.set][loc.way][own][free_slot] =
          '{valid: 1, pending: 0, market: op.market, session: op.session, token: e.token, price: price,
            short: op.short};
      wrote_payload(loc.sub, loc.set, loc.way);
      locs[e.token[14:0]] = loc;
      wrote_loc(e.token[14:0]);
    end else if (e.commit) begin
      e.token = take_handle();
      op_token[id] = e.token;
    end

    if (e.mark) begin
      e.mask = crossing;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (crossing[slot]) begin
          slot_t resting = slots[loc.sub][loc.set][loc.way][other][slot];
          e.slots[slot*SUR_GC_W+SUR_GC_TOKEN+:SUR_TOKEN_W] = resting.token;
          e.slots[slot*SUR_GC_W+SUR_GC_SESSION+:SUR_SESSION_W] = resting.session;
          e.slots[slot*SUR_GC_W+SUR_GC_SHORT] = resting.short;
          slots[loc.sub][loc.set][loc.way][other][slot].pending = 1;
        end
      end
      wrote_payload(loc.sub, loc.set, loc.way);
    end
    return e;
  endfunction

  function automatic bit is_event(bit [SUR_OP_W-1:0] kind);
    return kind >= SUR_OP_EV_ACK && kind <= SUR_OP_EV_BAD;
  endfunction

  // closes and mark clears
  function automatic expect_t model_event(int id, op_t op);
    expect_t   e = '{default: 0};
    bit [31:0] token;
    int        handle;
    bit        single = 0;
    bit        double = 0;
    bit        gone;

    e.event_op = 1;
    if (op.target >= 0) begin
      if (op_token.exists(op.target)) begin
        token = op_token[op.target];
      end else begin
        token = 32'hFFFF_FFFF;
        op.close = 0;
        op.unmark = 0;
      end
    end else begin
      token = (op.kind == SUR_OP_EV_REPL_SET) ? op.token2 : op.token;
    end
    handle = token[14:0];

    // without a forced flag, the working-order side raises a flag only for a
    // live order of matching generation
    if (!op.force_flags && (handle >= ORDERS || !live[handle] || live_token[handle] != token)) begin
      op.close = 0;
      op.unmark = 0;
    end
    if (handle >= ORDERS) begin
      op.close = 0;
      op.unmark = 0;
    end
    if (op.kind == SUR_OP_EV_REPL_SET) begin
      op.token2 = token;
      if (op.decoy >= 0 && op_token.exists(op.decoy))
        op.token = op_token[op.decoy];
      else if (op.target >= 0)
        op.token = $urandom;
    end else begin
      op.token = token;
    end
    e.op = op;
    e.close = op.close;
    e.unmark = op.unmark;

    // An event up to five cycles behind the retire of its handle learns of
    // the zero WASH_LOC word after its payload read, and has no place. It
    // counts what it read at the place the handle held.
    gone = (handle < ORDERS) && (cycle - retired_at[handle] <= 5);
    if (op.close || op.unmark) begin
      note_read(TID_WASH_LOC, handle, loc_error[handle], loc_seen(handle), single, double);
      if (!double && !gone)
        note_payload(locs[handle], single, double);
      else if (!double)
        note_payload_read(retired_loc[handle]);
    end
    e.dbe = double;
    e.commit = op.apply && !double;

    if (e.commit && (op.close || op.unmark)) begin
      loc_t loc = locs[handle];
      bit   any_left = 0;
      for (int side = 0; side < 2 && !gone; side++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_t s = slots[loc.sub][loc.set][loc.way][side][slot];
          if (s.valid && s.token[14:0] == handle[14:0]) begin
            if (op.close)
              slots[loc.sub][loc.set][loc.way][side][slot].valid = 0;
            else
              slots[loc.sub][loc.set][loc.way][side][slot].pending = 0;
            // a mark clear of a slot that holds no mark writes nothing
            if (op.close || s.pending)
              wrote_payload(loc.sub, loc.set, loc.way);
            if (op.close && tags[loc.sub][loc.set][loc.way].valid) begin
              for (int s2 = 0; s2 < 2; s2++)
                for (int k = 0; k < SLOTS; k++)
                  if (slots[loc.sub][loc.set][loc.way][s2][k].valid)
                    any_left = 1;
              if (!any_left) begin
                tags[loc.sub][loc.set][loc.way].valid = 0;
                wrote_tag(loc.sub, loc.set, loc.way);
              end
            end
          end
        end
      end
      if (op.close) begin
        close_count++;
        if (live[handle] && live_token[handle] == token)
          give_handle(handle);
      end
    end
    return e;
  endfunction

  // WASH table reads
  function automatic expect_t model_read(op_t op);
    expect_t e = '{default: 0};
    int      sub = op.ctl_addr[15];
    int      set = op.ctl_addr[11:0];
    bit      single = 0;
    bit      double = 0;
    e.read = 1;
    e.op = op;
    e.commit = 1;
    if (set >= WASH_SETS) begin
      e.status = 4'b1000;
      return e;
    end
    status_single = 0;
    status_double = 0;
    note_tags(sub, set, single, double);
    note_payload('{sub: sub, set: set, way: op.read_way}, single, double);
    e.status = {2'b00, status_single, status_double};
    e.data_bad = double;
    e.entry_valid = tags[sub][set][op.read_way].valid;
    e.key = tags[sub][set][op.read_way].key;
    e.slot_word = slot_bits(slots[sub][set][op.read_way][op.read_sell][op.read_slot]);
    return e;
  endfunction

  // WASH clears: the named way, or every way of the set when a tag word of
  // the set holds a double-bit error.
  function automatic expect_t model_clear(op_t op);
    expect_t e = '{default: 0};
    int      sub = op.ctl_addr[15];
    int      set = op.ctl_addr[11:0];
    int      tag_kind = 0;
    int      tag_read = 0;
    bit      single = 0;
    bit      double = 0;
    e.read = 1;
    e.clear = 1;
    e.op = op;
    e.commit = 1;
    if (set >= WASH_SETS) begin
      e.status = 4'b1000;
      return e;
    end
    for (int way = 0; way < WAYS; way++) begin
      if (tag_error[sub][set][way] > tag_kind)
        tag_kind = tag_error[sub][set][way];
      if (tag_seen(sub, set, way) > tag_read)
        tag_read = tag_seen(sub, set, way);
    end
    status_single = 0;
    status_double = 0;
    note_read(TID_WASH, op.ctl_addr, tag_kind, tag_read, single, double);
    note_payload('{sub: sub, set: set, way: op.read_way}, single, double);
    e.status = {2'b00, status_single, status_double};
    for (int way = 0; way < WAYS; way++) begin
      if (way == op.read_way || tag_kind == 2) begin
        tags[sub][set][way] = '{default: 0};
        wrote_tag(sub, set, way);
        for (int side = 0; side < 2; side++)
          for (int slot = 0; slot < SLOTS; slot++)
            slots[sub][set][way][side][slot] = '{default: 0};
        wrote_payload(sub, set, way);
      end
    end
    return e;
  endfunction

  // ORDER retires: a close of the handle through its WASH_LOC word, which is
  // then written to zero. The working-order side answers the command.
  int retire_count;

  function automatic expect_t model_retire(op_t op);
    expect_t e = '{default: 0};
    int      handle;
    bit      single = 0;
    bit      double = 0;
    if (op.target >= 0)
      op.ctl_addr = op_token.exists(op.target) ? op_token[op.target][14:0] : ORDERS;
    handle = op.ctl_addr[14:0];
    e.event_op = 1;
    e.op = op;
    e.commit = 1;
    e.close = op.close;
    e.unmark = op.unmark;
    if (op.ctl_addr[15] || handle >= ORDERS)
      return e;
    retire_count++;
    status_single = 0;
    status_double = 0;
    note_read(TID_WASH_LOC, handle, loc_error[handle], loc_seen(handle), single, double);
    if (!double) begin
      loc_t loc = locs[handle];
      note_payload(loc, single, double);
      // a payload word with a double-bit error is left as it is
      for (int side = 0; side < 2 && !double; side++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_t held = slots[loc.sub][loc.set][loc.way][side][slot];
          if (held.valid && held.token[14:0] == handle[14:0]) begin
            bit any_left = 0;
            slots[loc.sub][loc.set][loc.way][side][slot].valid = 0;
            wrote_payload(loc.sub, loc.set, loc.way);
            for (int s2 = 0; s2 < 2; s2++)
              for (int k = 0; k < SLOTS; k++)
                if (slots[loc.sub][loc.set][loc.way][s2][k].valid)
                  any_left = 1;
            if (!any_left && tags[loc.sub][loc.set][loc.way].valid) begin
              tags[loc.sub][loc.set][loc.way].valid = 0;
              wrote_tag(loc.sub, loc.set, loc.way);
            end
          end
        end
      end
    end
    e.status = {2'b00, status_single, status_double};
    retired_loc[handle] = locs[handle];
    locs[handle] = '{default: 0};
    wrote_loc(handle);
    retired_at[handle] = cycle;
    // the bench hands the handle out again, which the unit does not mind
    give_handle(handle);
    return e;
  endfunction

  function automatic expect_t model(int id, op_t op);
    expect_t e = '{default: 0};
    e.op = op;
    case (op.kind)
      SUR_OP_NEW, SUR_OP_REPLACE: e = model_order(id, op);
      SUR_OP_CANCEL: e.commit = !op.other_fail;
      SUR_OP_CTL_WASH_READ: e = model_read(op);
      SUR_OP_CTL_CLEAR: e = model_clear(op);
      SUR_OP_CTL_ORDER_RETIRE: e = model_retire(op);
      default: begin
        if (is_event(op.kind))
          e = model_event(id, op);
      end
    endcase
    return e;
  endfunction

  // ---------------------------------------------------------------------
  // stimulus
  // ---------------------------------------------------------------------

  op_t directed[$];
  int  random_left;

  task automatic error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS)
      $fatal(1, "too many errors");
  endtask

  function automatic op_t blank();
    op_t op = '{default: 0};
    op.kind = SUR_OP_NONE;
    op.target = -1;
    op.decoy = -1;
    op.known = 1;
    op.apply = 1;
    return op;
  endfunction

  function automatic op_t make_order(bit [11:0] group, bit [15:0] symbol, bit sell, int ticks,
                                     bit [1:0] policy);
    op_t op = blank();
    op.kind = SUR_OP_NEW;
    op.session = $urandom % SUR_SESSIONS;
    op.group = group;
    op.symbol = symbol;
    op.sell = sell;
    op.market = (ticks == 0);
    op.price = (ticks == 0) ? 64'd0 : 64'd10000 * ticks;
    op.policy = policy;
    return op;
  endfunction

  function automatic op_t make_event(bit [SUR_OP_W-1:0] kind, int target, bit close, bit unmark);
    op_t op = blank();
    op.kind = kind;
    op.session = $urandom % SUR_SESSIONS;
    op.target = target;
    op.close = close;
    op.unmark = unmark;
    return op;
  endfunction

  function automatic op_t make_close(int target);
    return make_event(SUR_OP_EV_CANCEL_ACK, target, 1, 0);
  endfunction

  function automatic op_t make_unmark(int target);
    return make_event(SUR_OP_EV_CANCEL_REJ, target, 0, 1);
  endfunction

  function automatic op_t make_read(int sub, int set, int way, bit sell, int slot);
    op_t op = blank();
    op.kind = SUR_OP_CTL_WASH_READ;
    op.ctl_addr = {sub[0], 3'd0, set[11:0]};
    op.read_way = way;
    op.read_sell = sell;
    op.read_slot = slot;
    return op;
  endfunction

  function automatic op_t make_clear(int sub, int set, int way);
    op_t op = make_read(sub, set, way, $urandom % 2, $urandom % SLOTS);
    op.kind = SUR_OP_CTL_CLEAR;
    return op;
  endfunction

  // The working-order side may or may not flag a retire as a close at P10,
  // and the unit must not care.
  function automatic op_t make_retire(int handle);
    op_t op = blank();
    op.kind = SUR_OP_CTL_ORDER_RETIRE;
    op.ctl_addr = handle;
    op.close = $urandom % 2;
    op.unmark = !op.close && ($urandom % 2);
    return op;
  endfunction

  // the handle of the order launched as target, found when the retire launches
  function automatic op_t retire_of(int target);
    op_t op = make_retire(0);
    op.target = target;
    return op;
  endfunction

  // every slot of both sides of the entry of a key, and its tag
  task automatic read_entry(bit [11:0] group, bit [15:0] symbol);
    loc_t loc;
    wait_idle();
    if (!find_entry(wash_key(group, symbol), loc))
      return;
    for (int side = 0; side < 2; side++)
      for (int slot = 0; slot < SLOTS; slot++)
        push(make_read(loc.sub, loc.set, loc.way, side, slot));
  endtask

  // Directed operations get the index they will have in launch order, so
  // that events can name the order they act on.
  int pushed;

  function automatic int push(op_t op);
    directed.push_back(op);
    pushed++;
    return launched + directed.size() - 1;
  endfunction

  task automatic wait_idle();
    wait (directed.size() == 0 && random_left == 0);
    repeat (16) @(posedge clk);
  endtask

  // Waits for the pipeline to drain, then compares the ECC reports.
  task automatic settle();
    wait_idle();
    repeat (40) @(posedge clk);
    check_reports();
  endtask

  bit skip_reports;

  task automatic check_reports();
    if (skip_reports)
      return;
    foreach (reports_expected[k])
      if (!reports_seen.exists(k) || reports_seen[k] != reports_expected[k])
        error($sformatf("ECC report table %0d address %04h double %0d: %0d expected, %0d seen", k[19:16],
                        k[15:0], k[20], reports_expected[k], reports_seen.exists(k) ? reports_seen[k] : 0));
    foreach (reports_seen[k])
      if (!reports_expected.exists(k))
        error($sformatf("ECC report table %0d address %04h double %0d: %0d seen, none expected", k[19:16],
                        k[15:0], k[20], reports_seen[k]));
  endtask

  // random mix knobs
  int        groups = 2;
  int        symbols = 2;
  int        group_base = 0;
  int        symbol_base = 0;
  int        price_low = 990;
  int        price_span = 20;
  int        order_weight = 50;
  int        market_weight = 8;
  int        other_fail_weight = 10;
  int        close_weight = 25;
  int        unmark_weight = 10;
  int        read_weight = 10;
  int        clear_weight = 0;
  int        retire_weight = 0;
  bit [1:0]  group_policy[4096];
  bit [3:0]  group_session[4096];

  function automatic op_t random_order();
    int  group = group_base + $urandom % groups;
    int  symbol = symbol_base + $urandom % symbols;
    bit  sell = $urandom % 2;
    int  ticks = ($urandom % 100 < market_weight) ? 0
               : price_low + $urandom % price_span + (sell ? price_span / 4 : 0);
    op_t op = make_order(group, symbol, sell, ticks, group_policy[group]);
    op.kind = ($urandom % 4 == 0) ? SUR_OP_REPLACE : SUR_OP_NEW;
    op.short = sell && ($urandom % 3 == 0);
    op.other_fail = ($urandom % 100 < other_fail_weight);
    if ($urandom % 200 == 0) begin
      op.known = 0;
      op.other_fail = 1;
    end
    if ($urandom % 200 == 0 && SYMBOLS < 16384)
      op.symbol = SYMBOLS + $urandom % 4;
    if (op.symbol >= SYMBOLS)
      op.other_fail = 1;
    if ($urandom % 100 == 0)
      group_policy[group] = $urandom;
    return op;
  endfunction

  function automatic int pick_live();
    if (live_list.size() == 0)
      return -1;
    return live_list[$urandom % live_list.size()];
  endfunction

  // With fresh_guard, no event names a handle whose order is still in the
  // pipeline, which no exchange can do (Requests that meet, case 25).
  bit fresh_guard;

  function automatic op_t random_event();
    op_t op = blank();
    int  handle = pick_live();
    int  roll = $urandom % 100;
    op.session = $urandom % SUR_SESSIONS;
    if (fresh_guard && handle >= 0 && cycle - taken_at[handle] <= DEPTH)
      handle = -1;
    if (handle < 0 || roll >= close_weight + unmark_weight + 30) begin
      case ($urandom % 4)
        0: op.kind = SUR_OP_EV_REF_PRICE;
        1: op.kind = SUR_OP_EV_BAD;
        2: op.kind = SUR_OP_BAD;
        default: op.kind = SUR_OP_CANCEL;
      endcase
      op.token = $urandom;
      return op;
    end
    op.token = live_token[handle];
    if (roll < close_weight) begin
      case ($urandom % 6)
        0: op.kind = SUR_OP_EV_CANCEL_ACK;
        1: op.kind = SUR_OP_EV_FILL;
        2: op.kind = SUR_OP_EV_EXCH_REJECT;
        3: op.kind = SUR_OP_EV_UNSOL_CANCEL;
        4: op.kind = SUR_OP_EV_REPL_CLOSE;
        default: op.kind = SUR_OP_EV_REPL_SET;
      endcase
      op.close = 1;
      if (op.kind == SUR_OP_EV_REPL_SET) begin
        int other = pick_live();
        op.token2 = op.token;
        op.token = (other >= 0) ? live_token[other] : $urandom;
      end
    end else if (roll < close_weight + unmark_weight) begin
      op.kind = SUR_OP_EV_CANCEL_REJ;
      op.unmark = 1;
    end else begin
      op.kind = ($urandom % 2) ? SUR_OP_EV_ACK : SUR_OP_EV_FILL;
    end
    op.apply = ($urandom % 100 < 92);
    return op;
  endfunction

  function automatic op_t random_read();
    int set = $urandom % WASH_SETS;
    if (WASH_SETS < 4096 && $urandom % 20 == 0)
      set = WASH_SETS + $urandom % (4096 - WASH_SETS);
    return make_read($urandom % 2, set, $urandom % WAYS, $urandom % 2, $urandom % SLOTS);
  endfunction

  function automatic op_t random_op(bit order_allowed);
    int  roll = $urandom % 100;
    op_t op;
    if (order_allowed && roll < order_weight)
      return random_order();
    if ($urandom % 100 < clear_weight) begin
      op = random_read();
      op.kind = SUR_OP_CTL_CLEAR;
      return op;
    end
    if ($urandom % 100 < retire_weight) begin
      int handle = pick_live();
      if (handle < 0 || $urandom % 8 == 0)
        handle = $urandom % (ORDERS + 16);
      return make_retire(handle);
    end
    if ($urandom % 100 < read_weight)
      return random_read();
    if ($urandom % 8 == 0)
      return blank();
    op = random_event();
    if (is_order_kind(op.kind) && !order_allowed)
      op.kind = SUR_OP_EV_REF_PRICE;
    return op;
  endfunction

  // ---------------------------------------------------------------------
  // launch bus, neighbours and checks, one cycle at a time
  // ---------------------------------------------------------------------

  task automatic drive_launch(op_t op);
    bit [SUR_DESC_KEEP_W-1:0] desc = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                      $urandom, $urandom, $urandom, $urandom};
    bit [SUR_CTL_DATA_W-1:0]  data = '0;
    if (op.kind == SUR_OP_NEW || op.kind == SUR_OP_REPLACE || op.kind == SUR_OP_CANCEL) begin
      desc[SUR_D_MSG+:8] = (op.kind == SUR_OP_NEW) ? SUR_MSG_NEW
                         : (op.kind == SUR_OP_CANCEL) ? SUR_MSG_CANCEL : SUR_MSG_REPLACE;
      desc[SUR_D_SIDE+:8] = !op.sell ? SUR_SIDE_BUY : op.short ? SUR_SIDE_SHORT : SUR_SIDE_SELL;
      desc[SUR_D_ORD_TYPE+:8] = op.market ? SUR_ORD_MARKET : SUR_ORD_LIMIT;
      desc[SUR_D_SYMBOL+:16] = op.symbol;
      desc[SUR_D_QTY+:32] = 100;
      desc[SUR_D_PRICE+:64] = op.market ? 64'd0 : op.price;
    end else if (is_event(op.kind)) begin
      desc[SUR_E_TYPE+:8] = $urandom % 10;
      desc[SUR_E_SESSION+:8] = op.session;
      // the launch bus carries the token an operation acts on first, so the
      // second operation of a replace ack has its two tokens swapped
      desc[SUR_E_TOKEN+:32] = op.token;
      if (op.kind == SUR_OP_EV_REPL_SET) begin
        desc[SUR_E_TOKEN+:32]  = op.token2;
        desc[SUR_E_TOKEN2+:32] = op.token;
      end
    end
    data[SUR_WR_SEL_WAY+:3] = op.read_way;
    data[SUR_WR_SEL_SIDE] = op.read_sell;
    data[SUR_WR_SEL_SLOT+:4] = op.read_slot;
    op_valid_p0 <= (op.kind != SUR_OP_NONE);
    op_kind_p0 <= op.kind;
    op_reason_p0 <= (op.kind == SUR_OP_BAD) ? SUR_RSN_CRC : SUR_RSN_NONE;
    op_session_p0 <= op.session;
    op_desc_p0 <= desc;
    if (op.kind == SUR_OP_CTL_WASH_READ || op.kind == SUR_OP_CTL_CLEAR) begin
      ctl_addr_p0 <= op.ctl_addr;
      ctl_data_p0 <= {{(SUR_CTL_DATA_W - 32) {1'b1}}, 24'($urandom), data[7:0]};
    end else if (op.kind == SUR_OP_CTL_ORDER_RETIRE) begin
      ctl_addr_p0 <= op.ctl_addr;
      ctl_data_p0 <= {16{$urandom}};
    end else begin
      ctl_addr_p0 <= 16'($urandom);
      ctl_data_p0 <= {16{$urandom}};
    end
    // a clear of another table leaves the unit alone, which the model knows
    // nothing about, so only WASH clears are launched
    ctl_table_p0 <= (op.kind == SUR_OP_CTL_CLEAR) ? SUR_TID_WASH : 4'($urandom);
  endtask

  function automatic bit is_wash_order(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_REPLACE;
  endfunction

  function automatic bit is_order_kind(bit [SUR_OP_W-1:0] kind);
    return kind == SUR_OP_NEW || kind == SUR_OP_REPLACE || kind == SUR_OP_CANCEL || kind == SUR_OP_BAD;
  endfunction

  // what the unit gave each operation, for the directed checks
  bit [7:0] reason_of[int];
  bit       dbe_of[int];
  bit [3:0] status_of[int];
  int       launch_cycle[int];

  task automatic check_p10(int id);
    expect_t e = expects[id];
    string   what = $sformatf("op %0d kind %0d", id, e.op.kind);
    reason_of[id] = wsh_fail_p10 ? wsh_reason_p10 : 8'h00;
    dbe_of[id] = wsh_dbe_p10;
    if (e.order) begin
      if (wsh_fail_p10 !== e.fail || (e.fail && wsh_reason_p10 !== e.reason))
        error($sformatf("%s: fail %0b reason %02h, expected %0b %02h", what, wsh_fail_p10, wsh_reason_p10,
                        e.fail, e.reason));
      if (wsh_dbe_p10 !== e.dbe)
        error($sformatf("%s: dbe %0b, expected %0b", what, wsh_dbe_p10, e.dbe));
      if (wsh_cancel_p10 !== e.cancel)
        error($sformatf("%s: cancel %0b, expected %0b", what, wsh_cancel_p10, e.cancel));
      reason_seen[e.reason]++;
      order_count++;
    end else if (e.event_op) begin
      if (wsh_dbe_p10 !== e.dbe)
        error($sformatf("%s: dbe %0b, expected %0b", what, wsh_dbe_p10, e.dbe));
      if (wsh_cancel_p10 !== 1'b0)
        error($sformatf("%s: cancel on an event", what));
    end else if (!e.read) begin
      if (wsh_fail_p10 !== 1'b0 || wsh_dbe_p10 !== 1'b0 || wsh_cancel_p10 !== 1'b0)
        error($sformatf("%s: fail %0b dbe %0b cancel %0b on an operation without wash check", what,
                        wsh_fail_p10, wsh_dbe_p10, wsh_cancel_p10));
    end
  endtask

  task automatic check_p11(int id, bit marked);
    expect_t e = expects[id];
    string   what = $sformatf("op %0d kind %0d", id, e.op.kind);
    status_of[id] = wsh_ctl_status;
    if (wsh_ctl_done !== e.read)
      error($sformatf("%s: ctl_done %0b, expected %0b", what, wsh_ctl_done, e.read));
    if (e.read) begin
      bit [SUR_CTL_DATA_W-1:0] data = wsh_ctl_rdata;
      if (wsh_ctl_status !== e.status)
        error($sformatf("%s: WASH %s %04h status %04b, expected %04b", what, e.clear ? "clear" : "read",
                        e.op.ctl_addr, wsh_ctl_status, e.status));
      if (!e.clear && !e.status[3] && !e.data_bad) begin
        if (data[SUR_WR_VALID] !== e.entry_valid)
          error($sformatf("%s: WASH read %04h way %0d entry valid %0b, expected %0b", what, e.op.ctl_addr,
                          e.op.read_way, data[SUR_WR_VALID], e.entry_valid));
        if (e.entry_valid && data[SUR_WR_KEY+:KEY_W] !== e.key)
          error($sformatf("%s: WASH read %04h way %0d key %07h, expected %07h", what, e.op.ctl_addr,
                          e.op.read_way, data[SUR_WR_KEY+:KEY_W], e.key));
        if (e.entry_valid && data[SUR_WR_SLOT+SUR_WS_VALID] !== e.slot_word[SUR_WS_VALID])
          error($sformatf("%s: WASH read %04h way %0d side %0d slot %0d valid %0b, expected %0b", what,
                          e.op.ctl_addr, e.op.read_way, e.op.read_sell, e.op.read_slot,
                          data[SUR_WR_SLOT+SUR_WS_VALID], e.slot_word[SUR_WS_VALID]));
        else if (e.entry_valid && e.slot_word[SUR_WS_VALID] && data[SUR_WR_SLOT+:SUR_WS_W] !== e.slot_word)
          error($sformatf("%s: WASH read %04h way %0d side %0d slot %0d: %h, expected %h", what,
                          e.op.ctl_addr, e.op.read_way, e.op.read_sell, e.op.read_slot,
                          data[SUR_WR_SLOT+:SUR_WS_W], e.slot_word));
        if (data[SUR_WR_SLOT-1:SUR_WR_VALID+1] !== '0 || data[SUR_CTL_DATA_W-1:SUR_WR_SLOT+SUR_WS_W] !== '0)
          error($sformatf("%s: WASH read %04h: unused bits not zero", what, e.op.ctl_addr));
      end
    end
    // sur_wot answers a retire, and sur_csr takes the error bits from here.
    // They are not compared while errors go in that the model does not know.
    if (e.op.kind == SUR_OP_CTL_ORDER_RETIRE && !skip_reports && wsh_ctl_status[1:0] !== e.status[1:0])
      error($sformatf("%s: retire of handle %04h status %02b, expected %02b", what, e.op.ctl_addr,
                      wsh_ctl_status[1:0], e.status[1:0]));
    if (marked) begin
      if (wsh_cancel_mask_p11 !== e.mask)
        error($sformatf("%s: cancel mask %04h, expected %04h", what, wsh_cancel_mask_p11, e.mask));
      for (int slot = 0; slot < SLOTS; slot++)
        if (e.mask[slot] && wsh_cancel_slots_p11[slot*SUR_GC_W+:SUR_GC_W] !== e.slots[slot*SUR_GC_W+:SUR_GC_W])
          error($sformatf("%s: gate cancel slot %0d %h, expected %h", what, slot,
                          wsh_cancel_slots_p11[slot*SUR_GC_W+:SUR_GC_W], e.slots[slot*SUR_GC_W+:SUR_GC_W]));
    end
  endtask

  bit mark_driven;

  function automatic bit launch_allowed();
    return !in_reset && wsh_init_done && !wsh_stall;
  endfunction

  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      bit    next_mark;
      op_t   op;
      int    id;
      bit    have;
      cycle++;

      // checks of the cycle that ends here
      if (stage[10] >= 0)
        check_p10(stage[10]);
      else if (wsh_fail_p10 !== 1'b0 || wsh_cancel_p10 !== 1'b0)
        error("fail or cancel at P10 without an operation");
      if (stage[11] >= 0)
        check_p11(stage[11], mark_driven);
      else if (wsh_ctl_done !== 1'b0)
        error("ctl_done without an operation at P11");
      if (wsh_ecc_valid === 1'b1)
        reports_seen[{wsh_ecc_double, wsh_ecc_table, wsh_ecc_addr}]++;
      if (wsh_stall === 1'b1)
        stall_cycles++;

      // the verdict unit registers the mark from the cancel flag
      next_mark = 0;
      if (stage[10] >= 0 && expects[stage[10]].order)
        next_mark = wsh_cancel_p10 && !expects[stage[10]].op.other_fail;

      for (int s = DEPTH - 1; s > 0; s--)
        stage[s] = stage[s-1];
      stage[0] = -1;

      // launch
      have = 0;
      if (launch_allowed()) begin
        bit order_allowed;
        order_allowed = (cycle - last_order_cycle >= 2);
        if (directed.size() > 0) begin
          if (!is_order_kind(directed[0].kind) || order_allowed) begin
            op = directed.pop_front();
            have = 1;
          end
        end else if (random_left > 0) begin
          op = random_op(order_allowed);
          random_left--;
          have = 1;
        end
      end
      if (have) begin
        id = expects.size();
        if (is_order_kind(op.kind))
          last_order_cycle = cycle;
        expects.push_back(model(id, op));
        launch_cycle[id] = cycle;
        stage[0] = id;
        launched++;
        drive_launch(expects[id].op);
      end else begin
        drive_launch(blank());
      end

      // neighbours: group at P2, policy at P5, event flags at P10, commit at P11
      if (stage[2] >= 0 && expects[stage[2]].order) begin
        map_group_p2 <= expects[stage[2]].op.group;
        map_group_known_p2 <= expects[stage[2]].op.known;
      end else begin
        map_group_p2 <= $urandom;
        map_group_known_p2 <= $urandom;
      end
      if (stage[5] >= 0 && expects[stage[5]].order)
        map_policy_p5 <= expects[stage[5]].op.policy;
      else
        map_policy_p5 <= $urandom;
      wot_close_p10 <= (stage[10] >= 0) && expects[stage[10]].close;
      wot_unmark_p10 <= (stage[10] >= 0) && expects[stage[10]].unmark;
      vdt_commit_p11 <= (stage[11] >= 0) && expects[stage[11]].commit;
      vdt_mark_p11 <= next_mark;
      mark_driven = next_mark;
      if (next_mark)
        mark_count++;
      if (stage[11] >= 0 && expects[stage[11]].commit && expects[stage[11]].order)
        wot_token_p11 <= expects[stage[11]].token;
      else
        wot_token_p11 <= $urandom;
    end
  end

  // ---------------------------------------------------------------------
  // reset and error injection
  // ---------------------------------------------------------------------

  task automatic clear_pipeline();
    for (int s = 0; s < DEPTH; s++)
      stage[s] = -1;
    mark_driven = 0;
    op_valid_p0 <= 1'b0;
    op_kind_p0 <= SUR_OP_NONE;
    wot_close_p10 <= 1'b0;
    wot_unmark_p10 <= 1'b0;
    vdt_commit_p11 <= 1'b0;
    vdt_mark_p11 <= 1'b0;
  endtask

  task automatic do_reset(int low_cycles);
    in_reset = 1;
    #1 rst_n = 1'b0;
    clear_pipeline();
    repeat (low_cycles) @(posedge clk);
    model_reset();
    #1 rst_n = 1'b1;
    wait (wsh_init_done === 1'b1);
    @(posedge clk);
    in_reset = 0;
  endtask

`include "wsh_mem_paths.svh"

  // ---------------------------------------------------------------------
  // keys chosen for their sets
  // ---------------------------------------------------------------------

  // A key whose candidate sets are set0 and, when set1 is 0 or more, set1.
  // Groups and symbols already used are skipped. The hash is linear, so a
  // random key is moved onto the sets by adding the combination of group and
  // symbol bits whose hash is the difference. Only symbol bits below the
  // largest power of two within SYMBOLS are used, to keep the symbol in range.
  localparam SYMBOL_BITS = $clog2(SYMBOLS + 1) - 1;

  bit used_key[bit [KEY_W-1:0]];

  function automatic bit [31:0] set_pair(bit [KEY_W-1:0] key);
    return {16'(hash_set(key, 1)), 16'(hash_set(key, 0))};
  endfunction

  function automatic bit move_to_sets(inout bit [KEY_W-1:0] key, input bit [31:0] target, input bit [31:0] mask);
    bit [31:0]      rows[$];
    bit [KEY_W-1:0] combos[$];
    int             pivots[$];
    bit [31:0]      rest;
    bit [KEY_W-1:0] change = '0;

    // basis of the hashes of single key bits, in echelon form
    for (int b = 0; b < KEY_W; b++) begin
      bit [31:0]      row;
      bit [KEY_W-1:0] combo = '0;
      if (b >= SYMBOL_BITS && b < SUR_SYM_W)
        continue;
      combo[b] = 1'b1;
      row = set_pair(combo) & mask;
      foreach (rows[i])
        if (row[pivots[i]]) begin
          row ^= rows[i];
          combo ^= combos[i];
        end
      if (row != 0) begin
        for (int p = 0; p < 32; p++)
          if (row[p]) begin
            pivots.push_back(p);
            break;
          end
        rows.push_back(row);
        combos.push_back(combo);
      end
    end

    rest = (set_pair(key) ^ target) & mask;
    foreach (rows[i])
      if (rest[pivots[i]]) begin
        rest ^= rows[i];
        change ^= combos[i];
      end
    if (rest != 0)
      return 0;
    key ^= change;
    return 1;
  endfunction

  function automatic bit [KEY_W-1:0] key_on_sets(bit [31:0] target, bit [31:0] mask);
    for (int tries = 0; tries < 1000; tries++) begin
      bit [11:0]      group = $urandom;
      bit [15:0]      symbol = $urandom % (1 << SYMBOL_BITS);
      bit [KEY_W-1:0] key = wash_key(group, symbol);
      if (!move_to_sets(key, target, mask))
        break;
      if (!used_key.exists(key)) begin
        used_key[key] = 1;
        return key;
      end
    end
    $fatal(1, "no key found for sets %03h and %03h of mask %08h", target[15:0], target[31:16], mask);
  endfunction

  function automatic bit [KEY_W-1:0] key_in_sets(int set0, int set1);
    bit [31:0] target = {16'(set1), 16'(set0)};
    bit [31:0] mask = {(set1 < 0) ? 16'h0 : 16'((1 << SET_W) - 1), 16'((1 << SET_W) - 1)};
    return key_on_sets(target, mask);
  endfunction

  function automatic bit [KEY_W-1:0] key_in_set_of(int sub, int set);
    bit [31:0] mask = 32'((1 << SET_W) - 1) << (16 * sub);
    return key_on_sets(32'(set) << (16 * sub), mask);
  endfunction

  function automatic op_t order_on_key(bit [KEY_W-1:0] key, bit sell, int ticks, bit [1:0] policy);
    return make_order(key[KEY_W-1:SUR_SYM_W], key[SUR_SYM_W-1:0], sell, ticks, policy);
  endfunction

  // ---------------------------------------------------------------------
  // scenarios
  // ---------------------------------------------------------------------

  // 16 prices on each side of one entry, then the 17th, then a crossing
  // order while the side is full, then room again after a close
  task automatic scenario_side_full();
    int buys[SLOTS];
    int sells[SLOTS];
    for (int i = 0; i < SLOTS; i++)
      buys[i] = push(make_order(12'd9, 16'd7, 0, 900 + i, SUR_POLICY_CANCEL_OLD));
    void'(push(make_order(12'd9, 16'd7, 0, 950, SUR_POLICY_CANCEL_OLD)));
    for (int i = 0; i < SLOTS; i++)
      sells[i] = push(make_order(12'd9, 16'd7, 1, 1000 + i, SUR_POLICY_CANCEL_OLD));
    void'(push(make_order(12'd9, 16'd7, 1, 1100, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(12'd9, 16'd7, 1, 800, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(12'd9, 16'd7, 0, 0, SUR_POLICY_BOTH)));
    read_entry(12'd9, 16'd7);
    void'(push(make_close(buys[5])));
    void'(push(make_order(12'd9, 16'd7, 0, 950, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(12'd9, 16'd7, 0, 951, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_close(sells[0])));
    void'(push(make_close(sells[15])));
    void'(push(make_order(12'd9, 16'd7, 1, 1200, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(12'd9, 16'd7, 1, 1201, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(12'd9, 16'd7, 1, 1202, SUR_POLICY_CANCEL_OLD)));
    read_entry(12'd9, 16'd7);
    settle();
  endtask

  // both candidate sets of many keys fill up, keys that share one set only
  // go to their other set, and a removed entry makes room again
  task automatic scenario_set_full();
    bit [KEY_W-1:0] keys[$];
    int             first_order[$];
    int             set0;
    int             set1;
    // not every pair of sets has a key, so the pair comes from a key
    keys.push_back(key_in_set_of(0, $urandom % WASH_SETS));
    set0 = hash_set(keys[0], 0);
    set1 = hash_set(keys[0], 1);
    for (int i = 1; i < 2 * WAYS; i++)
      keys.push_back(key_in_sets(set0, set1));
    foreach (keys[i])
      first_order.push_back(push(order_on_key(keys[i], i % 2, 1000, SUR_POLICY_REJECT_NEW)));
    // both sets full: a new key fails, existing keys still take slots
    void'(push(order_on_key(key_in_sets(set0, set1), 0, 1000, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(keys[3], 1, 1100, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(keys[4], 0, 900, SUR_POLICY_REJECT_NEW)));
    // a key sharing set0 only
    for (int i = 0; i < 4; i++)
      void'(push(order_on_key(key_in_sets(set0, -1), i % 2, 1000, SUR_POLICY_REJECT_NEW)));
    for (int way = 0; way < WAYS; way++) begin
      void'(push(make_read(0, set0, way, 0, 0)));
      void'(push(make_read(1, set1, way, 1, 0)));
    end
    settle();
    // remove the entry of key 5 (one order) and place a new key
    void'(push(make_close(first_order[5])));
    void'(push(order_on_key(key_in_sets(set0, set1), 1, 1000, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(key_in_sets(set0, set1), 1, 1000, SUR_POLICY_REJECT_NEW)));
    for (int way = 0; way < WAYS; way++) begin
      void'(push(make_read(0, set0, way, 0, 0)));
      void'(push(make_read(1, set1, way, 0, 0)));
    end
    settle();
    // as many keys as ways, one operation per cycle
    groups = 4;
    symbols = 4;
    random_left = 3000;
    settle();
    groups = 64;
    symbols = 16;
    close_weight = 20;
    random_left = 6000;
    settle();
  endtask

  // one group and symbol, an order every other cycle, events between
  task automatic scenario_same_key();
    groups = 1;
    symbols = 1;
    group_base = 5;
    symbol_base = 3;
    order_weight = 100;
    close_weight = 55;
    unmark_weight = 25;
    read_weight = 8;
    market_weight = 5;
    for (int g = 0; g < 4096; g++)
      group_policy[g] = SUR_POLICY_CANCEL_OLD;
    random_left = 6000;
    settle();
    group_policy[5] = SUR_POLICY_BOTH;
    random_left = 3000;
    settle();
    group_policy[5] = SUR_POLICY_REJECT_NEW;
    random_left = 3000;
    settle();
  endtask

  // crossing exactly at equal prices, both ways
  task automatic scenario_equal_price();
    for (int policy = 0; policy < 4; policy++) begin
      bit [11:0] group = 100 + policy;
      int        buy = push(make_order(group, 16'd1, 0, 1000, policy));
      void'(push(make_order(group, 16'd1, 1, 1001, policy)));
      void'(push(make_order(group, 16'd1, 1, 1000, policy)));
      void'(push(make_order(group, 16'd1, 1, 999, policy)));
      void'(push(make_order(group, 16'd2, 1, 1000, policy)));
      void'(push(make_order(group + 50, 16'd1, 1, 1000, policy)));
      settle();
      void'(push(make_close(buy)));
      void'(push(make_order(group, 16'd1, 1, 1000, policy)));
      void'(push(make_order(group, 16'd1, 0, 1000, policy)));
      void'(push(make_order(group, 16'd1, 0, 999, policy)));
      void'(push(make_order(group, 16'd1, 0, 1001, policy)));
      read_entry(group, 16'd1);
      settle();
    end
  endtask

  // market orders crossing resting limits, and resting market orders
  task automatic scenario_market();
    for (int policy = 0; policy < 3; policy++) begin
      bit [11:0] group = 200 + policy;
      int        sell_low = push(make_order(group, 16'd4, 1, 100, policy));
      int        sell_high = push(make_order(group, 16'd4, 1, 100000, policy));
      int        market_buy;
      void'(push(make_order(group, 16'd4, 0, 0, policy)));
      void'(push(make_close(sell_low)));
      void'(push(make_close(sell_high)));
      market_buy = push(make_order(group, 16'd4, 0, 0, policy));
      void'(push(make_order(group, 16'd4, 1, 1, policy)));
      void'(push(make_order(group, 16'd4, 1, 1000000, policy)));
      void'(push(make_order(group, 16'd4, 1, 0, policy)));
      void'(push(make_order(group, 16'd4, 0, 0, policy)));
      read_entry(group, 16'd4);
      settle();
      void'(push(make_close(market_buy)));
      void'(push(make_unmark(market_buy)));
      void'(push(make_order(group, 16'd4, 1, 0, policy)));
      void'(push(make_order(group, 16'd4, 0, 5, policy)));
      read_entry(group, 16'd4);
      settle();
    end
  endtask

  // every policy and value 3, with and without another unit failing
  task automatic scenario_policy();
    for (int policy = 0; policy < 4; policy++) begin
      for (int other = 0; other < 2; other++) begin
        bit [11:0] group = 300 + policy * 2 + other;
        op_t       probe;
        for (int i = 0; i < 5; i++)
          void'(push(make_order(group, 16'd9, 1, 1000 + i * 10, policy)));
        void'(push(make_order(group, 16'd9, 0, 900, policy)));
        probe = make_order(group, 16'd9, 0, 1025, policy);
        probe.other_fail = other;
        void'(push(probe));
        probe = make_order(group, 16'd9, 0, 1030, policy);
        void'(push(probe));
        read_entry(group, 16'd9);
        settle();
      end
    end
  endtask

  // short sales rest on the sell side with the short bit, which their slots,
  // gate cancels and WASH reads carry
  task automatic scenario_short();
    for (int policy = 0; policy < 3; policy++) begin
      bit [11:0] group = 400 + policy;
      op_t       order;
      order = make_order(group, 16'd5, 1, 1000, policy);
      order.short = 1;
      void'(push(order));
      void'(push(make_order(group, 16'd5, 1, 1010, policy)));
      void'(push(make_order(group, 16'd5, 0, 1020, policy)));
      read_entry(group, 16'd5);
      settle();
      void'(push(make_order(group, 16'd6, 0, 1000, policy)));
      order = make_order(group, 16'd6, 1, 990, policy);
      order.short = 1;
      order.other_fail = 1;
      void'(push(order));
      order.other_fail = 0;
      void'(push(order));
      order = make_order(group, 16'd6, 1, 1010, policy);
      order.short = 1;
      void'(push(order));
      read_entry(group, 16'd6);
      settle();
    end
  endtask

  // pending marks: no new cancels while a crossing slot is marked, also
  // for the crossing slots that are not marked, and a rejected gate cancel
  // clears the mark
  task automatic scenario_pending();
    bit [11:0] group = 400;
    int        sells[4];
    for (int i = 0; i < 4; i++)
      sells[i] = push(make_order(group, 16'd2, 1, 1000 + i * 10, SUR_POLICY_CANCEL_OLD));
    void'(push(make_order(group, 16'd2, 0, 1005, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(group, 16'd2, 0, 1005, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(group, 16'd2, 0, 1035, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(group, 16'd2, 0, 0, SUR_POLICY_BOTH)));
    void'(push(make_order(group, 16'd2, 0, 999, SUR_POLICY_CANCEL_OLD)));
    read_entry(group, 16'd2);
    void'(push(make_unmark(sells[0])));
    void'(push(make_order(group, 16'd2, 0, 1005, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_order(group, 16'd2, 0, 1025, SUR_POLICY_BOTH)));
    void'(push(make_close(sells[0])));
    void'(push(make_order(group, 16'd2, 0, 1005, SUR_POLICY_CANCEL_OLD)));
    void'(push(make_unmark(sells[1])));
    void'(push(make_unmark(sells[2])));
    void'(push(make_order(group, 16'd2, 0, 1025, SUR_POLICY_REJECT_NEW)));
    void'(push(make_order(group, 16'd2, 0, 1025, SUR_POLICY_BOTH)));
    read_entry(group, 16'd2);
    settle();
    // two crossing orders in consecutive order slots see each other's marks
    for (int gap = 2; gap <= 12; gap++) begin
      bit [11:0] g = 410 + gap;
      int        sell = push(make_order(g, 16'd2, 1, 1000, SUR_POLICY_CANCEL_OLD));
      void'(push(make_order(g, 16'd2, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      for (int i = 2; i < gap; i++)
        void'(push(blank()));
      void'(push(make_order(g, 16'd2, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      for (int i = 0; i < gap; i++)
        void'(push(blank()));
      void'(push(make_unmark(sell)));
      void'(push(make_order(g, 16'd2, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
    end
  endtask

  // closes only free the slot that still holds the handle, closes and mark
  // clears right ahead of an order, several in flight
  task automatic scenario_close();
    bit [11:0] group = 500;
    int        a;
    int        b;
    int        c;
    op_t       again;
    // a close and a mark clear at every distance behind the order
    for (int distance = 1; distance <= 14; distance++) begin
      bit [11:0] g = 480 + distance;
      int        order = push(make_order(g, 16'd6, 1, 1000, SUR_POLICY_CANCEL_OLD));
      for (int i = 1; i < distance; i++)
        void'(push(blank()));
      void'(push(make_close(order)));
      read_entry(g, 16'd6);
      order = push(make_order(g, 16'd6, 1, 1000, SUR_POLICY_CANCEL_OLD));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      for (int i = 1; i < distance; i++)
        void'(push(blank()));
      void'(push(make_unmark(order)));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
    end
    a = push(make_order(group, 16'd6, 1, 1000, SUR_POLICY_REJECT_NEW));
    b = push(make_order(group, 16'd6, 1, 1010, SUR_POLICY_REJECT_NEW));
    void'(push(make_close(a)));
    c = push(make_order(group, 16'd6, 1, 1020, SUR_POLICY_REJECT_NEW));
    read_entry(group, 16'd6);
    again = make_close(a);
    again.force_flags = 1;
    void'(push(again));
    again = make_unmark(a);
    again.force_flags = 1;
    void'(push(again));
    read_entry(group, 16'd6);
    settle();
    // the entry of a closed order is removed and another key takes its way
    a = push(make_order(group, 16'd8, 0, 1000, SUR_POLICY_REJECT_NEW));
    void'(push(make_close(a)));
    settle();
    begin
      loc_t loc = locs[op_token[a][14:0]];
      bit [KEY_W-1:0] other = key_in_set_of(loc.sub, loc.set);
      void'(push(order_on_key(other, 0, 1000, SUR_POLICY_REJECT_NEW)));
      again = make_close(a);
      again.force_flags = 1;
      void'(push(again));
      for (int way = 0; way < WAYS; way++)
        void'(push(make_read(loc.sub, loc.set, way, 0, 0)));
    end
    settle();
    // R3: an event one cycle ahead of an order, at every distance
    for (int distance = 1; distance <= 12; distance++) begin
      bit [11:0] g = 520 + distance;
      int        sell = push(make_order(g, 16'd6, 1, 1000, SUR_POLICY_CANCEL_OLD));
      int        marked;
      settle();
      for (int i = 0; i < distance - 1; i++)
        void'(push(blank()));
      void'(push(make_close(sell)));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
      marked = push(make_order(g, 16'd6, 1, 1000, SUR_POLICY_CANCEL_OLD));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      void'(push(make_unmark(marked)));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
    end
    // several closes in flight, one per cycle, between orders
    begin
      bit [11:0] g = 560;
      int        resting[$];
      for (int i = 0; i < 12; i++)
        resting.push_back(push(make_order(g, 16'd6, i % 2, (i % 2) ? 1100 + i : 900 + i,
                                          SUR_POLICY_CANCEL_OLD)));
      settle();
      for (int i = 0; i < 12; i += 2) begin
        void'(push(make_close(resting[i])));
        void'(push(make_order(g, 16'd6, 1, 950 - i, SUR_POLICY_CANCEL_OLD)));
        void'(push(make_close(resting[i+1])));
      end
      read_entry(g, 16'd6);
      settle();
    end
    // a replace ack closes the replacement named by token 2
    begin
      bit [11:0] g = 570;
      int        x = push(make_order(g, 16'd6, 1, 1000, SUR_POLICY_REJECT_NEW));
      int        y = push(make_order(g, 16'd6, 1, 1001, SUR_POLICY_REJECT_NEW));
      op_t       ack = make_event(SUR_OP_EV_REPL_SET, y, 1, 0);
      ack.decoy = x;
      void'(push(ack));
      void'(push(make_order(g, 16'd6, 0, 1001, SUR_POLICY_REJECT_NEW)));
      void'(push(make_order(g, 16'd6, 0, 1000, SUR_POLICY_REJECT_NEW)));
      read_entry(g, 16'd6);
      settle();
    end
  endtask

  // entries are removed with their last slot and made again
  task automatic scenario_entry();
    for (int round = 0; round < 6; round++) begin
      bit [11:0] group = 600 + round;
      int        orders[$];
      for (int i = 0; i < 3 + round; i++)
        orders.push_back(push(make_order(group, 16'd5, i % 2, (i % 2) ? 2000 + i : 1000 - i,
                                         SUR_POLICY_CANCEL_OLD)));
      read_entry(group, 16'd5);
      foreach (orders[i])
        void'(push(make_close(orders[i])));
      void'(push(make_order(group, 16'd5, 0, 1000, SUR_POLICY_CANCEL_OLD)));
      void'(push(make_order(group, 16'd5, 1, 1000, SUR_POLICY_CANCEL_OLD)));
      read_entry(group, 16'd5);
      settle();
    end
  endtask

  // single and double errors in every word kind
  task automatic inject_word(int kind, int sub, int set, int way, int side, int handle, int bit_a, int bit_b);
    case (kind)
      0: inject_tag(sub, set, way, bit_a, bit_b);
      1: inject_payload(sub, set, way, side, bit_a, bit_b);
      default: inject_loc(handle, bit_a, bit_b);
    endcase
  endtask

  task automatic mark_word(int kind, int sub, int set, int way, int side, int handle, int value);
    case (kind)
      0: tag_error[sub][set][way] = value;
      1: payload_error[sub][set][way][side] = value;
      default: loc_error[handle] = value;
    endcase
  endtask

  // Each round reads the faulty word only with operations that write
  // nothing, then flips it back, because which of its words an operation
  // rewrites is not visible at the ports.
  task automatic scenario_ecc();
    for (int round = 0; round < 48; round++) begin
      bit [11:0]      group = 700 + round;
      bit [KEY_W-1:0] key = wash_key(group, 16'd3);
      int             resting = push(make_order(group, 16'd3, 1, 1000, SUR_POLICY_CANCEL_OLD));
      int             kind = round % 3;
      int             double = (round / 3) % 2;
      int             side = (round / 6) % 2;
      loc_t           loc;
      int             handle;
      int             sub;
      int             set;
      int             way;
      int             width;
      int             bit_a;
      int             bit_b;
      op_t            probe;
      void'(push(make_order(group, 16'd3, 0, 900, SUR_POLICY_CANCEL_OLD)));
      settle();
      if (!find_entry(key, loc))
        $fatal(1, "ecc: no entry");
      handle = op_token[resting][14:0];
      if (kind == 0) begin
        sub = $urandom % 2;
        set = hash_set(key, sub);
        way = (round / 6) % 2 ? loc.way : $urandom % WAYS;
        if (sub != loc.sub)
          way = $urandom % WAYS;
        width = tag_word_bits();
      end else begin
        sub = loc.sub;
        set = loc.set;
        way = loc.way;
        width = (kind == 1) ? payload_word_bits() : loc_word_bits();
      end
      // Check bits cover 64-bit lanes, so both flips of a double go into
      // one lane of the data. Flips in two lanes are two corrected singles.
      bit_a = $urandom % width;
      bit_b = -1;
      if (double) begin
        int data_w = (kind == 0) ? tag_data_bits() : (kind == 1) ? payload_data_bits() : loc_data_bits();
        bit_a = $urandom % data_w;
        do bit_b = (bit_a / 64) * 64 + $urandom % 64; while (bit_b == bit_a || bit_b >= data_w);
      end
      inject_word(kind, sub, set, way, side, handle, bit_a, bit_b);
      mark_word(kind, sub, set, way, side, handle, double ? 2 : 1);

      // an order that another unit fails, reads, and a close that fails
      probe = make_order(group, 16'd3, 0, 1000, SUR_POLICY_CANCEL_OLD);
      probe.other_fail = 1;
      void'(push(probe));
      repeat (12) void'(push(blank()));

      // an account without a known group uses no wash word
      probe.known = 0;
      void'(push(probe));
      repeat (12) void'(push(blank()));
      void'(push(make_read(sub, set, way, 0, 1)));
      repeat (12) void'(push(blank()));
      void'(push(make_read(sub, set, way, 1, 0)));
      repeat (12) void'(push(blank()));
      probe = make_close(resting);
      probe.apply = 0;
      void'(push(probe));
      repeat (12) void'(push(blank()));
      settle();

      inject_word(kind, sub, set, way, side, handle, bit_a, bit_b);
      mark_word(kind, sub, set, way, side, handle, 0);

      // the entry works as before
      void'(push(make_order(group, 16'd3, 0, 1005, SUR_POLICY_CANCEL_OLD)));
      void'(push(make_close(resting)));
      void'(push(make_read(sub, set, way, 1, 0)));
      settle();
    end
  endtask

  // Errors in several ways of one set and in both halves of one payload word.
  // The tags of a set form one word and so do the halves of a payload word,
  // so each is one finding, and a WASH read uses the tag word of its whole
  // set, not only the tag of the way it names.
  task automatic scenario_ecc_word();
    for (int round = 0; round < 40; round++) begin
      bit [11:0]      group = 1200 + round;
      bit [KEY_W-1:0] key = wash_key(group, 16'd5);
      int             resting = push(make_order(group, 16'd5, 1, 1000, SUR_POLICY_CANCEL_OLD));
      int             plan = round % 5;
      int             other;
      int             bit_a[2];
      int             bit_b[2];
      loc_t           loc;
      op_t            probe;
      settle();
      if (!find_entry(key, loc))
        $fatal(1, "ecc_word: no entry");
      other = (loc.way + 1 + $urandom % (WAYS - 1)) % WAYS;

      // 0: a single in the tag of an empty way, 1: a double there, 2: singles
      // in two ways, 3: a single in each payload half, 4: a single in the buy
      // half and a double in the sell half
      case (plan)
        0, 1: begin
          flip_tag(loc.sub, loc.set, other, plan == 1, bit_a[0], bit_b[0]);
          tag_error[loc.sub][loc.set][other] = plan + 1;
        end
        2: begin
          flip_tag(loc.sub, loc.set, other, 0, bit_a[0], bit_b[0]);
          flip_tag(loc.sub, loc.set, loc.way, 0, bit_a[1], bit_b[1]);
          tag_error[loc.sub][loc.set][other] = 1;
          tag_error[loc.sub][loc.set][loc.way] = 1;
        end
        default: begin
          bit_a[0] = $urandom % 64;
          bit_b[0] = -1;
          bit_a[1] = $urandom % 64;
          bit_b[1] = -1;
          if (plan == 4)
            do bit_b[1] = $urandom % 64; while (bit_b[1] == bit_a[1]);
          inject_payload(loc.sub, loc.set, loc.way, 0, bit_a[0], bit_b[0]);
          inject_payload(loc.sub, loc.set, loc.way, 1, bit_a[1], bit_b[1]);
          payload_error[loc.sub][loc.set][loc.way] = '{1, (plan == 4) ? 2 : 1};
        end
      endcase

      // a read of the entry's way and of another way, and an order on the
      // key that another unit fails, so nothing is written
      void'(push(make_read(loc.sub, loc.set, loc.way, 0, 0)));
      blanks(12);
      void'(push(make_read(loc.sub, loc.set, other, 1, 3)));
      blanks(12);
      probe = make_order(group, 16'd5, 0, 1000, SUR_POLICY_CANCEL_OLD);
      probe.other_fail = 1;
      void'(push(probe));
      blanks(12);
      settle();

      case (plan)
        0, 1: begin
          inject_tag(loc.sub, loc.set, other, bit_a[0], bit_b[0]);
          tag_error[loc.sub][loc.set][other] = 0;
        end
        2: begin
          inject_tag(loc.sub, loc.set, other, bit_a[0], bit_b[0]);
          inject_tag(loc.sub, loc.set, loc.way, bit_a[1], bit_b[1]);
          tag_error[loc.sub][loc.set][other] = 0;
          tag_error[loc.sub][loc.set][loc.way] = 0;
        end
        default: begin
          inject_payload(loc.sub, loc.set, loc.way, 0, bit_a[0], bit_b[0]);
          inject_payload(loc.sub, loc.set, loc.way, 1, bit_a[1], bit_b[1]);
          payload_error[loc.sub][loc.set][loc.way] = '{0, 0};
        end
      endcase
      void'(push(make_close(resting)));
      settle();
    end
  endtask

  // Closes of orders whose slots share one bank of a slot table, one per
  // cycle, so that every close reads and writes that bank and the write
  // buffer fills up to its stall mark.
  function automatic int bank_of(int address);
    int bank = 0;
    for (int shift = 0; shift < 32; shift += 2)
      bank ^= (address >> shift) & 3;
    return bank;
  endfunction

  task automatic scenario_stall();
    int placed[$];
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 2 * WAYS * WASH_SETS && live_count < ORDERS - 8; i++) begin
        bit [KEY_W-1:0] key = key_in_set_of(0, $urandom % WASH_SETS);
        placed.push_back(push(order_on_key(key, i % 2, (i % 2) ? 2000 : 1000, SUR_POLICY_REJECT_NEW)));
        wait (directed.size() < 4);
      end
      settle();
      for (int sub = 0; sub < 2; sub++) begin
        for (int bank = 0; bank < 4; bank++) begin
          int chosen[$];
          foreach (placed[i]) begin
            if (op_token.exists(placed[i])) begin
              bit [31:0] token = op_token[placed[i]];
              loc_t      loc = locs[token[14:0]];
              if (live[token[14:0]] && live_token[token[14:0]] == token && loc.sub == sub
                  && bank_of(loc.set * WAYS + loc.way) == bank)
                chosen.push_back(placed[i]);
            end
          end
          foreach (chosen[i])
            void'(push(make_close(chosen[i])));
          settle();
        end
      end
      placed.delete();
    end
    groups = 8;
    symbols = 8;
    random_left = 2000;
    settle();
  endtask

  // The example of the specification: group 9 and symbol 7 have sets 0x5A5
  // and 0x8F4 at W = 12, 0xA5 and 0xF4 at W = 8, and the low W bits of the
  // first pair at the size of this run.
  function automatic void check_hash_example();
    bit [KEY_W-1:0] key = wash_key(12'd9, 16'd7);
    if (hash_bits(key, 0, 12) != 'h5A5 || hash_bits(key, 1, 12) != 'h8F4)
      $fatal(1, "model hash: group 9 symbol 7 gives %03h and %03h at W = 12",
             hash_bits(key, 0, 12), hash_bits(key, 1, 12));
    if (hash_bits(key, 0, 8) != 'hA5 || hash_bits(key, 1, 8) != 'hF4)
      $fatal(1, "model hash: group 9 symbol 7 gives %02h and %02h at W = 8",
             hash_bits(key, 0, 8), hash_bits(key, 1, 8));
    if (hash_set(key, 0) != ('h5A5 & (WASH_SETS - 1)) || hash_set(key, 1) != ('h8F4 & (WASH_SETS - 1)))
      $fatal(1, "model hash: group 9 symbol 7 gives %03h and %03h at W = %0d",
             hash_set(key, 0), hash_set(key, 1), SET_W);
  endfunction

  // The example key in both its sets: a second key with the same two sets
  // finds one way taken in sub-table 0 and goes to sub-table 1.
  task automatic placement_example();
    bit [KEY_W-1:0] first = wash_key(12'd9, 16'd7);
    bit [KEY_W-1:0] second;
    int             set0 = hash_set(first, 0);
    int             set1 = hash_set(first, 1);
    used_key[first] = 1;
    second = key_in_sets(set0, set1);
    void'(push(order_on_key(first, 0, 1000, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(second, 1, 1000, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(second, 0, 1000, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(first, 1, 900, SUR_POLICY_REJECT_NEW)));
    for (int way = 0; way < 2; way++) begin
      void'(push(make_read(0, set0, way, 0, 0)));
      void'(push(make_read(1, set1, way, 1, 0)));
    end
    settle();
  endtask

  // reset in the middle of traffic, then traffic again
  task automatic scenario_reset();
    groups = 3;
    symbols = 2;
    for (int round = 0; round < 4; round++) begin
      int left = 50 + $urandom % 100;
      random_left = 400 + $urandom % 300;
      wait (random_left < left);
      random_left = 0;
      @(negedge clk);
      do_reset(3 + round);
      random_left = 500;
      settle();
    end
  endtask

  // ---------------------------------------------------------------------
  // table writes, report queue and scrub
  // ---------------------------------------------------------------------

  task automatic blanks(int count);
    repeat (count) void'(push(blank()));
  endtask

  task automatic read_set(int sub, int set);
    for (int way = 0; way < WAYS; way++)
      void'(push(make_read(sub, set, way, $urandom % 2, $urandom % SLOTS)));
  endtask

  // Two bits of one 64-bit lane give a double, one bit a single.
  task automatic flip_tag(int sub, int set, int way, bit double, output int bit_a, output int bit_b);
    bit_a = $urandom % tag_data_bits();
    bit_b = -1;
    if (double)
      do bit_b = $urandom % tag_data_bits(); while (bit_b == bit_a);
    inject_tag(sub, set, way, bit_a, bit_b);
  endtask

  task automatic flip_payload(int sub, int set, int way, int side, bit double, int lane = 0);
    int bit_a = 64 * lane + $urandom % 64;
    int bit_b = -1;
    if (double)
      do bit_b = 64 * lane + $urandom % 64; while (bit_b == bit_a);
    inject_payload(sub, set, way, side, bit_a, bit_b);
  endtask

  task automatic flip_loc(int handle, bit double);
    int bit_a = $urandom % loc_data_bits();
    int bit_b = -1;
    if (double)
      do bit_b = $urandom % loc_data_bits(); while (bit_b == bit_a);
    inject_loc(handle, bit_a, bit_b);
  endtask

  // WASH clears of one way, at every distance from orders on its key, and of
  // a whole set whose tag word has a double-bit error
  task automatic scenario_clear();
    bit [KEY_W-1:0] keys[$];
    int             set0;
    int             set1;
    loc_t           loc;
    loc_t           other;
    int             bit_a;
    int             bit_b;
    keys.push_back(key_in_set_of(0, $urandom % WASH_SETS));
    set0 = hash_set(keys[0], 0);
    set1 = hash_set(keys[0], 1);
    void'(push(order_on_key(keys[0], 1, 1000, SUR_POLICY_REJECT_NEW)));
    for (int i = 1; i < 6; i++) begin
      keys.push_back(key_in_sets(set0, set1));
      void'(push(order_on_key(keys[i], 1, 1000, SUR_POLICY_REJECT_NEW)));
    end
    settle();

    // the buy on key 0 finds no entry after the clear, the one on key 1 does
    void'(find_entry(keys[0], loc));
    void'(push(make_clear(loc.sub, loc.set, loc.way)));
    void'(push(order_on_key(keys[0], 0, 1100, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(keys[1], 0, 1100, SUR_POLICY_REJECT_NEW)));
    read_set(0, set0);
    read_set(1, set1);
    settle();

    // a clear ahead of and behind orders on its key, at every distance
    for (int distance = 1; distance <= 13; distance++) begin
      bit [KEY_W-1:0] key = key_in_set_of(distance % 2, $urandom % WASH_SETS);
      void'(push(order_on_key(key, 1, 1000, SUR_POLICY_CANCEL_OLD)));
      void'(push(order_on_key(key, 1, 1001, SUR_POLICY_CANCEL_OLD)));
      settle();
      if (!find_entry(key, loc))
        continue;
      void'(push(make_clear(loc.sub, loc.set, loc.way)));
      blanks(distance - 1);
      void'(push(order_on_key(key, 0, 1100, SUR_POLICY_CANCEL_OLD)));
      void'(push(order_on_key(key, 1, 1000, SUR_POLICY_CANCEL_OLD)));
      settle();
      void'(find_entry(key, loc));
      void'(push(order_on_key(key, 0, 1100, SUR_POLICY_BOTH)));
      blanks(distance - 1);
      void'(push(make_clear(loc.sub, loc.set, loc.way)));
      void'(push(order_on_key(key, 0, 1200, SUR_POLICY_CANCEL_OLD)));
      read_set(loc.sub, loc.set);
      settle();
    end

    // A single-bit error in another way's tag word: only the named way goes.
    void'(find_entry(keys[1], loc));
    other = loc;
    other.way = (loc.way + 1) % WAYS;
    flip_tag(other.sub, other.set, other.way, 0, bit_a, bit_b);
    tag_error[other.sub][other.set][other.way] = 1;
    void'(push(make_clear(loc.sub, loc.set, loc.way)));
    read_set(loc.sub, loc.set);
    settle();
    inject_tag(other.sub, other.set, other.way, bit_a, bit_b);
    tag_error[other.sub][other.set][other.way] = 0;

    // A double-bit error: every way of the set goes, and the word is whole
    // again. The orders right behind the clear read the double before the
    // clear writes, so they report it, and decide on the cleared set.
    // The first order behind the clear is on another key of the same set
    // when there is one, so that it loses a way the clear does not name.
    for (int distance = 1; distance <= 4; distance++) begin
      int named = 2 + distance % 4;
      int first = named;
      for (int i = 2; i < 6; i++) begin
        loc_t place;
        void'(find_entry(keys[named], loc));
        if (i != named && find_entry(keys[i], place) && place.sub == loc.sub && place.set == loc.set)
          first = i;
      end
      other = loc;
      other.way = (loc.way + 3) % WAYS;
      flip_tag(other.sub, other.set, other.way, 1, bit_a, bit_b);
      tag_error[other.sub][other.set][other.way] = 2;
      wait_idle();
      void'(push(make_clear(loc.sub, loc.set, loc.way)));
      blanks(distance - 1);
      void'(push(order_on_key(keys[first], 0, 1100, SUR_POLICY_REJECT_NEW)));
      for (int i = 2; i < 6; i++)
        if (i != first)
          void'(push(order_on_key(keys[i], 0, 1100, SUR_POLICY_REJECT_NEW)));
      read_set(0, set0);
      read_set(1, set1);
      settle();
      for (int i = 2; i < 6; i++)
        void'(push(order_on_key(keys[i], 1, 1000, SUR_POLICY_REJECT_NEW)));
      settle();
    end

    // a double right behind an order that rewrites the word is overtaken
    groups = 4;
    symbols = 4;
    clear_weight = 8;
    random_left = 3000;
    settle();
  endtask

  // A WASH write on a set whose tag word reads double empties every way of
  // the set. A close of an order that rested in a way the write did not name
  // then has no slot to free, and no error left in that way's payload word.
  task automatic scenario_clear_all();
    bit [KEY_W-1:0] keys[$];
    int             orders[$];
    int             set0;
    int             set1;
    int             victim = -1;
    int             spare;
    int             bit_a;
    int             bit_b;
    loc_t           named;
    loc_t           other;
    keys.push_back(key_in_set_of(0, $urandom % WASH_SETS));
    set0 = hash_set(keys[0], 0);
    set1 = hash_set(keys[0], 1);
    for (int i = 1; i < 6; i++)
      keys.push_back(key_in_sets(set0, set1));
    foreach (keys[i])
      orders.push_back(push(order_on_key(keys[i], 1, 1000, SUR_POLICY_REJECT_NEW)));
    settle();

    void'(find_entry(keys[0], named));
    for (int i = 1; i < 6 && victim < 0; i++)
      if (find_entry(keys[i], other) && other.sub == named.sub && other.set == named.set)
        victim = i;
    if (victim < 0)
      $fatal(1, "no second entry in the set of key 0");
    spare = 0;
    while (spare == named.way || spare == other.way)
      spare++;

    // a double in the payload of the other way, away from its slot, and one
    // in a tag word of the set
    flip_payload(other.sub, other.set, other.way, 1, 1, 2);
    payload_error[other.sub][other.set][other.way][1] = 2;
    flip_tag(named.sub, named.set, spare, 1, bit_a, bit_b);
    tag_error[named.sub][named.set][spare] = 2;
    wait_idle();
    void'(push(make_clear(named.sub, named.set, named.way)));

    // The close is queued right behind the clear and launches once the other
    // ways are empty. It uses WASH_LOC and an emptied payload word, and commits.
    void'(push(make_close(orders[victim])));
    settle();
  endtask

  // ORDER retires free the slot of their handle as a close does
  task automatic scenario_retire();
    bit [KEY_W-1:0] key;
    loc_t           loc;
    int             first;
    int             second;
    int             handle;
    op_t            probe;

    // A WASH_LOC word with a double-bit error frees nothing and is zero
    // after. The entry sits in way 0 of set 0 of sub-table 0, which the zero
    // word names, so a later close of the handle finds its slot there.
    key = key_in_set_of(0, 0);
    first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    settle();
    if (!find_entry(key, loc) || loc.sub != 0 || loc.set != 0 || loc.way != 0)
      $fatal(1, "retire: the entry is not in way 0 of set 0");
    handle = op_token[first][14:0];
    flip_loc(handle, 1);
    loc_error[handle] = 2;
    void'(push(retire_of(first)));
    void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
    // The close reads the zero word from the table. Closer behind, it would
    // gain its place after its payload read and see an empty word, which
    // the working-order side never asks of a retired handle.
    blanks(12);
    probe = make_close(first);
    probe.force_flags = 1;
    void'(push(probe));
    void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
    settle();

    // the only slot goes, and with it the entry
    key = key_in_set_of(0, $urandom % WASH_SETS);
    first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    settle();
    void'(push(retire_of(first)));
    void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
    settle();

    // one of two slots goes, the other still crosses
    key = key_in_set_of(1, $urandom % WASH_SETS);
    first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    second = push(order_on_key(key, 1, 1050, SUR_POLICY_REJECT_NEW));
    settle();
    void'(push(retire_of(first)));
    void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
    void'(push(order_on_key(key, 0, 1020, SUR_POLICY_REJECT_NEW)));
    read_entry(key[KEY_W-1:SUR_SYM_W], key[SUR_SYM_W-1:0]);
    settle();

    // a retire behind its order and ahead of a crossing order, at every distance
    for (int distance = 1; distance <= 13; distance++) begin
      key = key_in_set_of(distance % 2, $urandom % WASH_SETS);
      first = push(order_on_key(key, 1, 1000, SUR_POLICY_CANCEL_OLD));
      blanks(distance - 1);
      void'(push(retire_of(first)));
      blanks(distance % 3);
      void'(push(order_on_key(key, 0, 1100, SUR_POLICY_CANCEL_OLD)));
      settle();
    end


    // a single-bit error is corrected and the slot goes
    first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    settle();
    handle = op_token[first][14:0];
    flip_loc(handle, 0);
    loc_error[handle] = 1;
    void'(push(retire_of(first)));
    void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
    settle();

    // A payload word with a double-bit error keeps its slot and its error.
    // The flips go into the third lane, away from the slot's token.
    key = key_in_set_of(1, $urandom % WASH_SETS);
    first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    settle();
    void'(find_entry(key, loc));
    flip_payload(loc.sub, loc.set, loc.way, 1, 1, 2);
    payload_error[loc.sub][loc.set][loc.way][1] = 2;
    void'(push(retire_of(first)));
    blanks(12);
    void'(push(make_read(loc.sub, loc.set, loc.way, 1, 0)));
    void'(push(make_clear(loc.sub, loc.set, loc.way)));
    settle();

    // handles beyond the table do nothing
    void'(push(make_retire(ORDERS)));
    void'(push(make_retire(ORDERS + 5)));
    settle();

    groups = 4;
    symbols = 4;
    retire_weight = 10;
    random_left = 3000;
    settle();
  endtask

  // A word with an error is written, and an operation behind the write reads
  // it at every distance. Until the write lands the read sees the error, which
  // is reported but decides nothing: a clear writes the tag and payload words
  // of a way, a retire the WASH_LOC word of its handle.
  task automatic scenario_overtaken();
    // An entry in way 0 of set 0, the place a zero WASH_LOC word names, which
    // no event of a retired handle may touch.
    bit [KEY_W-1:0] anchor = key_in_set_of(0, 0);
    void'(push(order_on_key(anchor, 1, 1000, SUR_POLICY_REJECT_NEW)));
    settle();
    for (int distance = 1; distance <= 13; distance++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int double = 0; double < 2; double++) begin
          bit [KEY_W-1:0] key = key_in_set_of(kind % 2, $urandom % WASH_SETS);
          int             resting = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
          int             handle;
          int             bit_a;
          int             bit_b;
          loc_t           loc;
          op_t            probe;
          settle();
          if (!find_entry(key, loc))
            $fatal(1, "overtaken: no entry");
          handle = op_token[resting][14:0];
          case (kind)
            0: begin
              flip_tag(loc.sub, loc.set, loc.way, double, bit_a, bit_b);
              tag_error[loc.sub][loc.set][loc.way] = double ? 2 : 1;
              void'(push(make_clear(loc.sub, loc.set, loc.way)));
              blanks(distance - 1);
              void'(push(order_on_key(key, 0, 1100, SUR_POLICY_REJECT_NEW)));
            end
            1: begin
              flip_payload(loc.sub, loc.set, loc.way, 0, double);
              payload_error[loc.sub][loc.set][loc.way][0] = double ? 2 : 1;
              void'(push(make_clear(loc.sub, loc.set, loc.way)));
              blanks(distance - 1);
              void'(push(make_close(resting)));
            end
            default: begin
              flip_loc(handle, double);
              loc_error[handle] = double ? 2 : 1;
              void'(push(retire_of(resting)));
              blanks(distance - 1);
              probe = make_close(resting);
              probe.force_flags = 1;
              void'(push(probe));
            end
          endcase
          settle();
          read_set(0, hash_set(key, 0));
          read_set(1, hash_set(key, 1));
          void'(push(make_read(0, 0, 0, 1, 0)));
        end
      end
    end
  endtask

  // Several findings in one cycle: an order reads a corrected tag word in
  // both sub-tables and its payload word. Orders that another unit fails
  // write nothing, so the errors stay for the next one, and three findings
  // every other cycle fill the queue until it stalls the launch.
  int most_findings;

  always @(posedge clk)
    if (rst_n && $countones(dut.u_ecc.u_queue.push) + $countones(dut.u_ecc.u_queue.scrub_push) > most_findings)
      most_findings = $countones(dut.u_ecc.u_queue.push) + $countones(dut.u_ecc.u_queue.scrub_push);

  int queue_stall_cycles;
  int hold_cycles;

  always @(posedge clk) begin
    if (rst_n && dut.u_ecc.stall === 1'b1)
      queue_stall_cycles++;
    if (rst_n && dut.scrub_hold === 1'b1)
      hold_cycles++;
  end

  // Payload errors under a write one to six slots ahead, and seven as the
  // control. The reader counts what it read and a double-bit error that the
  // write replaced decides nothing.
  function automatic loc_t next_place(bit [KEY_W-1:0] key);
    loc_t place;
    int   set0 = hash_set(key, 0);
    int   set1 = hash_set(key, 1);
    if (find_entry(key, place))
      return place;
    place.sub = (taken(1, set1) < taken(0, set0)) ? 1 : 0;
    place.set = place.sub ? set1 : set0;
    for (int way = WAYS - 1; way >= 0; way--)
      if (!tags[place.sub][place.set][way].valid)
        place.way = way;
    return place;
  endfunction

  function automatic int reports_of(bit double, loc_t place);
    bit [20:0] key = {double, TID_WASH, place.sub, 3'd0, place.set};
    return reports_seen.exists(key) ? reports_seen[key] : 0;
  endfunction

  function automatic string place_name(loc_t place);
    return $sformatf("sub-table %0d set %0d way %0d", place.sub, place.set, place.way);
  endfunction

  int write_ahead_cases;

  // The writer creates the entry of its key in a way whose payload word holds
  // the error, which it does not read. The reader is a WASH read of that way,
  // an order on the key that crosses the writer, or a retire or a close of a
  // closed handle whose WASH_LOC word still names the way.
  task automatic write_ahead_create(int distance, int kind, int reader);
    bit [KEY_W-1:0] key = key_in_set_of(0, $urandom % WASH_SETS);
    loc_t           place;
    int             stale = -1;
    int             writer;
    int             probe;
    int             count_before;
    int             expected;
    bit [1:0]       status;
    string          what;

    if (reader >= 2) begin
      stale = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
      settle();
      void'(push(make_close(stale)));
      settle();
    end
    place = next_place(key);
    if (reader >= 2 && locs[op_token[stale][14:0]] != place)
      $fatal(1, "write ahead: WASH_LOC of the closed handle names another way");

    flip_payload(place.sub, place.set, place.way, 0, kind == 2);
    payload_error[place.sub][place.set][place.way][0] = kind;
    count_before = reports_of(kind == 2, place);

    writer = push(order_on_key(key, 0, 1000, SUR_POLICY_REJECT_NEW));
    blanks(distance - 1);
    case (reader)
      0: probe = push(make_read(place.sub, place.set, place.way, 0, 0));
      1: probe = push(order_on_key(key, 1, 900, SUR_POLICY_REJECT_NEW));
      2: probe = push(retire_of(stale));
      default: begin
        op_t op = make_close(stale);
        op.force_flags = 1;
        probe = push(op);
      end
    endcase
    settle();
    write_ahead_cases++;

    // An order does not see an entry created one to five slots ahead, so it
    // reads no payload word of it.
    what = $sformatf("write ahead: %s error, reader %0d at %0d slots, %s", (kind == 2) ? "double" : "single",
                     reader, distance, place_name(place));
    if (launch_cycle[probe] - launch_cycle[writer] != distance)
      error($sformatf("%s: launched %0d slots behind", what, launch_cycle[probe] - launch_cycle[writer]));
    expected = (distance <= 6 && !(reader == 1 && distance <= 5)) ? 1 : 0;
    if (reports_of(kind == 2, place) - count_before != expected)
      error($sformatf("%s: %0d findings, expected %0d", what, reports_of(kind == 2, place) - count_before, expected));
    status = (expected == 0) ? 2'b00 : (kind == 2) ? 2'b01 : 2'b10;
    if ((reader == 0 || reader == 2) && status_of[probe][1:0] !== status)
      error($sformatf("%s: status %02b, expected %02b", what, status_of[probe][1:0], status));
    if (reader == 1 && reason_of[probe] !== SUR_RSN_WASH_CROSS)
      error($sformatf("%s: reason %02h, expected WASH_CROSS", what, reason_of[probe]));
    if (reader == 3 && dbe_of[probe] !== 1'b0)
      error($sformatf("%s: the event decided on a replaced double-bit error", what));

    void'(push(make_close(writer)));
    settle();
  endtask

  // The example of the specification: a close removes the entry whose word
  // holds the error and an order on the key comes behind it. A double-bit
  // error stops the close, so the order then decides on it.
  task automatic write_ahead_remove(int distance, int kind);
    bit [KEY_W-1:0] key = key_in_set_of(0, $urandom % WASH_SETS);
    int             resting = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    loc_t           place;
    int             closer;
    int             probe;
    int             count_before;
    int             expected;
    string          what;

    settle();
    place = locs[op_token[resting][14:0]];
    flip_payload(place.sub, place.set, place.way, 1, kind == 2);
    payload_error[place.sub][place.set][place.way][1] = kind;
    count_before = reports_of(kind == 2, place);

    closer = push(make_close(resting));
    blanks(distance - 1);
    probe = push(order_on_key(key, 0, 1010, SUR_POLICY_REJECT_NEW));
    settle();
    write_ahead_cases++;

    what = $sformatf("write ahead: close, %s error, order at %0d slots, %s", (kind == 2) ? "double" : "single",
                     distance, place_name(place));
    if (launch_cycle[probe] - launch_cycle[closer] != distance)
      error($sformatf("%s: launched %0d slots behind", what, launch_cycle[probe] - launch_cycle[closer]));
    expected = (kind == 2) ? 2 : (distance <= 5) ? 2 : 1;
    if (reports_of(kind == 2, place) - count_before != expected)
      error($sformatf("%s: %0d findings, expected %0d", what, reports_of(kind == 2, place) - count_before, expected));
    if (reason_of[probe] !== ((kind == 2) ? SUR_RSN_ECC : SUR_RSN_NONE))
      error($sformatf("%s: reason %02h", what, reason_of[probe]));

    if (kind == 2) begin
      void'(push(make_clear(place.sub, place.set, place.way)));
    end else begin
      void'(push(make_close(probe)));
    end
    settle();
  endtask

  task automatic scenario_write_ahead();
    for (int distance = 1; distance <= 7; distance++) begin
      for (int kind = 1; kind <= 2; kind++) begin
        for (int reader = 0; reader < 4; reader++) begin
          // orders are two slots apart at least
          if (!(reader == 1 && distance == 1))
            write_ahead_create(distance, kind, reader);
        end
        write_ahead_remove(distance, kind);
      end
    end
    if (write_ahead_cases != 7 * 2 * 5 - 2)
      error($sformatf("write ahead: %0d cases run", write_ahead_cases));
  endtask

  task automatic scenario_burst();
    bit [KEY_W-1:0] key = key_in_set_of(0, $urandom % WASH_SETS);
    int             first = push(order_on_key(key, 1, 1000, SUR_POLICY_REJECT_NEW));
    loc_t           loc;
    int             way0;
    int             way1;
    int             bits0[2];
    int             bits1[2];
    op_t            probe;
    settle();
    void'(find_entry(key, loc));
    way0 = $urandom % WAYS;
    way1 = $urandom % WAYS;
    flip_tag(0, hash_set(key, 0), way0, 0, bits0[0], bits0[1]);
    flip_tag(1, hash_set(key, 1), way1, 0, bits1[0], bits1[1]);
    flip_payload(loc.sub, loc.set, loc.way, 0, 0);
    tag_error[0][hash_set(key, 0)][way0] = 1;
    tag_error[1][hash_set(key, 1)][way1] = 1;
    payload_error[loc.sub][loc.set][loc.way][0] = 1;
    for (int i = 0; i < 80; i++) begin
      probe = order_on_key(key, 0, 1100 + i, SUR_POLICY_REJECT_NEW);
      probe.other_fail = 1;
      void'(push(probe));
    end
    settle();
    if (most_findings < 3)
      error($sformatf("at most %0d findings in one cycle, expected 3", most_findings));
    if (queue_stall_cycles == 0)
      error("the report queue never asked for a stall");
    // the order rewrites the payload word, the tags stay until cleared
    void'(push(order_on_key(key, 1, 1300, SUR_POLICY_REJECT_NEW)));
    settle();
    inject_tag(0, hash_set(key, 0), way0, bits0[0], bits0[1]);
    inject_tag(1, hash_set(key, 1), way1, bits1[0], bits1[1]);
    tag_error[0][hash_set(key, 0)][way0] = 0;
    tag_error[1][hash_set(key, 1)][way1] = 0;
  endtask

  // The scrub reports a single-bit word once and writes it back corrected,
  // and reports a double-bit word on every lap without writing it.
  int scrub_laps;

  always @(posedge clk)
    if (rst_n && wsh_scrub_lap === 1'b1)
      scrub_laps++;

  // A tag word is the eight ways of a set, a payload word both halves of a way.
  function automatic bit [35:0] word_id(int kind, int sub, int set, int way, int handle);
    case (kind)
      0: return {2'd0, sub[0], 3'd0, set[11:0], 3'd0, 15'd0};
      1: return {2'd1, sub[0], 3'd0, set[11:0], way[2:0], 15'd0};
      default: return {2'd2, 19'd0, handle[14:0]};
    endcase
  endfunction

  task automatic scenario_scrub();
    typedef struct {
      int kind;
      int sub;
      int set;
      int way;
      int side;
      int handle;
    } word_t;
    word_t     singles[$];
    word_t     doubles[$];
    bit        counted[bit [35:0]];
    int        earlier[bit [20:0]];
    bit [20:0] key;
    int        laps;
    int        last_lap_cycle;

    // traffic first, so the words are not all zero
    groups = 8;
    symbols = 8;
    random_left = 1000;
    settle();

    // One set with a single in every tag table. The eight ways of a
    // sub-table make one word, so the two sub-tables give one finding each,
    // in the same cycle at rest.
    begin
      int set = $urandom % WASH_SETS;
      for (int sub = 0; sub < 2; sub++)
        for (int way = 0; way < WAYS; way++)
          singles.push_back('{0, sub, set, way, 0, 0});
    end
    for (int i = 0; i < 6; i++) begin
      singles.push_back('{1, $urandom % 2, $urandom % WASH_SETS, $urandom % WAYS, $urandom % 2, 0});
      singles.push_back('{2, 0, 0, 0, 0, $urandom % ORDERS});
    end
    doubles.push_back('{0, 1, $urandom % WASH_SETS, $urandom % WAYS, 0, 0});
    doubles.push_back('{1, 0, $urandom % WASH_SETS, $urandom % WAYS, 1, 0});
    doubles.push_back('{2, 0, 0, 0, 0, $urandom % ORDERS});

    // one flip per table word, and no single in a word with a double
    foreach (singles[i]) begin
      word_t w = singles[i];
      bit    seen = 0;
      for (int j = 0; j < i; j++)
        if (singles[j] == w)
          seen = 1;
      foreach (doubles[j])
        if (word_id(doubles[j].kind, doubles[j].sub, doubles[j].set, doubles[j].way, doubles[j].handle)
            == word_id(w.kind, w.sub, w.set, w.way, w.handle))
          seen = 1;
      if (seen)
        singles[i].kind = -1;
    end

    foreach (singles[i]) begin
      int bit_a;
      int bit_b;
      case (singles[i].kind)
        0: flip_tag(singles[i].sub, singles[i].set, singles[i].way, 0, bit_a, bit_b);
        1: flip_payload(singles[i].sub, singles[i].set, singles[i].way, singles[i].side, 0);
        2: flip_loc(singles[i].handle, 0);
        default: ;
      endcase
    end
    foreach (doubles[i]) begin
      int bit_a;
      int bit_b;
      case (doubles[i].kind)
        0: flip_tag(doubles[i].sub, doubles[i].set, doubles[i].way, 1, bit_a, bit_b);
        1: flip_payload(doubles[i].sub, doubles[i].set, doubles[i].way, doubles[i].side, 1);
        default: flip_loc(doubles[i].handle, 1);
      endcase
    end

    earlier = reports_seen;
    laps = scrub_laps;
    csr_scrub_en <= 1'b1;
    wait (scrub_laps >= laps + 3);
    csr_scrub_en <= 1'b0;
    repeat (200) @(posedge clk);
    if (hold_cycles == 0)
      error("scrub_hold never rose");
    $display("scrub: at most %0d findings in one cycle, scrub_hold for %0d cycles", most_findings, hold_cycles);
    if (most_findings < 2)
      error($sformatf("at most %0d findings in one cycle, expected 2 or more", most_findings));

    // what the scrub reported, one finding per word
    foreach (singles[i]) begin
      word_t     w = singles[i];
      bit [35:0] id;
      if (w.kind < 0)
        continue;
      id = word_id(w.kind, w.sub, w.set, w.way, w.handle);
      if (counted.exists(id))
        continue;
      counted[id] = 1;
      key = (w.kind == 2) ? {1'b0, TID_WASH_LOC, 16'(w.handle)}
                          : {1'b0, TID_WASH, w.sub[0], 3'd0, 12'(w.set)};
      reports_expected[key]++;
    end
    foreach (doubles[i]) begin
      word_t w = doubles[i];
      int    count;
      key = (w.kind == 2) ? {1'b1, TID_WASH_LOC, 16'(w.handle)}
                          : {1'b1, TID_WASH, w.sub[0], 3'd0, 12'(w.set)};
      count = (reports_seen.exists(key) ? reports_seen[key] : 0) - (earlier.exists(key) ? earlier[key] : 0);
      if (count < 3)
        error($sformatf("scrub reported double table %0d address %04h %0d times in 3 laps", key[19:16],
                        key[15:0], count));
      reports_expected[key] += count;
    end
    check_reports();

    // corrected words read clean, double words still fail
    foreach (doubles[i])
      case (doubles[i].kind)
        0: tag_error[doubles[i].sub][doubles[i].set][doubles[i].way] = 2;
        1: payload_error[doubles[i].sub][doubles[i].set][doubles[i].way][doubles[i].side] = 2;
        default: loc_error[doubles[i].handle] = 2;
      endcase
    foreach (singles[i])
      if (singles[i].kind == 0 || singles[i].kind == 1)
        void'(push(make_read(singles[i].sub, singles[i].set, singles[i].way, 0, 0)));
    foreach (doubles[i])
      if (doubles[i].kind == 0 || doubles[i].kind == 1)
        void'(push(make_read(doubles[i].sub, doubles[i].set, doubles[i].way, 0, 0)));
    settle();

    // a clear and a retire write the double-bit words whole again
    void'(push(make_clear(doubles[0].sub, doubles[0].set, doubles[0].way)));
    void'(push(make_clear(doubles[1].sub, doubles[1].set, doubles[1].way)));
    void'(push(make_retire(doubles[2].handle)));
    settle();
    earlier = reports_seen;
    csr_scrub_en <= 1'b1;
    laps = scrub_laps;
    wait (scrub_laps >= laps + 2);
    csr_scrub_en <= 1'b0;
    repeat (200) @(posedge clk);
    foreach (reports_seen[k])
      if (!earlier.exists(k) || earlier[k] != reports_seen[k])
        error($sformatf("the scrub reported table %0d address %04h after every word was written", k[19:16],
                        k[15:0]));

    // scrub and traffic at once: a write after a scrub read keeps its data,
    // which the model sees in every later decision
    for (int sub = 0; sub < 2; sub++)
      for (int set = 0; set < WASH_SETS && set < 64; set++)
        for (int way = 0; way < WAYS; way++) begin
          int side = $urandom % 2;
          flip_payload(sub, set, way, side, 0);
          if ($urandom % 4 == 0)
            flip_payload(sub, set, way, !side, 0);
        end
    skip_reports = 1;
    read_weight = 0;
    retire_weight = 3;
    csr_scrub_en <= 1'b1;
    random_left = 4000;
    settle();
    csr_scrub_en <= 1'b0;
    settle();
  endtask

  // The scrub reads a word with errors in two of its tables: singles in the
  // tags of two ways of one set, and in both halves of a payload word of
  // another set. The scrub writes each corrected word back, so over any
  // number of passes each word is one finding.
  task automatic scenario_scrub_word();
    int        tag_sub = $urandom % 2;
    int        tag_set = $urandom % WASH_SETS;
    int        pay_sub = $urandom % 2;
    int        pay_set = (tag_set + 1 + $urandom % (WASH_SETS - 1)) % WASH_SETS;
    int        pay_way = $urandom % WAYS;
    int        way_a = $urandom % WAYS;
    int        way_b = (way_a + 1 + $urandom % (WAYS - 1)) % WAYS;
    int        bit_a;
    int        bit_b;
    int        laps;
    bit [20:0] key;

    flip_tag(tag_sub, tag_set, way_a, 0, bit_a, bit_b);
    flip_tag(tag_sub, tag_set, way_b, 0, bit_a, bit_b);
    flip_payload(pay_sub, pay_set, pay_way, 0, 0);
    flip_payload(pay_sub, pay_set, pay_way, 1, 0, 1);
    laps = scrub_laps;
    csr_scrub_en <= 1'b1;
    wait (scrub_laps >= laps + 2);
    csr_scrub_en <= 1'b0;
    repeat (200) @(posedge clk);

    key = {1'b0, TID_WASH, tag_sub[0], 3'd0, 12'(tag_set)};
    reports_expected[key] = 1;
    key = {1'b0, TID_WASH, pay_sub[0], 3'd0, 12'(pay_set)};
    reports_expected[key] = 1;
    check_reports();
  endtask

  // A double-bit error in the tag of the way that holds an entry. The tag
  // matches no key whichever two bits failed, check bits included, so an order
  // on the key reads no payload word, counts none of its errors and is
  // rejected with ECC, and so is an order of another key on the same set. A
  // close or retire names its way through WASH_LOC and works as usual. The
  // last slot then goes by a close, a close with the order one cycle behind
  // it, a retire or a WASH clear, and the order after it is checked as usual.
  function automatic int seen_since(int earlier[bit [20:0]], bit [20:0] key);
    return (reports_seen.exists(key) ? reports_seen[key] : 0) - (earlier.exists(key) ? earlier[key] : 0);
  endfunction

  task automatic scenario_tag_dbe();
    for (int round = 0; round < 16; round++) begin
      bit [11:0]      group = 1400 + round;
      bit [KEY_W-1:0] key = wash_key(group, 16'd9);
      int             first = push(make_order(group, 16'd9, 1, 1000, SUR_POLICY_CANCEL_OLD));
      int             last = push(make_order(group, 16'd9, 1, 1010, SUR_POLICY_CANCEL_OLD));
      int             probe;
      int             neighbour;
      int             after;
      int             data_bits = tag_data_bits();
      int             check_bits = tag_word_bits() - data_bits;
      int             bit_a;
      int             bit_b;
      int             earlier[bit [20:0]];
      bit [20:0]      tag_double;
      bit [20:0]      pay_single;
      int             side = $urandom % 2;
      loc_t           loc;
      settle();
      if (!find_entry(key, loc))
        $fatal(1, "tag_dbe: no entry");
      tag_double = {1'b1, TID_WASH, loc.sub, 3'd0, 12'(loc.set)};
      pay_single = {1'b0, TID_WASH, loc.sub, 3'd0, 12'(loc.set)};

      // two data bits, two check bits, or one of each
      case (round % 3)
        0: begin
          bit_a = $urandom % data_bits;
          do bit_b = $urandom % data_bits; while (bit_b == bit_a);
        end
        1: begin
          bit_a = data_bits + $urandom % check_bits;
          do bit_b = data_bits + $urandom % check_bits; while (bit_b == bit_a);
        end
        default: begin
          bit_a = $urandom % data_bits;
          bit_b = data_bits + $urandom % check_bits;
        end
      endcase
      inject_tag(loc.sub, loc.set, loc.way, bit_a, bit_b);
      tag_error[loc.sub][loc.set][loc.way] = 2;
      flip_payload(loc.sub, loc.set, loc.way, side, 0);
      payload_error[loc.sub][loc.set][loc.way][side] = 1;

      // a crossing buy on the key and an order of another key on the set
      earlier = reports_seen;
      probe = push(make_order(group, 16'd9, 0, 1020, SUR_POLICY_CANCEL_OLD));
      blanks(4);
      neighbour = push(order_on_key(key_in_set_of(loc.sub, loc.set), 0, 990, SUR_POLICY_CANCEL_OLD));
      settle();
      if (expects[probe].reason != SUR_RSN_ECC || expects[neighbour].reason != SUR_RSN_ECC)
        error($sformatf("tag_dbe: the model gives reasons %02h and %02h, not ECC", expects[probe].reason,
                        expects[neighbour].reason));
      if (seen_since(earlier, tag_double) != 2)
        error($sformatf("tag_dbe: %0d findings of the bad tag word, 2 expected", seen_since(earlier, tag_double)));
      if (seen_since(earlier, pay_single) != 0)
        error($sformatf("tag_dbe: an order counted the hidden payload word %0d times",
                        seen_since(earlier, pay_single)));

      // A WASH read of the way counts both words and sets both status bits.
      earlier = reports_seen;
      probe = push(make_read(loc.sub, loc.set, loc.way, side, 0));
      settle();
      if (expects[probe].status != 4'b0011)
        error($sformatf("tag_dbe: the model gives the WASH read status %04b", expects[probe].status));
      if (seen_since(earlier, pay_single) != 1 || seen_since(earlier, tag_double) != 1)
        error("tag_dbe: the WASH read did not count exactly its two words");

      // A close of the first order reads the payload word that WASH_LOC
      // names, whatever its tag holds, and frees the slot.
      earlier = reports_seen;
      void'(push(make_close(first)));
      settle();
      if (seen_since(earlier, pay_single) != 1 || seen_since(earlier, tag_double) != 0)
        error("tag_dbe: the close did not count exactly its payload word");
      if (!slots[loc.sub][loc.set][loc.way][1][1].valid || slots[loc.sub][loc.set][loc.way][1][0].valid)
        error("tag_dbe: the close did not free its slot in the model");

      // the last slot, and an order on the key after it
      case (round % 4)
        0: begin
          void'(push(make_close(last)));
          settle();
          after = push(make_order(group, 16'd9, 0, 990, SUR_POLICY_CANCEL_OLD));
        end
        1: begin
          void'(push(make_close(last)));
          after = push(make_order(group, 16'd9, 0, 990, SUR_POLICY_CANCEL_OLD));
        end
        2: begin
          flip_payload(loc.sub, loc.set, loc.way, side, 0);
          payload_error[loc.sub][loc.set][loc.way][side] = 1;
          probe = push(retire_of(last));
          settle();
          if (expects[probe].status[1:0] != 2'b10)
            error($sformatf("tag_dbe: the model gives the retire status %02b", expects[probe].status[1:0]));
          after = push(make_order(group, 16'd9, 0, 990, SUR_POLICY_CANCEL_OLD));
        end
        default: begin
          flip_payload(loc.sub, loc.set, loc.way, side, 0);
          payload_error[loc.sub][loc.set][loc.way][side] = 1;
          probe = push(make_clear(loc.sub, loc.set, loc.way));
          settle();
          if (expects[probe].status != 4'b0011)
            error($sformatf("tag_dbe: the model gives the WASH clear status %04b", expects[probe].status));
          after = push(make_order(group, 16'd9, 0, 990, SUR_POLICY_CANCEL_OLD));
        end
      endcase
      settle();
      if (tag_error[loc.sub][loc.set][loc.way] != 0)
        error("tag_dbe: the bad tag was not written");
      if (expects[after].reason != SUR_RSN_NONE)
        error($sformatf("tag_dbe: the order after the last slot has reason %02h", expects[after].reason));
    end
  endtask

  // Errors planted while the pipeline is idle, then random traffic that reads
  // and rewrites the faulty words, with the findings compared after each round
  task automatic scenario_ecc_traffic();
    int bit_a;
    int bit_b;
    groups = 2;
    symbols = 2;
    // retire_weight stays 0. The bench hands a retired handle out again,
    // which the gate never does, and a slot that a retire left behind at a
    // double-bit error would then hold a live handle twice.
    clear_weight = 3;
    fresh_guard = 1;
    for (int round = 0; round < 40; round++) begin
      for (int plant = 0; plant < 3; plant++) begin
        // mostly the sets of the keys in use and the handles of live orders
        bit [KEY_W-1:0] key = wash_key(group_base + $urandom % groups, symbol_base + $urandom % symbols);
        int  kind = $urandom % 3;
        int  sub = $urandom % 2;
        int  set = ($urandom % 4 == 0) ? $urandom % WASH_SETS : hash_set(key, sub);
        int  way = $urandom % WAYS;
        int  side = $urandom % 2;
        int  handle = pick_live();
        bit  double = ($urandom % 4 == 0);
        if (handle < 0 || $urandom % 4 == 0)
          handle = $urandom % ORDERS;
        case (kind)
          0: if (tag_error[sub][set][way] == 0) begin
            flip_tag(sub, set, way, double, bit_a, bit_b);
            tag_error[sub][set][way] = double ? 2 : 1;
          end
          1: if (payload_error[sub][set][way][side] == 0) begin
            flip_payload(sub, set, way, side, double, $urandom % 2);
            payload_error[sub][set][way][side] = double ? 2 : 1;
          end
          default: if (loc_error[handle] == 0) begin
            flip_loc(handle, double);
            loc_error[handle] = double ? 2 : 1;
          end
        endcase
      end
      random_left = 150;
      settle();
    end
    begin
      int findings = 0;
      foreach (reports_seen[k])
        findings += reports_seen[k];
      $display("ecc_traffic: %0d findings reported", findings);
      if (findings < 40 || reason_seen[SUR_RSN_ECC] == 0)
        error($sformatf("ecc_traffic: %0d findings and %0d ECC rejects, too few to test the reports", findings,
                        reason_seen[SUR_RSN_ECC]));
    end
  endtask

  // random mix
  task automatic scenario_random(int count);
    random_left = count;
    settle();
  endtask

  // ---------------------------------------------------------------------
  // main
  // ---------------------------------------------------------------------

  string scenario;
  int    count;

  initial begin
    rst_n = 1'b0;
    in_reset = 1;
    op_valid_p0 = 0;
    op_kind_p0 = SUR_OP_NONE;
    op_reason_p0 = 0;
    op_session_p0 = 0;
    op_desc_p0 = '0;
    ctl_table_p0 = 0;
    ctl_addr_p0 = 0;
    ctl_data_p0 = '0;
    csr_scrub_en = 0;
    map_group_p2 = 0;
    map_group_known_p2 = 0;
    map_policy_p5 = 0;
    wot_token_p11 = 0;
    wot_close_p10 = 0;
    wot_unmark_p10 = 0;
    vdt_commit_p11 = 0;
    vdt_mark_p11 = 0;
    last_order_cycle = -10;
    for (int g = 0; g < 4096; g++)
      group_policy[g] = $urandom % 4;
    for (int s = 0; s < DEPTH; s++)
      stage[s] = -1;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "random";
    if (!$value$plusargs("count=%d", count))
      count = 5000;
    void'($value$plusargs("clear_weight=%d", clear_weight));
    void'($value$plusargs("retire_weight=%d", retire_weight));
    check_hash_example();
    model_reset();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    wait (wsh_init_done === 1'b1);
    @(posedge clk);
    in_reset = 0;

    case (scenario)
      "side_full":   scenario_side_full();
      "set_full":    scenario_set_full();
      "same_key":    scenario_same_key();
      "equal_price": scenario_equal_price();
      "market":      scenario_market();
      "policy":      scenario_policy();
      "short":       scenario_short();
      "pending":     scenario_pending();
      "close":       scenario_close();
      "entry":       scenario_entry();
      "ecc":         scenario_ecc();
      "ecc_word":    scenario_ecc_word();
      "scrub_word":  scenario_scrub_word();
      "tag_dbe":     scenario_tag_dbe();
      "ecc_traffic": scenario_ecc_traffic();
      "reset":       scenario_reset();
      "stall":       scenario_stall();
      "clear":       scenario_clear();
      "clear_all":   scenario_clear_all();
      "retire":      scenario_retire();
      "burst":       scenario_burst();
      "overtaken":   scenario_overtaken();
      "write_ahead": scenario_write_ahead();
      "scrub":       scenario_scrub();
      "random":      scenario_random(count);
      "spread": begin
        placement_example();
        groups = 64;
        symbols = 32;
        scenario_random(count);
      end
      default:       $fatal(1, "unknown scenario %s", scenario);
    endcase
    settle();

    $display("scenario %s: %0d operations, %0d orders, %0d marks, %0d closes, %0d cycles, %0d stalled", scenario,
             launched, order_count, mark_count, close_count, cycle, stall_cycles);
    foreach (reason_seen[r])
      if (reason_seen[r] != 0)
        $display("  reason %02h: %0d", r, reason_seen[r]);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
