// Transaction-level reference model of the gate

class sur_order_rec;
  bit [2:0]  state;
  bit [16:0] gen;
  bit [3:0]  session;
  bit        sell;
  bit        short_sale;
  bit        market;
  bit        replacement;
  bit [15:0] account;
  bit [15:0] symbol;
  bit [15:0] link;
  bit        index_sub;
  bit [1:0]  index_way;
  bit [31:0] qty;
  bit [31:0] leaves;
  bit [31:0] exec_id;
  bit [63:0] price;
  bit [63:0] reservation;
  bit [63:0] clordid;
  // c24 of the packet that created the order
  longint    created_c24;

  function bit [SUR_ORD_W-1:0] pack();
    bit [SUR_ORD_W-1:0] rec;
    rec = '0;
    rec[SUR_ORD_STATE +: 3]        = state;
    rec[SUR_ORD_GEN +: 17]         = gen;
    rec[SUR_ORD_SESSION +: 4]      = session;
    rec[SUR_ORD_SIDE]              = sell;
    rec[SUR_ORD_IS_MARKET]         = market;
    rec[SUR_ORD_REPLACEMENT]       = replacement;
    rec[SUR_ORD_SHORT]             = short_sale;
    rec[SUR_ORD_ACCOUNT +: 16]     = account;
    rec[SUR_ORD_SYMBOL +: 16]      = symbol;
    rec[SUR_ORD_LINK +: 16]        = link;
    rec[SUR_ORD_INDEX_WAY +: 2]    = index_way;
    rec[SUR_ORD_INDEX_WAY + 2]     = index_sub;
    rec[SUR_ORD_QTY +: 32]         = qty;
    rec[SUR_ORD_LEAVES +: 32]      = leaves;
    rec[SUR_ORD_EXEC_ID +: 32]     = exec_id;
    rec[SUR_ORD_PRICE +: 64]       = price;
    rec[SUR_ORD_RESERVED +: 64]    = reservation;
    rec[SUR_ORD_CLORDID +: 64]     = clordid;
    return rec;
  endfunction
endclass

class sur_position_rec;
  bit               sub;
  int               set;
  int               way;
  bit signed [63:0] net;
  bit [63:0]        open_buy;
  bit [63:0]        open_sell;
  bit signed [47:0] locate;
  bit [47:0]        open_short;

  function bit [SUR_POS_W-1:0] pack();
    bit [SUR_POS_W-1:0] rec;
    rec = '0;
    rec[SUR_POS_NET +: 64]        = net;
    rec[SUR_POS_OPEN_BUY +: 64]   = open_buy;
    rec[SUR_POS_OPEN_SELL +: 64]  = open_sell;
    rec[SUR_POS_LOCATE +: 48]     = locate;
    rec[SUR_POS_OPEN_SHORT +: 48] = open_short;
    return rec;
  endfunction
endclass

// Locate arithmetic: a signed 48-bit sum that saturates at both ends
function automatic bit signed [47:0] sur_locate_add(bit signed [47:0] locate, bit signed [48:0] delta);
  bit signed [49:0] sum;
  sum = $signed({{2{locate[47]}}, locate}) + $signed({delta[48], delta});
  if (sum > $signed(50'(SUR_LOCATE_MAX)))
    return SUR_LOCATE_MAX;
  if (sum < -$signed(50'h0_8000_0000_0000))
    return SUR_LOCATE_MIN;
  return sum[47:0];
endfunction

class sur_wash_entry;
  bit [25:0] key;
  bit        sub;
  int        set;
  int        way;
  bit        slot_valid[32];
  int        slot_handle[32];
  bit [31:0] slot_token[32];
  bit [3:0]  slot_session[32];
  bit [63:0] slot_price[32];
  bit        slot_market[32];
  bit        slot_pending[32];
  bit        slot_short[32];
endclass

typedef struct packed {
  bit [11:0] wgroup;
  bit [15:0] working;
  bit [63:0] credit;
  bit [63:0] open_sell;
  bit [63:0] open_buy;
} sur_exposure_t;

class sur_model;
  sur_cfg cfg;
  sur_thr_model thr;

  // registers
  bit [1:0]  ctrl;
  bit [15:0] session_kill;
  bit [3:0]  irq_status;
  bit [3:0]  irq_enable;
  bit [63:0] stale_ns;
  bit [63:0] repeat_ns;
  bit [31:0] thr_interval;
  bit [31:0] thr_sess;
  bit [31:0] thr_acct;
  bit [31:0] seq_expect[16];
  bit [31:0] reason_count[256];
  bit [31:0] ecc_singles;
  bit [31:0] ecc_doubles;
  bit        err_valid;
  bit        err_double;
  bit [3:0]  err_table;
  bit [15:0] err_addr;
  bit [31:0] tbl_cmd_reg;
  bit [4:0]  tbl_status;
  bit [15:0] tbl_addr_reg;
  int unsigned ctl_count;
  int unsigned evt_count;

  // tables
  bit [SUR_ACC_W-1:0] acct_rec[int];
  bit [SUR_LIM_W-1:0] limit_rec[int];
  bit [SUR_GRP_W-1:0] group_rec[int];
  bit [89:0]          sym_rec[int];
  longint unsigned    sym_ref_lo[int];
  longint unsigned    sym_ref_hi[int];
  bit                 lock_bit[int];
  sur_exposure_t      expo[int];
  sur_position_rec    pos[bit [27:0]];
  bit [3:0]           pos_ways[int];
  sur_order_rec       ord[int];
  bit [16:0]          gen[int];
  int                 free_list[$];
  int                 index_map[bit [67:0]];
  bit [3:0]           index_ways[int];
  sur_wash_entry      wash[bit [25:0]];
  bit [7:0]           wash_ways[int];
  bit [25:0]          wash_at[int];
  bit [25:0]          wash_loc_key[int];
  int                 wash_loc_slot[int];
  bit [15:0]          wash_loc_place[int];
  bit [31:0]          execid_filter[int];
  int                 execid_next[int];

  // event operations: the beats the last one raised, and the first half of a replace reject
  bit [127:0]         event_beats[$];
  bit                 replace_reject_applied;
  bit [15:0]          replace_reject_handle;
  longint             event_cycle;
  int                 current_op;
  int                 early_reports;
  int                 alarms_raised[256];

  // injected memory errors: 1 single, 2 double, by {table, address}
  int fault[int];
  // the way of a WASH tag word that holds its error, by {table, address}, way 0 when absent
  int tag_way[int];

  // The payload word of a wash way is kept under an unused table id, at {sub-table, set, way}.
  // Its findings report as WASH at the set, like the tags.
  localparam bit [3:0] PAYLOAD = 4'd15;

  // Errors that a write has replaced, by {table, address}. Operations close behind the writer
  // still read the old word, because their read comes before the write lands.
  int     overtaken_kind[int];
  longint overtaken_launch[int];
  bit     overtaken_by_event[int];

  // Wash entries created or removed, with the launch of the operation that did it. An order
  // reads the payload word at the place its entry had six slots before its launch.
  bit [25:0] wash_move_key[$];
  longint    wash_move_launch[$];
  bit        wash_move_created[$];
  bit [15:0] wash_move_place[$];

  // Cycles from the acceptance of an event beat to the launch of its first operation. The gate
  // gives no launch cycle at its ports, so 1 (the earliest) unless a test has measured it.
  int event_latency;
  // Cycles from a TBL_CMD write to the cycle from which the command may launch, -1 when not
  // measured. WASH commands and ORDER writes then take their launch from it, as the packets
  // around them allow.
  int     cmd_latency;
  longint last_packet_launch;
  longint next_packet_launch;
  int     events_since_packet;
  // launch of the last WASH command or ORDER write, -1 when it was not placed
  longint cmd_launch_seen;

  // launch cycle of the operation being processed, for the overtaken words
  longint op_launch;
  bit     op_event;
  bit     op_timed;
  // the gate's verdict of the packet being processed, -1 for other operations
  int     op_observed;

  // totals for the summary
  int accepted;
  int shorts_accepted;
  int rejected;
  int error_count;

  function new(sur_cfg cfg);
    this.cfg = cfg;
    thr = new();
    event_latency = 1;
    cmd_latency   = -1;
    reset();
  endfunction

  function void reset();
    ctrl         = '0;
    session_kill = '0;
    irq_status   = '0;
    irq_enable   = '0;
    stale_ns     = 64'd1_000_000_000;
    repeat_ns    = '0;
    thr_interval = '0;
    thr_sess     = '0;
    thr_acct     = '0;
    foreach (seq_expect[s])
      seq_expect[s] = 32'd1;
    foreach (reason_count[r])
      reason_count[r] = '0;
    ecc_singles  = '0;
    ecc_doubles  = '0;
    err_valid    = 1'b0;
    err_double   = 1'b0;
    err_table    = '0;
    err_addr     = '0;
    tbl_cmd_reg  = '0;
    tbl_status   = '0;
    tbl_addr_reg = '0;
    ctl_count    = 0;
    evt_count    = 0;
    acct_rec.delete();
    limit_rec.delete();
    group_rec.delete();
    sym_rec.delete();
    sym_ref_lo.delete();
    sym_ref_hi.delete();
    lock_bit.delete();
    expo.delete();
    pos.delete();
    pos_ways.delete();
    ord.delete();
    gen.delete();
    free_list.delete();
    for (int handle = 0; handle < cfg.orders; handle++)
      free_list.push_back(handle);
    index_map.delete();
    index_ways.delete();
    wash.delete();
    wash_ways.delete();
    wash_at.delete();
    wash_loc_key.delete();
    wash_loc_slot.delete();
    wash_loc_place.delete();
    execid_filter.delete();
    execid_next.delete();
    event_beats.delete();
    replace_reject_applied = 1'b0;
    replace_reject_handle  = '0;
    event_cycle            = 0;
    fault.delete();
    tag_way.delete();
    overtaken_kind.delete();
    overtaken_launch.delete();
    overtaken_by_event.delete();
    wash_move_key.delete();
    wash_move_launch.delete();
    wash_move_created.delete();
    wash_move_place.delete();
    last_packet_launch  = -100;
    next_packet_launch  = -1;
    events_since_packet = 0;
    cmd_launch_seen     = -1;
    op_observed = -1;
    op_launch = 0;
    op_event  = 1'b0;
    op_timed  = 1'b0;
    thr.reset();
  endfunction

  function void model_error(string text);
    error_count++;
    $error("model: %s", text);
  endfunction

  // table access with zero defaults

  function bit [SUR_ACC_W-1:0] account_of(int account);
    return acct_rec.exists(account) ? acct_rec[account] : '0;
  endfunction

  function bit [SUR_LIM_W-1:0] limit_of(int index);
    return limit_rec.exists(index) ? limit_rec[index] : '0;
  endfunction

  function bit [SUR_GRP_W-1:0] group_of(int group);
    return group_rec.exists(group) ? group_rec[group] : '0;
  endfunction

  function bit [89:0] symbol_of(int symbol);
    return sym_rec.exists(symbol) ? sym_rec[symbol] : '0;
  endfunction

  function sur_exposure_t exposure_of(int account);
    return expo.exists(account) ? expo[account] : '0;
  endfunction

  function bit [16:0] gen_of(int handle);
    return gen.exists(handle) ? gen[handle] : '0;
  endfunction

  function bit [31:0] token_of(int handle);
    return {gen_of(handle), handle[14:0]};
  endfunction

  function bit locked(int account);
    if (fault_at(SUR_TID_LOCK, account >> 6) == 2)
      return 1'b1;
    return lock_bit.exists(account) ? lock_bit[account] : 1'b0;
  endfunction

  // hashed keys

  function bit [67:0] index_key(bit [3:0] session, bit [63:0] clordid);
    return {session, clordid};
  endfunction

  function int index_set(bit [67:0] key, int sub);
    return sur_hash(key, 68, cfg.index_w, sub);
  endfunction

  function bit [27:0] pos_key(bit [15:0] account, bit [15:0] symbol);
    return {symbol[13:0], account[13:0]};
  endfunction

  function int pos_set(bit [27:0] key, int sub);
    return sur_hash(key, 28, cfg.pos_w, sub);
  endfunction

  function bit [25:0] wash_key(bit [11:0] group, bit [15:0] symbol);
    return {group, symbol[13:0]};
  endfunction

  function int wash_set(bit [25:0] key, int sub);
    return sur_hash(key, 26, cfg.wash_w, sub);
  endfunction

  function bit [3:0] index_ways_of(int sub, int set);
    int slot = sub * cfg.index_sets + set;
    return index_ways.exists(slot) ? index_ways[slot] : '0;
  endfunction

  function bit [3:0] pos_ways_of(int sub, int set);
    int slot = sub * cfg.pos_sets + set;
    return pos_ways.exists(slot) ? pos_ways[slot] : '0;
  endfunction

  function int wash_place(int sub, int set, int way);
    return (sub * cfg.wash_sets + set) * SUR_WASH_WAYS + way;
  endfunction

  function bit [7:0] wash_ways_of(int sub, int set);
    int slot = sub * cfg.wash_sets + set;
    return wash_ways.exists(slot) ? wash_ways[slot] : '0;
  endfunction

  // memory errors

  function int fault_key(bit [3:0] table_id, bit [15:0] address);
    return {12'd0, table_id, address};
  endfunction

  function int fault_at(bit [3:0] table_id, bit [15:0] address);
    int key = fault_key(table_id, address);
    return fault.exists(key) ? fault[key] : 0;
  endfunction

  function void inject(bit [3:0] table_id, bit [15:0] address, int kind);
    if (kind == 0)
      fault.delete(fault_key(table_id, address));
    else if (fault_at(table_id, address) != 0)
      fault.delete(fault_key(table_id, address));
    else
      fault[fault_key(table_id, address)] = kind;
  endfunction

  function bit [15:0] payload_address(bit sub, int set, int way);
    return 16'(sub << 15 | set << 3 | way);
  endfunction

  function void inject_payload(bit sub, int set, int way, int kind);
    inject(PAYLOAD, payload_address(sub, set, way), kind);
  endfunction

  // an error in the tag of one way, which counts for the tag word of the whole set
  function void inject_tag(bit sub, int set, int way, int kind);
    int key = fault_key(SUR_TID_WASH, 16'(sub << 15 | set));
    inject(SUR_TID_WASH, 16'(sub << 15 | set), kind);
    if (fault.exists(key))
      tag_way[key] = way;
    else
      tag_way.delete(key);
  endfunction

  function int bad_tag_way(bit sub, int set);
    int key = fault_key(SUR_TID_WASH, 16'(sub << 15 | set));
    return tag_way.exists(key) ? tag_way[key] : 0;
  endfunction

  // A tag that reads with a double-bit error matches no key, so the entry in its way is not found.
  function bit tag_hides(sur_wash_entry went);
    return fault_at(SUR_TID_WASH, 16'(went.sub << 15 | went.set)) == 2 &&
           bad_tag_way(went.sub, went.set) == went.way;
  endfunction

  // the table and address a finding names
  function bit [19:0] reported(bit [3:0] table_id, bit [15:0] address);
    if (table_id == PAYLOAD)
      return {SUR_TID_WASH, address[15], 3'd0, address[14:3]};
    return {table_id, address};
  endfunction

  // A write with fresh check bits removes any error of the word. The operations that read it
  // before the write lands still count the old error.
  function void rewrite(bit [3:0] table_id, bit [15:0] address);
    int key;
    if (fault.size() == 0)
      return;
    key = fault_key(table_id, address);
    if (!fault.exists(key))
      return;
    if (op_timed && !overtaken_kind.exists(key)) begin
      overtaken_kind[key]     = fault[key];
      overtaken_launch[key]   = op_launch;
      overtaken_by_event[key] = op_event;
    end
    fault.delete(key);
  endfunction

  // A tag write replaces the error of its set's tag word only in the way that holds it.
  function void rewrite_tag(bit sub, int set, int way);
    if (bad_tag_way(sub, set) != way)
      return;
    rewrite(SUR_TID_WASH, 16'(sub << 15 | set));
    tag_way.delete(fault_key(SUR_TID_WASH, 16'(sub << 15 | set)));
  endfunction

  function void rewrite_payload(sur_wash_entry went);
    rewrite(PAYLOAD, payload_address(went.sub, went.set, went.way));
  endfunction

  // Operations that a write at P11 can overtake, by the stage at which each table is read (the
  // design's forwarding table). ACCOUNT, LIMIT, GROUP and SYMBOL are written only by commands at
  // the stage where orders read them.
  function int overtake_reach(bit [3:0] table_id, bit event_op);
    case (table_id)
      SUR_TID_INDEX:    return 11;
      SUR_TID_ORDER:    return event_op ? 11 : 7;
      SUR_TID_LOCK:     return 5;
      SUR_TID_EXPOSURE: return 6;
      SUR_TID_POSITION: return 6;
      SUR_TID_WASH:     return 9;
      PAYLOAD:          return 6;
      SUR_TID_WASH_LOC: return 11;
      SUR_TID_BUCKET:   return 6;
      SUR_TID_EXECID:   return 11;
      default:          return 0;
    endcase
  endfunction

  // Starts an operation launched in the given cycle. Untimed operations (table commands) are
  // never overtaken in the tests, which issue them while the gate is quiet.
  function void begin_op(longint launch, bit event_op, bit timed);
    int expired[$];
    op_launch = launch;
    op_event    = event_op;
    op_timed    = timed;
    op_observed = -1;
    if (!timed) begin
      overtaken_kind.delete();
      overtaken_launch.delete();
      overtaken_by_event.delete();
    end
    foreach (overtaken_launch[key])
      if (launch - overtaken_launch[key] > 16)
        expired.push_back(key);
    foreach (expired[i]) begin
      overtaken_kind.delete(expired[i]);
      overtaken_launch.delete(expired[i]);
      overtaken_by_event.delete(expired[i]);
    end
    while (wash_move_launch.size() > 0 && (!timed || launch - wash_move_launch[0] > 16)) begin
      void'(wash_move_key.pop_front());
      void'(wash_move_launch.pop_front());
      void'(wash_move_created.pop_front());
      void'(wash_move_place.pop_front());
    end
  endfunction

  function void wash_moved(sur_wash_entry went, bit created);
    if (!op_timed)
      return;
    wash_move_key.push_back(went.key);
    wash_move_launch.push_back(op_launch);
    wash_move_created.push_back(created);
    wash_move_place.push_back(payload_address(went.sub, went.set, went.way));
  endfunction

  // The payload word an order reads for its key, -1 for none. The place is the one the entry had
  // after the operations launched six or more slots ahead, so an entry created one to five slots
  // ahead is not read yet and one removed in that window is still read where it was.
  function int payload_read_place(bit [25:0] key, sur_wash_entry went);
    int place;
    place = went != null && !tag_hides(went) ? int'(payload_address(went.sub, went.set, went.way)) : -1;
    for (int i = wash_move_key.size() - 1; i >= 0; i--) begin
      longint distance = op_launch - wash_move_launch[i];
      if (wash_move_key[i] != key || distance < 1 || distance > 5)
        continue;
      place = wash_move_created[i] ? -1 : int'(wash_move_place[i]);
    end
    return place;
  endfunction

  // Error kind the current operation reads in a word, 0 for none. decides is 0 for an overtaken
  // word, whose double-bit error is counted and reported but decides nothing, except in an INDEX
  // way. The gate tracks index writes ahead by key and bucket, not by way, so a bad INDEX way
  // rejects the order even when a write ahead replaced it.
  function int word_error(bit [3:0] table_id, bit [15:0] address, output bit decides);
    int     key;
    longint distance;
    key     = fault_key(table_id, address);
    decides = 1'b1;
    if (fault.exists(key))
      return fault[key];
    decides = 1'b0;
    if (!op_timed || !overtaken_kind.exists(key))
      return 0;
    distance = op_launch - overtaken_launch[key];
    if (distance >= 1 && distance <= overtake_reach(table_id, op_event)) begin
      decides = table_id == SUR_TID_INDEX;
      return overtaken_kind[key];
    end
    // An event is placed in the cycle after its beat, and at rest it launches one cycle later, so
    // one slot past the window an order may still read a way that a close rewrote. There the
    // order takes the gate's answer, since the bad way decides.
    if (table_id == SUR_TID_INDEX && overtaken_by_event[key] && overtaken_kind[key] == 2 &&
        distance == overtake_reach(table_id, op_event) + 1 && op_observed == SUR_RSN_ECC) begin
      decides = 1'b1;
      return overtaken_kind[key];
    end
    return 0;
  endfunction

  function bit errors_possible();
    return fault.size() != 0 || overtaken_kind.size() != 0;
  endfunction

  // A scrub finding: counted and captured, and a single-bit word is written back corrected
  function void scrub_finding(bit [3:0] table_id, bit [15:0] address, bit double_error);
    capture_error(double_error, table_id, address);
    if (!double_error)
      fault.delete(fault_key(table_id, address));
  endfunction

  function bit [127:0] memory_beat(bit double_error, bit [3:0] table_id, bit [15:0] address, bit [31:0] stamp);
    return report_beat(double_error ? SUR_RJ_ALARM : SUR_RJ_NOTICE,
                       double_error ? SUR_RSN_ECC_DOUBLE : SUR_RSN_ECC_SINGLE, '0, '0, stamp, '0,
                       {12'd0, reported(table_id, address)});
  endfunction

  function void capture_error(bit double_error, bit [3:0] table_id, bit [15:0] address);
    {table_id, address} = reported(table_id, address);
    if (double_error) begin
      if (ecc_doubles != 32'hFFFF_FFFF)
        ecc_doubles++;
      irq_status[SUR_IRQ_ECC_DOUBLE] = 1'b1;
    end else begin
      if (ecc_singles != 32'hFFFF_FFFF)
        ecc_singles++;
      irq_status[SUR_IRQ_ECC_SINGLE] = 1'b1;
    end
    if (!err_valid) begin
      err_valid  = 1'b1;
      err_double = double_error;
      err_table  = table_id;
      err_addr   = address;
    end
  endfunction

  function bit [127:0] report_beat(bit [7:0] kind, bit [7:0] code, bit [3:0] session, bit [7:0] msg,
                                   bit [31:0] stamp, bit [31:0] token, bit [31:0] detail);
    bit [127:0] beat;
    beat = '0;
    beat[SUR_R_KIND +: 8]    = kind;
    beat[SUR_R_REASON +: 8]  = code;
    beat[SUR_R_SESSION +: 8] = {4'd0, session};
    beat[SUR_R_MSG +: 8]     = msg;
    beat[SUR_R_STAMP +: 32]  = stamp;
    beat[SUR_R_TOKEN +: 32]  = token;
    beat[SUR_R_DETAIL +: 32] = detail;
    return beat;
  endfunction

  // Reads the listed words for an order. Returns 1 when one has a double-bit error.
  function bit read_words(bit [3:0] tables[$], bit [15:0] addresses[$], bit [3:0] session, bit [7:0] msg,
                          bit [31:0] stamp, sur_verdict verdict);
    bit double_found;
    bit decides;
    int kind;
    double_found = 1'b0;
    foreach (tables[i]) begin
      kind = word_error(tables[i], addresses[i], decides);
      if (kind == 0)
        continue;
      capture_error(kind == 2, tables[i], addresses[i]);
      // memory-error reports carry no session or message, and STAMP as it was when queued
      if (kind == 2 && decides)
        double_found = 1'b1;
      verdict.notices.push_back(memory_beat(kind == 2, tables[i], addresses[i], stamp));
    end
    return double_found;
  endfunction

  // sanitizer

  function bit [7:0] sanitize(sur_packet packet, bit [511:0] desc, bit [3:0] session);
    int        beats;
    bit [7:0]  msg;
    bit [7:0]  side;
    bit [7:0]  otype;
    bit [3:0]  lot;
    bit [3:0]  tick;
    bit [31:0] qty;
    bit signed [63:0] price;
    bit        market;

    beats = packet.beats.size();
    if (beats == 1)
      return SUR_RSN_TRUNCATED;
    if (beats >= 3)
      return SUR_RSN_TOO_LONG;
    if (packet.beats[0].user[4] || packet.beats[1].user[4] || packet.beats[1].user[3:0] != session)
      return SUR_RSN_TUSER_ERROR;
    if (sur_crc32_bytes(desc, SUR_D_CRC_BYTES) != desc[SUR_D_CRC +: 32])
      return SUR_RSN_CRC;
    if (desc[SUR_D_SEQ +: 32] != seq_expect[session])
      return SUR_RSN_SEQUENCE;
    seq_expect[session] = seq_expect[session] + 1;

    msg    = desc[SUR_D_MSG +: 8];
    side   = desc[SUR_D_SIDE +: 8];
    otype  = desc[SUR_D_ORD_TYPE +: 8];
    lot    = desc[SUR_D_LOT_CODE +: 4];
    tick   = desc[SUR_D_TICK_CODE +: 4];
    qty    = desc[SUR_D_QTY +: 32];
    price  = desc[SUR_D_PRICE +: 64];
    market = otype == SUR_ORD_MARKET;
    if (msg != SUR_MSG_NEW && msg != SUR_MSG_CANCEL && msg != SUR_MSG_REPLACE)
      return SUR_RSN_MSG_TYPE;
    if (side != SUR_SIDE_BUY && side != SUR_SIDE_SELL && side != SUR_SIDE_SHORT)
      return SUR_RSN_SIDE;
    if (msg == SUR_MSG_CANCEL)
      return SUR_RSN_NONE;
    if (otype != SUR_ORD_LIMIT && otype != SUR_ORD_MARKET)
      return SUR_RSN_ORDER_TYPE;
    if (qty == 0)
      return SUR_RSN_QTY_ZERO;
    if (qty[31])
      return SUR_RSN_QTY_RANGE;
    if (lot > 3 || (qty % sur_lot_size(lot)) != 0)
      return SUR_RSN_LOT;
    if (tick > 4 || (!market && price > 0 && (price % $signed({1'b0, sur_tick_size(tick)})) != 0))
      return SUR_RSN_TICK;
    if ((!market && price <= 0) || (market && price != 0))
      return SUR_RSN_PRICE;
    return SUR_RSN_NONE;
  endfunction

  // reference age against STALE_NS: 0 fresh, 1 stale, 2 either
  function int stale_state(int symbol, longint unsigned launch_ns);
    longint unsigned lo;
    longint unsigned hi;
    lo = sym_ref_lo.exists(symbol) ? sym_ref_lo[symbol] : 0;
    hi = sym_ref_hi.exists(symbol) ? sym_ref_hi[symbol] : 0;
    if (hi > launch_ns && lo <= launch_ns) begin
      hi = launch_ns;
      sym_ref_hi[symbol] = hi;
    end
    if (launch_ns - hi > stale_ns && launch_ns - lo > stale_ns)
      return 1;
    if (launch_ns - hi <= stale_ns && launch_ns - lo <= stale_ns)
      return 0;
    return 2;
  endfunction

  // later checks and effects of one packet that passed the sanitizer

  function bit [7:0] check_order(bit [511:0] desc, bit [3:0] session, bit [31:0] stamp,
                                 longint unsigned launch_ns, int observed_reason, int packet_id,
                                 longint verdict_cycle, sur_verdict verdict);
    bit [7:0]           msg;
    bit                 is_new;
    bit                 is_cancel;
    bit                 is_replace;
    bit                 sell;
    bit                 short_sale;
    bit                 market;
    bit [3:0]           lot;
    bit [3:0]           tick;
    bit [15:0]          account;
    bit [15:0]          symbol;
    bit [31:0]          qty;
    bit signed [63:0]   price;
    bit [63:0]          clordid;
    bit [63:0]          origid;
    bit                 account_ok;
    bit                 symbol_ok;
    bit [SUR_ACC_W-1:0] arec;
    bit [11:0]          agroup;
    bit [11:0]          alimit;
    bit [SUR_LIM_W-1:0] lrec;
    bit [89:0]          srec;
    bit [67:0]          new_key;
    bit [67:0]          orig_key;
    int                 target;
    sur_order_rec       trec;
    sur_exposure_t      exp_rec;
    bit [27:0]          pkey;
    sur_position_rec    prec;
    bit [25:0]          wkey;
    sur_wash_entry      went;
    bit [3:0]           tables[$];
    bit [15:0]          addresses[$];
    bit                 account_double;
    bit                 double_found;
    bit signed [127:0]  ref_price;
    bit signed [127:0]  collar;
    bit signed [127:0]  distance;
    bit signed [127:0]  bound;
    bit signed [127:0]  product;
    bit [63:0]          notional;
    bit signed [127:0]  net;
    bit signed [127:0]  max_position;
    bit [127:0]         sum;
    int                 stale;
    int                 crossing[$];
    bit                 pending_cross;
    bit [1:0]           policy;
    int                 side_base;
    int                 opp_base;
    int                 taken;

    msg        = desc[SUR_D_MSG +: 8];
    is_new     = msg == SUR_MSG_NEW;
    is_cancel  = msg == SUR_MSG_CANCEL;
    is_replace = msg == SUR_MSG_REPLACE;
    short_sale = desc[SUR_D_SIDE +: 8] == SUR_SIDE_SHORT;
    sell       = desc[SUR_D_SIDE +: 8] == SUR_SIDE_SELL || short_sale;
    market     = desc[SUR_D_ORD_TYPE +: 8] == SUR_ORD_MARKET;
    lot        = desc[SUR_D_LOT_CODE +: 4];
    tick       = desc[SUR_D_TICK_CODE +: 4];
    account    = desc[SUR_D_ACCOUNT +: 16];
    symbol     = desc[SUR_D_SYMBOL +: 16];
    qty        = desc[SUR_D_QTY +: 32];
    price      = desc[SUR_D_PRICE +: 64];
    clordid    = desc[SUR_D_CLORDID +: 64];
    origid     = desc[SUR_D_ORIG_ID +: 64];
    account_ok = account < cfg.accounts;
    symbol_ok  = symbol < cfg.symbols;
    arec       = account_ok ? account_of(account) : '0;
    agroup     = arec[SUR_ACC_GROUP +: 12];
    alimit     = arec[SUR_ACC_LIMIT +: 12];
    lrec       = limit_of(alimit);
    srec       = symbol_ok ? symbol_of(symbol) : '0;
    new_key    = index_key(session, clordid);
    orig_key   = index_key(session, origid);
    target     = is_new ? -1 : (index_map.exists(orig_key) ? index_map[orig_key] : -1);
    trec       = target >= 0 ? ord[target] : null;
    exp_rec    = account_ok ? exposure_of(account) : '0;
    pkey       = pos_key(account, symbol);
    prec       = pos.exists(pkey) ? pos[pkey] : null;
    wkey       = wash_key(agroup, symbol);
    went       = wash.exists(wkey) ? wash[wkey] : null;

    // words used and their memory errors
    double_found = 1'b0;
    if (errors_possible()) begin
      account_double = account_ok && fault_at(SUR_TID_ACCOUNT, account) == 2;
      if (account_ok) begin
        tables.push_back(SUR_TID_ACCOUNT);
        addresses.push_back(account);
      end
      if (!is_cancel) begin
        if (account_ok) begin
          tables.push_back(SUR_TID_LOCK);
          addresses.push_back(account >> 6);
        end
        if (account_ok && !account_double) begin
          tables.push_back(SUR_TID_LIMIT);
          addresses.push_back(alimit);
          tables.push_back(SUR_TID_GROUP);
          addresses.push_back(agroup);
        end
        if (symbol_ok) begin
          tables.push_back(SUR_TID_SYMBOL);
          addresses.push_back(symbol);
        end
        for (int sub = 0; sub < 2; sub++) begin
          tables.push_back(SUR_TID_INDEX);
          addresses.push_back(16'(sub << 15 | index_set(new_key, sub)));
        end
        if (account_ok) begin
          tables.push_back(SUR_TID_EXPOSURE);
          addresses.push_back(account);
        end
        if (account_ok && symbol_ok)
          for (int sub = 0; sub < 2; sub++) begin
            tables.push_back(SUR_TID_POSITION);
            addresses.push_back(16'(sub << 15 | pos_set(pkey, sub)));
          end
        if (account_ok) begin
          tables.push_back(SUR_TID_BUCKET);
          addresses.push_back(account);
        end
        if (account_ok && !account_double && symbol_ok) begin
          for (int sub = 0; sub < 2; sub++) begin
            tables.push_back(SUR_TID_WASH);
            addresses.push_back(16'(sub << 15 | wash_set(wkey, sub)));
          end
          if (payload_read_place(wkey, went) >= 0) begin
            tables.push_back(PAYLOAD);
            addresses.push_back(16'(payload_read_place(wkey, went)));
          end
        end
      end
      if (!is_new) begin
        for (int sub = 0; sub < 2; sub++) begin
          tables.push_back(SUR_TID_INDEX);
          addresses.push_back(16'(sub << 15 | index_set(orig_key, sub)));
        end
        if (target >= 0) begin
          tables.push_back(SUR_TID_ORDER);
          addresses.push_back(target);
        end
      end
      double_found = read_words(tables, addresses, session, msg, stamp, verdict);
    end

    if (double_found) begin
      if (account_ok)
        set_lock(account);
      return SUR_RSN_ECC;
    end
    if (!account_ok || !arec[SUR_ACC_VALID])
      return SUR_RSN_ACCOUNT_UNKNOWN;
    if (!is_cancel) begin
      if (locked(account))
        return SUR_RSN_ACCOUNT_LOCKED;
      if (ctrl[SUR_CTRL_GLOBAL_KILL])
        return SUR_RSN_KILL_GLOBAL;
      if (session_kill[session])
        return SUR_RSN_KILL_SESSION;
      if (arec[SUR_ACC_KILL])
        return SUR_RSN_KILL_ACCOUNT;
      if (!symbol_ok || !srec[SUR_SYM_VALID])
        return SUR_RSN_SYMBOL_UNKNOWN;
      if (lot != srec[SUR_SYM_LOT +: 4] || tick != srec[SUR_SYM_TICK +: 4])
        return SUR_RSN_SYMBOL_RULE;
    end
    if (!is_new) begin
      if (trec == null)
        return SUR_RSN_UNKNOWN_ORDER;
      if (trec.account != account || trec.sell != sell || trec.short_sale != short_sale || trec.symbol != symbol ||
          (is_replace && trec.market != market))
        return SUR_RSN_ORDER_MISMATCH;
      if (trec.state == SUR_ST_CANCEL_SENT || trec.state == SUR_ST_REPLACE_SENT ||
          (trec.state == SUR_ST_SENT && trec.replacement))
        return SUR_RSN_ORDER_CLOSING;
    end
    if (is_cancel) begin
      trec.state = SUR_ST_CANCEL_SENT;
      rewrite(SUR_TID_ORDER, target);
      verdict.egr = egress_beat(SUR_EGR_CANCEL, desc, token_of(target), '0);
      return SUR_RSN_NONE;
    end

    if (index_map.exists(new_key))
      return SUR_RSN_DUPLICATE_ID;
    if (exp_rec.working != 0 && exp_rec.wgroup != agroup)
      return SUR_RSN_GROUP_MOVE;
    thr.check(session, account, desc, verdict_cycle - SUR_P_VERDICT, launch_ns, thr_sess, thr_acct, repeat_ns,
              observed_reason);
    if (thr.wrote)
      rewrite(SUR_TID_BUCKET, account);
    if (thr.reason != SUR_RSN_NONE)
      return thr.reason;
    if (!srec[SUR_SYM_REF_VALID] || $signed(srec[SUR_SYM_REF_PRICE +: 64]) <= 0)
      return SUR_RSN_REF_MISSING;
    stale = stale_state(symbol, launch_ns);
    if (stale == 2) begin
      stale = observed_reason == SUR_RSN_REF_STALE;
      if (stale)
        sym_ref_hi[symbol] = launch_ns - stale_ns - 1;
      else
        sym_ref_lo[symbol] = launch_ns - stale_ns;
    end
    if (stale == 1)
      return SUR_RSN_REF_STALE;

    ref_price = $signed(srec[SUR_SYM_REF_PRICE +: 64]);
    collar    = $signed({1'b0, srec[SUR_SYM_COLLAR +: 16]});
    if (!market) begin
      distance = $signed({{64{price[63]}}, price}) - ref_price;
      if (distance < 0)
        distance = -distance;
      if (distance * 10000 > ref_price * collar)
        return SUR_RSN_COLLAR;
    end
    if (qty > lrec[SUR_LIM_MAX_QTY +: 32])
      return SUR_RSN_QTY_LIMIT;

    if (market) begin
      bound   = ref_price + ((ref_price * collar + 8191) >>> 13);
      product = bound * $signed({96'd0, qty});
      if (bound >= 128'sh8000_0000_0000_0000)
        product = 128'sh8000_0000_0000_0000;
    end else begin
      bound   = $signed({{64{price[63]}}, price});
      product = bound * $signed({96'd0, qty});
    end
    notional = product >= 128'sh8000_0000_0000_0000 ? 64'h8000_0000_0000_0000 : product[63:0];
    if (product >= 128'sh8000_0000_0000_0000)
      return SUR_RSN_NOTIONAL_RANGE;
    if (notional > lrec[SUR_LIM_MAX_NOTIONAL +: 64])
      return SUR_RSN_NOTIONAL_LIMIT;
    if (exp_rec.working + 17'd1 > {1'b0, lrec[SUR_LIM_MAX_WORKING +: 16]})
      return SUR_RSN_WORKING_LIMIT;
    sum = {64'd0, exp_rec.open_buy} + notional;
    if (!sell && sum > lrec[SUR_LIM_MAX_BUY +: 64])
      return SUR_RSN_OPEN_BUY;
    sum = {64'd0, exp_rec.open_sell} + notional;
    if (sell && sum > lrec[SUR_LIM_MAX_SELL +: 64])
      return SUR_RSN_OPEN_SELL;
    sum = {64'd0, exp_rec.credit} + exp_rec.open_buy + exp_rec.open_sell + notional;
    if (sum > lrec[SUR_LIM_CREDIT +: 64])
      return SUR_RSN_CREDIT;
    max_position = $signed(lrec[SUR_LIM_MAX_POSITION +: 64]);
    net          = prec == null ? 0 : $signed(prec.net);
    if (sell)
      net = -net + (prec == null ? 0 : $signed({64'd0, prec.open_sell})) + $signed({96'd0, qty});
    else
      net = net + (prec == null ? 0 : $signed({64'd0, prec.open_buy})) + $signed({96'd0, qty});
    if (net > max_position)
      return SUR_RSN_POSITION;
    if (short_sale && !locate_covers(prec, qty))
      return SUR_RSN_LOCATE;
    if (desc[SUR_D_SIDE +: 8] == SUR_SIDE_SELL && arec[SUR_ACC_LONG_SALE] && !long_sale_covered(prec, qty))
      return SUR_RSN_LONG_SALE;
    if (index_ways_of(0, index_set(new_key, 0)) == 4'hF && index_ways_of(1, index_set(new_key, 1)) == 4'hF)
      return SUR_RSN_INDEX_FULL;
    if (free_list.size() == 0)
      return SUR_RSN_ORDERS_FULL;
    if (prec == null && pos_ways_of(0, pos_set(pkey, 0)) == 4'hF && pos_ways_of(1, pos_set(pkey, 1)) == 4'hF)
      return SUR_RSN_POSITION_FULL;
    if (went == null && wash_ways_of(0, wash_set(wkey, 0)) == 8'hFF &&
        wash_ways_of(1, wash_set(wkey, 1)) == 8'hFF)
      return SUR_RSN_WASH_SET_FULL;

    // wash side and cross
    side_base = sell ? 16 : 0;
    opp_base  = sell ? 0 : 16;
    if (went != null) begin
      taken = 0;
      for (int slot = 0; slot < 16; slot++)
        taken += went.slot_valid[side_base + slot];
      if (taken == 16)
        return SUR_RSN_WASH_SIDE_FULL;
      pending_cross = 1'b0;
      for (int slot = 0; slot < 16; slot++) begin
        int index = opp_base + slot;
        bit crosses;
        if (!went.slot_valid[index])
          continue;
        if (market || went.slot_market[index])
          crosses = 1'b1;
        else if (sell)
          crosses = $signed(went.slot_price[index]) >= price;
        else
          crosses = $signed(went.slot_price[index]) <= price;
        if (crosses) begin
          crossing.push_back(index);
          if (went.slot_pending[index])
            pending_cross = 1'b1;
        end
      end
      if (pending_cross)
        return SUR_RSN_WASH_PENDING;
      if (crossing.size() != 0) begin
        policy = group_of(agroup);
        if (policy == SUR_POLICY_CANCEL_OLD || policy == SUR_POLICY_BOTH)
          foreach (crossing[i]) begin
            sur_cancel_exp cancel = new();
            int            index  = crossing[i];
            sur_order_rec  rest   = ord[went.slot_handle[index]];
            went.slot_pending[index] = 1'b1;
            cancel.data                         = '0;
            cancel.data[SUR_G_MSG +: 8]         = SUR_EGR_GATE_CANCEL;
            cancel.data[SUR_G_SIDE +: 8]        = went.slot_short[index] ? SUR_SIDE_SHORT :
                                                  rest.sell ? SUR_SIDE_SELL : SUR_SIDE_BUY;
            cancel.data[SUR_G_TOKEN +: 32]      = went.slot_token[index];
            cancel.data[SUR_G_SYMBOL +: 16]     = rest.symbol;
            cancel.dest                         = went.slot_session[index];
            cancel.stamp                        = stamp;
            cancel.packet_id                    = packet_id;
            cancel.earliest                     = verdict_cycle;
            verdict.cancels.push_back(cancel);
          end
        if (policy == SUR_POLICY_CANCEL_OLD || policy == SUR_POLICY_BOTH)
          rewrite_payload(went);
        return policy == SUR_POLICY_CANCEL_OLD ? SUR_RSN_WASH_RETRY : SUR_RSN_WASH_CROSS;
      end
    end

    // accepted
    begin
      int            handle;
      sur_order_rec  rec;
      handle = free_list.pop_front();
      rec    = new();
      rec.state       = SUR_ST_SENT;
      rec.gen         = gen_of(handle);
      rec.session     = session;
      rec.sell        = sell;
      rec.short_sale  = short_sale;
      rec.market      = market;
      shorts_accepted += short_sale;
      rec.replacement = is_replace;
      rec.account     = account;
      rec.symbol      = symbol;
      rec.link        = is_replace ? 16'(target) : '0;
      rec.qty         = qty;
      rec.leaves      = qty;
      rec.exec_id     = '0;
      rec.price       = bound[63:0];
      rec.reservation = notional;
      rec.clordid     = clordid;
      rec.created_c24 = verdict_cycle;
      insert_index(new_key, handle, rec);
      ord[handle] = rec;
      rewrite(SUR_TID_ORDER, handle);

      if (exp_rec.working == 0)
        exp_rec.wgroup = agroup;
      exp_rec.working = exp_rec.working + 1;
      if (sell)
        exp_rec.open_sell = exp_rec.open_sell + notional;
      else
        exp_rec.open_buy = exp_rec.open_buy + notional;
      expo[account] = exp_rec;
      rewrite(SUR_TID_EXPOSURE, account);

      if (prec == null)
        prec = insert_position(pkey);
      if (sell)
        prec.open_sell = prec.open_sell + qty;
      else
        prec.open_buy = prec.open_buy + qty;
      if (short_sale)
        prec.open_short = prec.open_short + qty;
      rewrite(SUR_TID_POSITION, 16'(prec.sub << 15 | prec.set));

      if (went == null)
        went = insert_wash(wkey);
      for (int slot = 0; slot < 16; slot++)
        if (!went.slot_valid[side_base + slot]) begin
          went.slot_valid[side_base + slot]   = 1'b1;
          went.slot_handle[side_base + slot]  = handle;
          went.slot_token[side_base + slot]   = token_of(handle);
          went.slot_session[side_base + slot] = session;
          went.slot_price[side_base + slot]   = market ? 64'd0 : price;
          went.slot_market[side_base + slot]  = market;
          went.slot_pending[side_base + slot] = 1'b0;
          went.slot_short[side_base + slot]   = short_sale;
          wash_loc_key[handle]   = wkey;
          wash_loc_slot[handle]  = side_base + slot;
          wash_loc_place[handle] = payload_address(went.sub, went.set, went.way);
          rewrite(SUR_TID_WASH_LOC, 16'(handle));
          break;
        end
      rewrite_payload(went);

      thr.accept(account, desc, launch_ns);
      rewrite(SUR_TID_BUCKET, account);

      if (is_replace) begin
        trec.state = SUR_ST_REPLACE_SENT;
        trec.link  = 16'(handle);
        rewrite(SUR_TID_ORDER, target);
        verdict.egr = egress_beat(SUR_EGR_REPLACE, desc, token_of(handle), token_of(target));
      end else begin
        verdict.egr = egress_beat(SUR_EGR_NEW, desc, token_of(handle), '0);
      end
    end
    return SUR_RSN_NONE;
  endfunction

  // short sales and long sales against the pair's position, a missing entry counting as zero

  // The sums are taken wide enough not to wrap, and the sign bit of the margin decides.
  function bit locate_covers(sur_position_rec prec, bit [31:0] qty);
    bit [49:0] margin;
    if (prec == null)
      return qty == 0;
    margin = {{2{prec.locate[47]}}, prec.locate} - {2'd0, prec.open_short} - {18'd0, qty};
    return !margin[49];
  endfunction

  function bit long_sale_covered(sur_position_rec prec, bit [31:0] qty);
    bit [127:0] held;
    if (prec == null)
      return qty == 0;
    held = {{64{prec.net[63]}}, prec.net} - {64'd0, prec.open_sell} + {80'd0, prec.open_short} - {96'd0, qty};
    return !held[127];
  endfunction

  // A word with a double-bit error reads as all locked and is rewritten that way.
  function void set_lock(bit [15:0] account);
    if (fault_at(SUR_TID_LOCK, account >> 6) == 2)
      for (int bit_index = 0; bit_index < 64; bit_index++)
        lock_bit[(account & ~63) + bit_index] = 1'b1;
    lock_bit[account] = 1'b1;
    rewrite(SUR_TID_LOCK, account >> 6);
  endfunction

  function void insert_index(bit [67:0] key, int handle, sur_order_rec rec);
    int       sets[2];
    bit [3:0] ways[2];
    int       sub;
    int       way;
    for (int i = 0; i < 2; i++) begin
      sets[i] = index_set(key, i);
      ways[i] = index_ways_of(i, sets[i]);
    end
    sub = sur_popcount({12'd0, ways[1]}) < sur_popcount({12'd0, ways[0]}) ? 1 : 0;
    way = sur_lowest_zero({12'hFFF, ways[sub]});
    ways[sub][way] = 1'b1;
    index_ways[sub * cfg.index_sets + sets[sub]] = ways[sub];
    index_map[key] = handle;
    rec.index_sub  = sub[0];
    rec.index_way  = way[1:0];
    rewrite(SUR_TID_INDEX, 16'(sub << 15 | sets[sub]));
  endfunction

  function sur_position_rec insert_position(bit [27:0] key);
    sur_position_rec prec = new();
    int              sets[2];
    bit [3:0]        ways[2];
    for (int i = 0; i < 2; i++) begin
      sets[i] = pos_set(key, i);
      ways[i] = pos_ways_of(i, sets[i]);
    end
    prec.sub = sur_popcount({12'd0, ways[1]}) < sur_popcount({12'd0, ways[0]});
    prec.set = sets[prec.sub];
    prec.way = sur_lowest_zero({12'hFFF, ways[prec.sub]});
    ways[prec.sub][prec.way] = 1'b1;
    pos_ways[prec.sub * cfg.pos_sets + prec.set] = ways[prec.sub];
    prec.net       = '0;
    prec.open_buy  = '0;
    prec.open_sell = '0;
    prec.locate    = '0;
    prec.open_short = '0;
    pos[key] = prec;
    return prec;
  endfunction

  function sur_wash_entry insert_wash(bit [25:0] key);
    sur_wash_entry went = new();
    int            sets[2];
    bit [7:0]      ways[2];
    for (int i = 0; i < 2; i++) begin
      sets[i] = wash_set(key, i);
      ways[i] = wash_ways_of(i, sets[i]);
    end
    went.sub = sur_popcount({8'd0, ways[1]}) < sur_popcount({8'd0, ways[0]});
    went.set = sets[went.sub];
    went.way = sur_lowest_zero({8'hFF, ways[went.sub]});
    went.key = key;
    ways[went.sub][went.way] = 1'b1;
    wash_ways[went.sub * cfg.wash_sets + went.set] = ways[went.sub];
    wash[key] = went;
    wash_at[wash_place(went.sub, went.set, went.way)] = key;
    rewrite_tag(went.sub, went.set, went.way);
    wash_moved(went, 1'b1);
    return went;
  endfunction

  function bit [255:0] egress_beat(bit [7:0] kind, bit [511:0] desc, bit [31:0] token, bit [31:0] orig_token);
    bit [255:0] beat;
    beat = '0;
    beat[SUR_G_MSG +: 8]        = kind;
    beat[SUR_G_SIDE +: 8]       = desc[SUR_D_SIDE +: 8];
    beat[SUR_G_TOKEN +: 32]     = token;
    beat[SUR_G_ORIG_TOKEN +: 32] = orig_token;
    beat[SUR_G_ACCOUNT +: 16]   = desc[SUR_D_ACCOUNT +: 16];
    beat[SUR_G_SYMBOL +: 16]    = desc[SUR_D_SYMBOL +: 16];
    beat[SUR_G_CLORDID_LO +: 32] = desc[SUR_D_CLORDID +: 32];
    if (kind != SUR_EGR_CANCEL) begin
      beat[SUR_G_ORD_TYPE +: 8] = desc[SUR_D_ORD_TYPE +: 8];
      beat[SUR_G_PRICE +: 64]   = desc[SUR_D_PRICE +: 64];
      beat[SUR_G_QTY +: 32]     = desc[SUR_D_QTY +: 32];
    end
    return beat;
  endfunction

  // One packet in launch order. stamp is the stamp the gate gave it.
  function sur_verdict process_packet(sur_packet packet, bit [31:0] stamp, longint unsigned launch_ns,
                                      int observed_reason, longint verdict_cycle);
    sur_verdict verdict = new();
    bit [511:0] desc;
    bit [3:0]   session;
    bit [7:0]   reason;

    session = packet.beats[0].user[3:0];
    desc    = '0;
    desc[255:0] = packet.beats[0].data;
    if (packet.beats.size() >= 2)
      desc[511:256] = packet.beats[1].data;

    begin_op(packet.last_cycle + SUR_LAUNCH_CYCLE, 1'b0, 1'b1);
    last_packet_launch  = op_launch;
    events_since_packet = 0;
    op_observed = observed_reason;
    reason = sanitize(packet, desc, session);
    if (reason == SUR_RSN_NONE)
      reason = check_order(desc, session, stamp, launch_ns, observed_reason, packet.id, verdict_cycle, verdict);

    verdict.reason = reason;
    verdict.accept = reason == SUR_RSN_NONE;
    verdict.dest   = session;
    if (verdict.accept) begin
      accepted++;
    end else begin
      rejected++;
      verdict.rej = report_beat(SUR_RJ_REJECT, reason, session, packet.beats[0].data[7:0], stamp, '0, '0);
      verdict.rej[SUR_R_CLORDID +: 64] = packet.beats[0].data[SUR_D_CLORDID +: 64];
    end
    if (reason_count[reason] != 32'hFFFF_FFFF)
      reason_count[reason]++;
    return verdict;
  endfunction

  // events

  // EV_GARBAGE rule of one single-beat frame
  function bit event_garbage(bit [255:0] data, bit error_seen);
    bit [7:0]  kind;
    bit signed [63:0] price;
    kind  = data[SUR_E_TYPE +: 8];
    price = data[SUR_E_PRICE +: 64];
    if (error_seen || kind < 1 || kind > 9)
      return 1'b1;
    if (kind == SUR_EV_REF_PRICE)
      return data[SUR_E_SYMBOL +: 16] >= cfg.symbols || price <= 0;
    return data[SUR_E_SESSION +: 8] > 15 || data[SUR_E_EXEC_ID +: 32] == 0 ||
           (kind == SUR_EV_FILL && (data[SUR_E_FILL_QTY +: 32] == 0 || data[SUR_E_FILL_QTY + 31] || price <= 0));
  endfunction

  // Operations of one event frame: a replace ack and a replace reject launch as two
  function int event_ops(bit [255:0] data, bit garbage);
    if (garbage)
      return 1;
    return data[SUR_E_TYPE +: 8] == SUR_EV_REPLACE_ACK || data[SUR_E_TYPE +: 8] == SUR_EV_REPLACE_REJ ? 2 : 1;
  endfunction

  // One event operation in launch order. The alarms and memory-error reports it raises are left
  // in event_beats.
  function void process_event_op(bit [255:0] data, bit garbage, int op, bit [31:0] stamp,
                                 longint unsigned launch_lo, longint unsigned launch_hi);
    bit [7:0]  kind;
    bit [15:0] symbol;
    bit signed [63:0] price;

    kind    = data[SUR_E_TYPE +: 8];
    symbol  = data[SUR_E_SYMBOL +: 16];
    price   = data[SUR_E_PRICE +: 64];
    // the event launches at the earliest in the cycle after its last beat
    begin_op(event_cycle + event_latency + op - 1, 1'b1, 1'b1);
    events_since_packet++;
    evt_count++;
    current_op = op;
    if (garbage) begin
      return_alarm(data, stamp, SUR_RSN_EV_GARBAGE, '0);
      return;
    end
    if (kind != SUR_EV_REF_PRICE) begin
      process_report_op(data, op, stamp);
      return;
    end
    if (fault_at(SUR_TID_SYMBOL, symbol) != 0)
      model_error("memory errors in the symbol table during reference price events are not modelled");
    begin
      bit [89:0] rec = symbol_of(symbol);
      rec[SUR_SYM_REF_VALID]       = 1'b1;
      rec[SUR_SYM_REF_PRICE +: 64] = price;
      sym_rec[symbol] = rec;
    end
    sym_ref_lo[symbol] = launch_lo;
    sym_ref_hi[symbol] = launch_hi;
  endfunction

  // Memory errors of the words an execution report reads. Returns 1 for a double-bit error.
  function bit event_reads(bit [3:0] tables[$], bit [15:0] addresses[$], bit [31:0] stamp);
    bit double_found;
    bit decides;
    int kind;
    double_found = 1'b0;
    foreach (tables[i]) begin
      kind = word_error(tables[i], addresses[i], decides);
      if (kind == 0)
        continue;
      capture_error(kind == 2, tables[i], addresses[i]);
      if (kind == 2 && decides)
        double_found = 1'b1;
      event_beats.push_back(memory_beat(kind == 2, tables[i], addresses[i], stamp));
    end
    return double_found;
  endfunction

  // Does the report close its order or clear a wash mark, if it is applied?
  function bit report_closes(bit [255:0] data, int op, sur_order_rec rec);
    bit [7:0] kind = data[SUR_E_TYPE +: 8];
    case (kind)
      SUR_EV_FILL:        return data[SUR_E_FILL_QTY +: 32] >= rec.leaves;
      SUR_EV_CANCEL_ACK, SUR_EV_UNSOL_CANCEL, SUR_EV_EXCH_REJECT: return 1'b1;
      SUR_EV_CANCEL_REJ:  return data[SUR_E_SYMBOL];
      SUR_EV_REPLACE_ACK: return op == 1 || data[SUR_E_LEAVES +: 32] == 0;
      SUR_EV_REPLACE_REJ: return op == 1;
      default:            return 1'b0;
    endcase
  endfunction

  // The alarm carries the token of the order the operation acts on: token 2 for the second
  // operation of a replace answer.
  function bit [127:0] event_alarm(bit [255:0] data, bit [31:0] stamp, bit [7:0] code, bit [31:0] detail,
                                   int op = 1);
    bit [127:0] beat;
    irq_status[SUR_IRQ_ALARM] = 1'b1;
    beat = report_beat(SUR_RJ_ALARM, code, data[SUR_E_SESSION +: 4], data[SUR_E_TYPE +: 8], stamp,
                       op == 2 ? data[SUR_E_TOKEN2 +: 32] : data[SUR_E_TOKEN +: 32], detail);
    // the whole session byte, which a garbage event may have above 15
    beat[SUR_R_SESSION +: 8] = data[SUR_E_SESSION +: 8];
    event_beats.push_back(beat);
    alarms_raised[code]++;
    return beat;
  endfunction

  // Execution reports
  function void process_report_op(bit [255:0] data, int op, bit [31:0] stamp);
    bit [7:0]     kind;
    bit [31:0]    token;
    int           handle;
    bit [31:0]    leaves;
    bit [31:0]    exec_id;
    bit [31:0]    fill_qty;
    bit           in_range;
    bit           live;
    sur_order_rec rec;
    bit [3:0]     tables[$];
    bit [15:0]    addresses[$];
    bit           order_double;
    bit           after_double;
    bit           execid_double;
    bit [7:0]     failure;
    bit [31:0]    detail;

    current_op = op;
    kind     = data[SUR_E_TYPE +: 8];
    token    = (kind == SUR_EV_REPLACE_ACK || kind == SUR_EV_REPLACE_REJ) && op == 2 ?
               data[SUR_E_TOKEN2 +: 32] : data[SUR_E_TOKEN +: 32];
    handle   = token[14:0];
    leaves   = data[SUR_E_LEAVES +: 32];
    exec_id  = data[SUR_E_EXEC_ID +: 32];
    fill_qty = data[SUR_E_FILL_QTY +: 32];
    in_range = handle < cfg.orders;
    rec      = in_range && ord.exists(handle) ? ord[handle] : null;
    live     = rec != null && rec.state != SUR_ST_FREE;

    // the second operation of a replace reject puts the original of token 2's generation back to work
    if (kind == SUR_EV_REPLACE_REJ && op == 2) begin
      bit applied = replace_reject_applied;
      replace_reject_applied = 1'b0;
      if (!in_range)
        return;
      tables.push_back(SUR_TID_ORDER);
      addresses.push_back(16'(handle));
      if (event_reads(tables, addresses, stamp))
        return;
      if (applied && live && rec.gen == token[31:15] && rec.state == SUR_ST_REPLACE_SENT &&
          rec.link == replace_reject_handle) begin
        rec.state = SUR_ST_WORKING;
        rewrite(SUR_TID_ORDER, handle);
      end
      return;
    end
    if (kind == SUR_EV_REPLACE_REJ)
      replace_reject_applied = 1'b0;

    // words read: the record, then the words named by it
    order_double  = 1'b0;
    after_double  = 1'b0;
    execid_double = 1'b0;
    if (in_range) begin
      sur_order_rec named;
      bit [27:0]    pkey;
      named = rec;
      if (named == null)
        named = new();
      pkey = pos_key(named.account, named.symbol);
      tables.push_back(SUR_TID_ORDER);
      addresses.push_back(16'(handle));
      order_double = event_reads(tables, addresses, stamp);
      tables.delete();
      addresses.delete();
      tables.push_back(SUR_TID_EXPOSURE);
      addresses.push_back(named.account);
      for (int sub = 0; sub < 2; sub++) begin
        tables.push_back(SUR_TID_POSITION);
        addresses.push_back(16'(sub << 15 | pos_set(pkey, sub)));
      end
      after_double = event_reads(tables, addresses, stamp);
      if (op == 1) begin
        tables.delete();
        addresses.delete();
        tables.push_back(SUR_TID_EXECID);
        addresses.push_back(16'(sur_fold(exec_id, 32, 11)));
        execid_double = event_reads(tables, addresses, stamp);
      end
    end
    failure = report_failure(data, op, rec, live, token, detail);

    // WASH_LOC and the payload word at the place it names, whatever the tag of that way holds,
    // only for a report that passed its checks and closes its order or clears its mark
    if (in_range && !order_double && !execid_double && failure == 0 && report_closes(data, op, rec)) begin
      tables.delete();
      addresses.delete();
      tables.push_back(SUR_TID_WASH_LOC);
      addresses.push_back(16'(handle));
      if (wash_loc_place.exists(handle) && fault_at(SUR_TID_WASH_LOC, 16'(handle)) != 2) begin
        tables.push_back(PAYLOAD);
        addresses.push_back(wash_loc_place[handle]);
      end
      after_double |= event_reads(tables, addresses, stamp);
    end
    if (order_double)
      return;
    if ((after_double || execid_double) && live && rec.gen == token[31:15]) begin
      set_lock(rec.account);
      return;
    end

    // checks in their priority
    if (failure == SUR_RSN_EV_UNKNOWN || failure == SUR_RSN_EV_STALE) begin
      return_alarm(data, stamp, failure, detail);
      return;
    end
    // Free case of Requests that meet (row 25), which no exchange causes: the test must not either.
    if (event_cycle < rec.created_c24) begin
      early_reports++;
      model_error($sformatf("stimulus: the %s accepted at %0d names token 0x%08h, created by a packet whose c24 is %0d",
                            sur_event_name(kind), event_cycle, token, rec.created_c24));
    end
    if (failure != 0) begin
      return_alarm(data, stamp, failure, detail);
      return;
    end

    // applied. A gated cancel reject changes nothing in the order, so its ID goes to the filter only.
    if (!(kind == SUR_EV_CANCEL_REJ && data[SUR_E_SYMBOL])) begin
      rec.exec_id = exec_id;
      rewrite(SUR_TID_ORDER, handle);
    end
    if (!(kind == SUR_EV_REPLACE_ACK && op == 2))
      execid_insert(exec_id);
    case (kind)
      SUR_EV_ACK:
        if (rec.state == SUR_ST_SENT)
          rec.state = SUR_ST_WORKING;
      SUR_EV_FILL: begin
        if (fill_qty > rec.leaves)
          return_alarm(data, stamp, SUR_RSN_EV_OVERFILL, rec.leaves);
        apply_fill(handle, fill_qty, data[SUR_E_PRICE +: 64]);
      end
      SUR_EV_CANCEL_REJ:
        if (data[SUR_E_SYMBOL])
          clear_wash_mark(handle);
        else if (rec.state == SUR_ST_CANCEL_SENT)
          rec.state = SUR_ST_WORKING;
      SUR_EV_REPLACE_ACK:
        if (op == 1)
          close_order(handle);
        else
          apply_replace_leaves(handle, leaves);
      SUR_EV_REPLACE_REJ: begin
        replace_reject_applied = 1'b1;
        replace_reject_handle  = 16'(handle);
        close_order(handle);
      end
      default: close_order(handle);
    endcase
  endfunction

  // The first of the checks from EV_UNKNOWN to EV_STATE that the report fails, 0 when it passes
  function bit [7:0] report_failure(bit [255:0] data, int op, sur_order_rec rec, bit live, bit [31:0] token,
                                    output bit [31:0] detail);
    bit [7:0]  kind;
    bit [31:0] leaves;
    bit [31:0] exec_id;
    bit [31:0] fill_qty;
    bit [31:0] expect_leaves;
    bit        check_leaves;
    bit        sent_r;
    bit        allowed;
    kind     = data[SUR_E_TYPE +: 8];
    leaves   = data[SUR_E_LEAVES +: 32];
    exec_id  = data[SUR_E_EXEC_ID +: 32];
    fill_qty = data[SUR_E_FILL_QTY +: 32];
    detail   = '0;
    if (!live)
      return SUR_RSN_EV_UNKNOWN;
    if (rec.gen != token[31:15]) begin
      detail = token_of(token[14:0]);
      return SUR_RSN_EV_STALE;
    end
    if (rec.session != data[SUR_E_SESSION +: 4] || !id_matches(data, op, rec)) begin
      detail = rec.clordid[31:0];
      return SUR_RSN_EV_MISMATCH;
    end

    check_leaves  = 1'b1;
    expect_leaves = rec.leaves;
    case (kind)
      SUR_EV_FILL: begin
        check_leaves  = fill_qty <= rec.leaves;
        expect_leaves = rec.leaves - fill_qty;
      end
      SUR_EV_CANCEL_ACK, SUR_EV_UNSOL_CANCEL, SUR_EV_EXCH_REJECT: expect_leaves = '0;
      SUR_EV_REPLACE_ACK: check_leaves = op == 2;
      SUR_EV_REPLACE_REJ: check_leaves = 1'b0;
      default: ;
    endcase
    if (check_leaves && (kind == SUR_EV_REPLACE_ACK ? leaves > rec.leaves : leaves != expect_leaves)) begin
      detail = rec.leaves;
      return SUR_RSN_EV_LEAVES;
    end
    if (exec_id == rec.exec_id || (!(kind == SUR_EV_REPLACE_ACK && op == 2) && execid_seen(exec_id))) begin
      detail = exec_id;
      return SUR_RSN_EV_DUP_EXEC;
    end

    sent_r = rec.state == SUR_ST_SENT && rec.replacement;
    case (kind)
      SUR_EV_ACK:         allowed = !sent_r && rec.state != SUR_ST_WORKING;
      SUR_EV_CANCEL_REJ:  allowed = 1'b1;
      SUR_EV_REPLACE_ACK: allowed = op == 1 ? rec.state == SUR_ST_REPLACE_SENT : sent_r;
      SUR_EV_REPLACE_REJ: allowed = sent_r;
      default:            allowed = !sent_r;
    endcase
    if (!allowed) begin
      detail = {28'd0, rec.replacement, rec.state};
      return SUR_RSN_EV_STATE;
    end
    return 0;
  endfunction

  function void return_alarm(bit [255:0] data, bit [31:0] stamp, bit [7:0] code, bit [31:0] detail);
    void'(event_alarm(data, stamp, code, detail, current_op));
  endfunction

  // Client order ID check of one operation
  function bit id_matches(bit [255:0] data, int op, sur_order_rec rec);
    bit [7:0] kind = data[SUR_E_TYPE +: 8];
    if (kind == SUR_EV_REPLACE_ACK && op == 1)
      return {1'b0, data[SUR_E_TOKEN2 +: 15]} == rec.link;
    if ((kind == SUR_EV_REPLACE_ACK && op == 2) || kind == SUR_EV_REPLACE_REJ)
      return data[SUR_E_NEW_ID_LO +: 32] == rec.clordid[31:0];
    return data[SUR_E_CLORDID_LO +: 32] == rec.clordid[31:0];
  endfunction

  // A fill of qty at price. Above the leaves it releases exactly the leaves, but the whole fill
  // counts toward the position and credit use.
  function void apply_fill(int handle, bit [31:0] qty, bit [63:0] price);
    sur_order_rec  rec;
    sur_exposure_t exp_rec;
    bit [27:0]     pkey;
    bit [31:0]     part;
    bit [63:0]     freed;
    bit [127:0]    credit;
    rec     = ord[handle];
    part    = qty > rec.leaves ? rec.leaves : qty;
    freed = 64'(part) * rec.price;
    exp_rec = exposure_of(rec.account);
    if (rec.sell)
      exp_rec.open_sell = exp_rec.open_sell - freed;
    else
      exp_rec.open_buy = exp_rec.open_buy - freed;
    credit = 128'(exp_rec.credit) + 128'(qty) * 128'(price);
    exp_rec.credit = credit[127:64] != 0 ? 64'hFFFF_FFFF_FFFF_FFFF : credit[63:0];
    expo[rec.account] = exp_rec;
    rewrite(SUR_TID_EXPOSURE, rec.account);
    pkey = pos_key(rec.account, rec.symbol);
    if (pos.exists(pkey)) begin
      if (rec.sell) begin
        pos[pkey].open_sell = pos[pkey].open_sell - part;
        pos[pkey].net       = pos[pkey].net - $signed(64'(qty));
      end else begin
        pos[pkey].open_buy = pos[pkey].open_buy - part;
        pos[pkey].net      = pos[pkey].net + $signed(64'(qty));
      end
      if (rec.short_sale) begin
        pos[pkey].open_short = pos[pkey].open_short - part;
        pos[pkey].locate     = sur_locate_add(pos[pkey].locate, -$signed({17'd0, qty}));
      end
      rewrite(SUR_TID_POSITION, 16'(pos[pkey].sub << 15 | pos[pkey].set));
    end else begin
      model_error($sformatf("fill of handle %0d without a position entry", handle));
    end
    rec.leaves      = rec.leaves - part;
    rec.reservation = rec.reservation - freed;
    if (rec.leaves == 0)
      close_order(handle);
    else if (rec.state == SUR_ST_SENT)
      rec.state = SUR_ST_WORKING;
  endfunction

  // Second replace ack operation: the replacement's leaves become the exchange's figure
  function void apply_replace_leaves(int handle, bit [31:0] leaves);
    sur_order_rec  rec;
    sur_exposure_t exp_rec;
    bit [27:0]     pkey;
    bit [31:0]     part;
    bit [63:0]     freed;
    rec     = ord[handle];
    part    = rec.leaves - leaves;
    freed = 64'(part) * rec.price;
    exp_rec = exposure_of(rec.account);
    if (rec.sell)
      exp_rec.open_sell = exp_rec.open_sell - freed;
    else
      exp_rec.open_buy = exp_rec.open_buy - freed;
    expo[rec.account] = exp_rec;
    rewrite(SUR_TID_EXPOSURE, rec.account);
    pkey = pos_key(rec.account, rec.symbol);
    if (pos.exists(pkey)) begin
      if (rec.sell)
        pos[pkey].open_sell = pos[pkey].open_sell - part;
      else
        pos[pkey].open_buy = pos[pkey].open_buy - part;
      if (rec.short_sale)
        pos[pkey].open_short = pos[pkey].open_short - part;
      rewrite(SUR_TID_POSITION, 16'(pos[pkey].sub << 15 | pos[pkey].set));
    end
    rec.leaves      = leaves;
    rec.reservation = rec.reservation - freed;
    rec.replacement = 1'b0;
    rec.state       = SUR_ST_WORKING;
    if (leaves == 0)
      close_order(handle);
  endfunction

  // A gate cancel was rejected: the slot goes back to crossing, if it still holds the order
  function void clear_wash_mark(int handle);
    if (wash_loc_key.exists(handle) && wash.exists(wash_loc_key[handle]) &&
        wash[wash_loc_key[handle]].slot_valid[wash_loc_slot[handle]] &&
        wash[wash_loc_key[handle]].slot_handle[wash_loc_slot[handle]] == handle) begin
      sur_wash_entry went = wash[wash_loc_key[handle]];
      if (went.slot_pending[wash_loc_slot[handle]]) begin
        went.slot_pending[wash_loc_slot[handle]] = 1'b0;
        rewrite_payload(went);
      end
    end
  endfunction

  function bit execid_seen(bit [31:0] exec_id);
    int set = sur_fold(exec_id, 32, 11);
    for (int way = 0; way < 4; way++)
      if (execid_filter.exists(4 * set + way) && execid_filter[4 * set + way] == exec_id)
        return 1'b1;
    return 1'b0;
  endfunction

  // round robin over the ways of a set, from way 0 after reset
  function void execid_insert(bit [31:0] exec_id);
    int set = sur_fold(exec_id, 32, 11);
    int way = execid_next.exists(set) ? execid_next[set] : 0;
    execid_filter[4 * set + way] = exec_id;
    execid_next[set] = (way + 1) % 4;
    rewrite(SUR_TID_EXECID, 16'(set));
  endfunction
  // Releases everything a live order holds and frees its handle
  function void close_order(int handle);
    sur_order_rec  rec;
    sur_exposure_t exp_rec;
    bit [27:0]     pkey;
    bit [67:0]     ikey;
    rec     = ord[handle];
    exp_rec = exposure_of(rec.account);
    if (rec.sell)
      exp_rec.open_sell = exp_rec.open_sell - rec.reservation;
    else
      exp_rec.open_buy = exp_rec.open_buy - rec.reservation;
    exp_rec.working = exp_rec.working - 1;
    expo[rec.account] = exp_rec;
    rewrite(SUR_TID_EXPOSURE, rec.account);
    pkey = pos_key(rec.account, rec.symbol);
    if (pos.exists(pkey)) begin
      if (rec.sell)
        pos[pkey].open_sell = pos[pkey].open_sell - rec.leaves;
      else
        pos[pkey].open_buy = pos[pkey].open_buy - rec.leaves;
      if (rec.short_sale)
        pos[pkey].open_short = pos[pkey].open_short - rec.leaves;
    end
    // The close empties the way its record names, also when an INDEX write took the key
    // out of the map and left the way taken.
    // The testbench plants INDEX errors in way 0, so only a close of way 0 rewrites one.
    ikey = index_key(rec.session, rec.clordid);
    begin
      int       set  = index_set(ikey, rec.index_sub);
      bit [3:0] ways = index_ways_of(rec.index_sub, set);
      ways[rec.index_way] = 1'b0;
      index_ways[rec.index_sub * cfg.index_sets + set] = ways;
      if (rec.index_way == 0)
        rewrite(SUR_TID_INDEX, 16'(rec.index_sub << 15 | set));
    end
    if (index_map.exists(ikey) && index_map[ikey] == handle)
      index_map.delete(ikey);
    free_wash_slot(handle);
    rec.reservation = '0;
    rec.state       = SUR_ST_FREE;
    gen[handle]     = gen_of(handle) + 17'd1;
    rec.gen         = gen[handle];
    free_list.push_back(handle);
  endfunction

  // A slot is freed only while it still holds the handle, and an entry with no slot left goes
  function void free_wash_slot(int handle);
    bit [25:0]     key;
    int            index;
    bit            any;
    sur_wash_entry went;
    if (!wash_loc_key.exists(handle))
      return;
    key   = wash_loc_key[handle];
    index = wash_loc_slot[handle];
    wash_loc_key.delete(handle);
    wash_loc_slot.delete(handle);
    wash_loc_place.delete(handle);
    if (!wash.exists(key))
      return;
    went = wash[key];
    if (!went.slot_valid[index] || went.slot_handle[index] != handle)
      return;
    went.slot_valid[index]   = 1'b0;
    went.slot_pending[index] = 1'b0;
    any = 1'b0;
    for (int i = 0; i < 32; i++)
      any |= went.slot_valid[i];
    if (!any) begin
      bit [7:0] ways = wash_ways_of(went.sub, went.set);
      ways[went.way] = 1'b0;
      wash_ways[went.sub * cfg.wash_sets + went.set] = ways;
      wash_at.delete(wash_place(went.sub, went.set, went.way));
      wash.delete(key);
      rewrite_tag(went.sub, went.set, went.way);
      wash_moved(went, 1'b0);
    end
    rewrite_payload(went);
  endfunction

  `include "sur_tb_model_tbl.svh"

  // table commands

  // Refused before launch: another table, a write of a read-only table, or an address beyond
  // the full-size depth
  function bit cmd_refused(bit [3:0] table_id, bit write, bit [15:0] address);
    return tbl_refused(table_id, write, address);
  endfunction

  // Beyond the configured depth of a reduced-size gate: launches, changes nothing, BAD_CMD
  function bit cmd_beyond_depth(bit [3:0] table_id, bit [15:0] address);
    return tbl_beyond_depth(table_id, address);
  endfunction

  // Applies a command that launched. Fills in the expected status and read data.
  function void apply_cmd(sur_cmd cmd);
    bit [15:0]  address;
    bit [3:0]   tables[$];
    bit [15:0]  addresses[$];
    bit         single_found;
    bit         double_found;
    bit         double_kept;
    longint     launch;
    int         kind;
    bit [27:0]  pkey;

    address       = cmd.addr;
    cmd.status_exp = '0;
    cmd.read_exp   = '0;
    cmd.read_mask  = '0;
    cmd.alarms.delete();
    if (cmd_beyond_depth(cmd.table_id, address)) begin
      cmd.status_exp[SUR_TBL_ST_BAD_CMD] = 1'b1;
      tbl_status  = cmd.status_exp;
      cmd.applied = 1'b1;
      ctl_count++;
      return;
    end
    if (cmd.write && tbl_write_new(cmd.table_id)) begin
      apply_tbl_write(cmd);
      return;
    end

    case (cmd.table_id)
      SUR_TID_LOCK: begin
        tables.push_back(SUR_TID_LOCK);
        addresses.push_back(address >> 6);
      end
      SUR_TID_POSITION: begin
        pkey = pos_key(address, cmd.data[15:0]);
        for (int sub = 0; sub < 2; sub++) begin
          tables.push_back(SUR_TID_POSITION);
          addresses.push_back(16'(sub << 15 | pos_set(pkey, sub)));
        end
      end
      SUR_TID_WASH: begin
        tables.push_back(SUR_TID_WASH);
        addresses.push_back(address);
        tables.push_back(PAYLOAD);
        addresses.push_back(payload_address(address[15], address[11:0], cmd.data[SUR_WR_SEL_WAY +: 3]));
      end
      default: begin
        tables.push_back(cmd.table_id);
        addresses.push_back(address);
      end
    endcase
    // A write replaces the whole record without reading it, except that a LOCK write changes one bit.
    if (cmd.write && cmd.table_id != SUR_TID_LOCK)
      tables.delete();
    single_found = 1'b0;
    double_found = 1'b0;
    double_kept  = 1'b0;
    launch = cmd_launch(cmd);
    begin_op(launch >= 0 ? launch : 0, 1'b0, launch >= 0);
    foreach (tables[i]) begin
      bit decides;
      kind = word_error(tables[i], addresses[i], decides);
      if (kind == 0)
        continue;
      capture_error(kind == 2, tables[i], addresses[i]);
      if (kind == 2)
        double_found = 1'b1;
      else
        single_found = 1'b1;
      double_kept |= kind == 2 && decides;
      cmd.alarms.push_back(memory_beat(kind == 2, tables[i], addresses[i], {16'(ctl_count), 16'(evt_count)}));
    end
    cmd.status_exp[SUR_TBL_ST_SINGLE] = single_found;
    cmd.status_exp[SUR_TBL_ST_DOUBLE] = double_found;

    if (cmd.write) begin
      case (cmd.table_id)
        SUR_TID_ACCOUNT: begin
          acct_rec[address] = cmd.data[SUR_ACC_W-1:0];
          rewrite(SUR_TID_ACCOUNT, address);
        end
        SUR_TID_LIMIT: begin
          limit_rec[address] = cmd.data[SUR_LIM_W-1:0];
          rewrite(SUR_TID_LIMIT, address);
        end
        SUR_TID_GROUP: begin
          group_rec[address] = cmd.data[SUR_GRP_W-1:0];
          rewrite(SUR_TID_GROUP, address);
        end
        SUR_TID_SYMBOL: begin
          sym_rec[address]    = cmd.data[89:0];
          sym_ref_lo[address] = cmd.ref_lo;
          sym_ref_hi[address] = cmd.ref_hi;
          rewrite(SUR_TID_SYMBOL, address);
        end
        SUR_TID_LOCK: begin
          if (fault_at(SUR_TID_LOCK, address >> 6) == 2)
            for (int bit_index = 0; bit_index < 64; bit_index++)
              lock_bit[(address & ~63) + bit_index] = 1'b1;
          lock_bit[address] = 1'b0;
          rewrite(SUR_TID_LOCK, address >> 6);
        end
        default: ;
      endcase
    end else begin
      case (cmd.table_id)
        SUR_TID_ACCOUNT: begin
          cmd.read_exp[SUR_ACC_W-1:0] = account_of(address);
          cmd.read_mask = '1;
        end
        SUR_TID_LIMIT: begin
          cmd.read_exp[SUR_LIM_W-1:0] = limit_of(address);
          cmd.read_mask = '1;
        end
        SUR_TID_GROUP: begin
          cmd.read_exp[SUR_GRP_W-1:0] = group_of(address);
          cmd.read_mask = '1;
        end
        SUR_TID_SYMBOL: begin
          cmd.read_exp[89:0] = symbol_of(address);
          cmd.read_mask = '1;
          // the reference time is checked against its window when the data comes back
          cmd.read_mask[SUR_SYM_REF_TIME +: 64] = '0;
          cmd.ref_lo = sym_ref_lo.exists(address) ? sym_ref_lo[address] : 0;
          cmd.ref_hi = sym_ref_hi.exists(address) ? sym_ref_hi[address] : 0;
        end
        SUR_TID_LOCK: begin
          cmd.read_exp[0] = locked(address);
          cmd.read_mask = '1;
        end
        SUR_TID_EXPOSURE: begin
          cmd.read_exp[SUR_EXP_W-1:0] = exposure_of(address);
          cmd.read_mask = '1;
        end
        SUR_TID_POSITION: begin
          pkey = pos_key(address, cmd.data[15:0]);
          if (pos.exists(pkey)) begin
            cmd.read_exp[SUR_POS_W-1:0] = pos[pkey].pack();
          end else begin
            cmd.status_exp[SUR_TBL_ST_NOT_FOUND] = 1'b1;
          end
          cmd.read_mask = '1;
        end
        SUR_TID_WASH: cmd.read_exp = wash_read(address, cmd.data[7:0], cmd.read_mask);
        SUR_TID_ORDER: begin
          // a FREE record reads as its state and generation, every other bit zero
          if (!ord.exists(address))
            cmd.read_exp[SUR_ORD_GEN +: 17] = gen_of(address);
          else if (ord[address].state == SUR_ST_FREE)
            cmd.read_exp[SUR_ORD_GEN +: 17] = ord[address].gen;
          else
            cmd.read_exp[SUR_ORD_W-1:0] = ord[address].pack();
          cmd.read_mask = '1;
        end
        default: ;
      endcase
      // A double-bit error returns the word as stored, except that a lock word reads as locked and
      // a word that a write ahead replaced reads as written.
      if (double_kept && cmd.table_id != SUR_TID_LOCK)
        cmd.read_mask = '0;
    end
    tbl_status = cmd.status_exp;
    cmd.applied = 1'b1;
    ctl_count++;
  endfunction

  // WASH read: key and valid of one way, and one slot of one side
  // A way without an entry and a free slot are compared by their valid bits only, because a
  // removal need not clear the rest.
  function bit [511:0] wash_read(bit [15:0] address, bit [7:0] select, output bit [511:0] mask);
    bit [511:0]    data;
    int            place;
    int            index;
    sur_wash_entry went;
    data  = '0;
    mask  = '0;
    mask[SUR_WR_VALID] = 1'b1;
    mask[SUR_WR_SLOT + SUR_WS_VALID] = 1'b1;
    place = wash_place(address[15], address[11:0], select[SUR_WR_SEL_WAY +: 3]);
    if (!wash_at.exists(place))
      return data;
    went  = wash[wash_at[place]];
    index = (select[SUR_WR_SEL_SIDE] ? 16 : 0) + select[SUR_WR_SEL_SLOT +: 4];
    mask[SUR_WR_KEY +: 26] = '1;
    data[SUR_WR_KEY +: 26] = went.key;
    data[SUR_WR_VALID]     = 1'b1;
    if (went.slot_valid[index]) begin
      data[SUR_WR_SLOT +: SUR_WS_W] = wash_slot_word(went, index);
      mask[SUR_WR_SLOT +: SUR_WS_W] = '1;
    end
    return data;
  endfunction

  function bit [SUR_WS_W-1:0] wash_slot_word(sur_wash_entry went, int index);
    bit [SUR_WS_W-1:0] word;
    word = '0;
    word[SUR_WS_VALID]                  = went.slot_valid[index];
    word[SUR_WS_PENDING]                = went.slot_pending[index];
    word[SUR_WS_MARKET]                 = went.slot_market[index];
    word[SUR_WS_SESSION +: 4]           = went.slot_session[index];
    word[SUR_WS_TOKEN +: 32]            = went.slot_token[index];
    word[SUR_WS_PRICE +: SUR_WS_PRICE_W] = went.slot_price[index][SUR_WS_PRICE_W-1:0];
    word[SUR_WS_SHORT]                  = went.slot_short[index];
    return word;
  endfunction

  // registers

  function void reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [15:0] offset;
    offset = {addr[15:2], 2'b00};
    if (strb != 4'hF)
      return;
    if (offset >= SUR_REG_SEQ_EXPECT && offset < SUR_REG_SEQ_EXPECT + 64) begin
      seq_expect[(offset - SUR_REG_SEQ_EXPECT) >> 2] = data;
      return;
    end
    if (offset >= SUR_REG_REASON_COUNT && offset < SUR_REG_REASON_COUNT + 1024) begin
      reason_count[(offset - SUR_REG_REASON_COUNT) >> 2] = '0;
      if (offset == SUR_REG_REASON_COUNT + 4 * SUR_RSN_ECC_SINGLE)
        ecc_singles = '0;
      if (offset == SUR_REG_REASON_COUNT + 4 * SUR_RSN_ECC_DOUBLE)
        ecc_doubles = '0;
      return;
    end
    case (offset)
      SUR_REG_CTRL:         ctrl = data[1:0];
      SUR_REG_SESSION_KILL: session_kill = data[15:0];
      SUR_REG_IRQ_STATUS:   irq_status = irq_status & ~data[3:0];
      SUR_REG_IRQ_ENABLE:   irq_enable = data[3:0];
      SUR_REG_STALE_NS_LO:  stale_ns[31:0] = data;
      SUR_REG_STALE_NS_HI:  stale_ns[63:32] = data;
      SUR_REG_REPEAT_NS_LO: repeat_ns[31:0] = data;
      SUR_REG_REPEAT_NS_HI: repeat_ns[63:32] = data;
      SUR_REG_THR_INTERVAL: thr_interval = data;
      SUR_REG_THR_SESS:     thr_sess = data;
      SUR_REG_THR_ACCT:     thr_acct = data;
      SUR_REG_ERR_INFO: begin
        err_valid  = 1'b0;
        err_double = 1'b0;
        err_table  = '0;
        err_addr   = '0;
      end
      SUR_REG_ECC_SINGLES:  ecc_singles = '0;
      SUR_REG_ECC_DOUBLES:  ecc_doubles = '0;
      SUR_REG_TBL_ADDR:     tbl_addr_reg = data[15:0];
      default: ;
    endcase
  endfunction

  function void tbl_cmd_write(bit [31:0] data);
    tbl_cmd_reg = data & 32'h0000_010F;
  endfunction

  // Expected value of a register while no traffic is in flight. known is 0 where the model
  // does not keep the value.
  function bit [31:0] reg_expect(bit [15:0] addr, output bit known, output bit slverr);
    bit [15:0] offset;
    offset = {addr[15:2], 2'b00};
    known  = 1'b1;
    slverr = 1'b0;
    if (offset >= SUR_REG_SEQ_EXPECT && offset < SUR_REG_SEQ_EXPECT + 64)
      return seq_expect[(offset - SUR_REG_SEQ_EXPECT) >> 2];
    // the ECC counters under their second address
    if (offset == SUR_REG_REASON_COUNT + 4 * SUR_RSN_ECC_SINGLE)
      return ecc_singles;
    if (offset == SUR_REG_REASON_COUNT + 4 * SUR_RSN_ECC_DOUBLE)
      return ecc_doubles;
    if (offset >= SUR_REG_REASON_COUNT && offset < SUR_REG_REASON_COUNT + 1024)
      return reason_count[(offset - SUR_REG_REASON_COUNT) >> 2];
    if (offset >= SUR_REG_TBL_DATA && offset < SUR_REG_TBL_DATA + 64) begin
      known = 1'b0;
      return '0;
    end
    case (offset)
      SUR_REG_ID:           return SUR_ID_VALUE;
      SUR_REG_VERSION:      return SUR_VERSION_VALUE;
      SUR_REG_CTRL:         return {30'd0, ctrl};
      SUR_REG_STATUS:       return 32'd1;
      SUR_REG_SESSION_KILL: return {16'd0, session_kill};
      SUR_REG_IRQ_STATUS:   return {28'd0, irq_status};
      SUR_REG_IRQ_ENABLE:   return {28'd0, irq_enable};
      SUR_REG_STALE_NS_LO:  return stale_ns[31:0];
      SUR_REG_STALE_NS_HI:  return stale_ns[63:32];
      SUR_REG_REPEAT_NS_LO: return repeat_ns[31:0];
      SUR_REG_REPEAT_NS_HI: return repeat_ns[63:32];
      SUR_REG_THR_INTERVAL: return thr_interval;
      SUR_REG_THR_SESS:     return thr_sess;
      SUR_REG_THR_ACCT:     return thr_acct;
      SUR_REG_ERR_INFO:     return {24'd0, err_table, 2'd0, err_double, err_valid};
      SUR_REG_ERR_ADDR:     return {16'd0, err_addr};
      SUR_REG_ECC_SINGLES:  return ecc_singles;
      SUR_REG_ECC_DOUBLES:  return ecc_doubles;
      SUR_REG_NOTICE_DROPS: return '0;
      // the scrub rate is not specified, so the tests check the pass count themselves
      SUR_REG_SCRUB_PASSES: begin
        known = 1'b0;
        return '0;
      end
      SUR_REG_STAMP:        return {ctl_count[15:0], evt_count[15:0]};
      SUR_REG_TBL_CMD:      return tbl_cmd_reg;
      SUR_REG_TBL_ADDR:     return {16'd0, tbl_addr_reg};
      SUR_REG_TBL_STATUS:   return {27'd0, tbl_status};
      default: begin
        slverr = 1'b1;
        return '0;
      end
    endcase
  endfunction

  // Reserved notional of the live orders of one account and side, from the records
  // Leaves of the live orders of one account, symbol and side
  function bit [63:0] leaves_sum(int account, int symbol, bit sell);
    bit [63:0] sum;
    sum = '0;
    foreach (ord[handle])
      if (ord[handle].state != SUR_ST_FREE && ord[handle].account == account && ord[handle].symbol == symbol &&
          ord[handle].sell == sell)
        sum += ord[handle].leaves;
    return sum;
  endfunction

  // Both sums above for every account and position in one pass over the records, keyed
  // {sell, account} and {sell, pos_key}
  function void open_totals(ref bit [63:0] reserved[bit [16:0]], ref bit [63:0] leaves[bit [28:0]]);
    reserved.delete();
    leaves.delete();
    foreach (ord[handle]) begin
      sur_order_rec rec = ord[handle];
      bit [16:0]    account_key;
      bit [28:0]    pair_key;
      if (rec.state == SUR_ST_FREE)
        continue;
      account_key = {rec.sell, rec.account};
      pair_key    = {rec.sell, pos_key(rec.account, rec.symbol)};
      reserved[account_key] = (reserved.exists(account_key) ? reserved[account_key] : 64'd0) +
                              64'(rec.leaves) * rec.price;
      leaves[pair_key] = (leaves.exists(pair_key) ? leaves[pair_key] : 64'd0) + 64'(rec.leaves);
    end
  endfunction

  // Leaves of the live short sales of one account and symbol
  function bit [63:0] short_leaves_sum(int account, int symbol);
    bit [63:0] sum;
    sum = '0;
    foreach (ord[handle])
      if (ord[handle].state != SUR_ST_FREE && ord[handle].account == account && ord[handle].symbol == symbol &&
          ord[handle].short_sale)
        sum += ord[handle].leaves;
    return sum;
  endfunction

  // Leaves of the live short sales by pair, in one pass over the records
  function void short_totals(ref bit [63:0] leaves[bit [27:0]]);
    leaves.delete();
    foreach (ord[handle]) begin
      sur_order_rec rec = ord[handle];
      bit [27:0]    pair_key;
      if (rec.state == SUR_ST_FREE || !rec.short_sale)
        continue;
      pair_key = pos_key(rec.account, rec.symbol);
      leaves[pair_key] = (leaves.exists(pair_key) ? leaves[pair_key] : 64'd0) + 64'(rec.leaves);
    end
  endfunction

  function bit [63:0] reserved_sum(int account, bit sell);
    bit [127:0] sum;
    sum = '0;
    foreach (ord[handle])
      if (ord[handle].state != SUR_ST_FREE && ord[handle].account == account && ord[handle].sell == sell)
        sum += ord[handle].leaves * ord[handle].price;
    return sum[63:0];
  endfunction
endclass
