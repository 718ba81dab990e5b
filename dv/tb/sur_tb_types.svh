// Transactions, configuration and helpers of the top-level testbench

import "DPI-C" function int unsigned sur_crc32_bytes(input bit [511:0] data, input int len);

typedef struct packed {
  bit [255:0] data;
  bit         last;
  bit [4:0]   user;
} sur_ord_beat_t;

// sizes and run options
class sur_cfg;
  int accounts;
  int groups;
  int limits;
  int symbols;
  int orders;
  int index_sets;
  int pos_sets;
  int wash_sets;
  int index_w;
  int pos_w;
  int wash_w;
  string test_name;
  int max_errors;
  int watchdog_cycles;
  bit verbose;

  function new(int accounts, int groups, int limits, int symbols, int orders, int index_sets,
               int pos_sets, int wash_sets);
    this.accounts   = accounts;
    this.groups     = groups;
    this.limits     = limits;
    this.symbols    = symbols;
    this.orders     = orders;
    this.index_sets = index_sets;
    this.pos_sets   = pos_sets;
    this.wash_sets  = wash_sets;
    index_w         = $clog2(index_sets);
    pos_w           = $clog2(pos_sets);
    wash_w          = $clog2(wash_sets);
    test_name       = "";
    max_errors      = 20;
    watchdog_cycles = 20000;
    verbose         = 0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    verbose = $test$plusargs("verbose");
  endfunction
endclass

// One packet as the test wants it sent
class sur_stim;
  sur_ord_beat_t beats[$];
  int            gap;
  int            expect_reason;
  string         note;
  int            epoch;

  function new();
    epoch         = 0;
    gap           = 0;
    expect_reason = -1;
    note          = "";
  endfunction
endclass

// One packet as the port took it
class sur_packet;
  int            id;
  sur_ord_beat_t beats[$];
  longint        first_cycle;
  longint        last_cycle;
  sur_stim       stim;
endclass

class sur_egr_obs;
  bit [255:0] data;
  bit [3:0]   dest;
  bit [31:0]  stamp;
  longint     cycle;
endclass

class sur_rej_obs;
  bit [127:0] data;
  longint     cycle;
endclass

class sur_evt_obs;
  bit [255:0] data;
  bit         last;
  bit         error;
  longint     cycle;
endclass

// A gate cancel the model expects, with the order that caused it
class sur_cancel_exp;
  bit [255:0] data;
  bit [3:0]   dest;
  bit [31:0]  stamp;
  int         packet_id;
  longint     earliest;
endclass

// Model prediction for one packet
class sur_verdict;
  bit            accept;
  bit [7:0]      reason;
  bit [255:0]    egr;
  bit [3:0]      dest;
  bit [127:0]    rej;
  bit [127:0]    notices[$];
  sur_cancel_exp cancels[$];
endclass

// One AXI4-Lite write other than TBL_CMD
class sur_regwr;
  bit [15:0] addr;
  bit [31:0] data;
  bit [3:0]  strb;
  longint    aw_cycle;
  longint    w_cycle;
  longint    b_cycle;
  bit [1:0]  resp;
endclass

// One table command, from its TBL_CMD write to its read-back
class sur_cmd;
  int         index;
  bit [3:0]   table_id;
  bit         write;
  bit [15:0]  addr;
  bit [511:0] data;
  int         words;
  longint     aw_cycle;
  longint     w_cycle;
  longint     busy_clear_cycle;
  longint     last_busy_cycle;
  bit         done;
  bit [4:0]   status_obs;
  bit [511:0] read_obs;
  bit         read_seen;
  bit         applied;
  bit [4:0]   status_exp;
  bit [511:0] read_exp;
  bit [511:0] read_mask;
  bit [127:0] alarms[$];
  bit         checked;
  // reference time of a SYMBOL write, known only within a window
  longint unsigned ref_lo;
  longint unsigned ref_hi;

  function new();
    index            = -1;
    busy_clear_cycle = -1;
    last_busy_cycle  = -1;
    read_mask        = '0;
  endfunction
endclass

// Error injection request, served by tb_top where the RAM instances are visible
class sur_mem_req;
  int table_id;
  int address;
  int bit_a;
  int bit_b;
  // WASH: the way of the tag, or with payload set the payload word of that way and side.
  // SYMBOL: with payload set, the reference word.
  int way;
  bit payload;
  bit side;
  bit query;
  bit ok;
  int bits;
  bit done;
  // read-back: one record, or every POSITION entry at once
  bit peek;
  bit [511:0] data;
  int position_account[$];
  int position_symbol[$];
  bit [SUR_POS_W-1:0] position_record[$];
  // the refill counter of the token buckets, read or deposited
  bit refills_read;
  bit refills_deposit;
  bit [31:0] refills;
endclass

// fold of the execution-ID filter: XOR of the w-bit chunks
function automatic int unsigned sur_fold(bit [127:0] key, int width, int w);
  int unsigned acc;
  bit [127:0]  part;
  acc = 0;
  for (int pos = 0; pos < width; pos += w) begin
    part = key >> pos;
    acc ^= part[31:0] & ((32'd1 << w) - 1);
  end
  return acc;
endfunction

`include "sur_hash_ref.svh"

// set of a key in sub-table sub of a hashed table
function automatic int unsigned sur_hash(bit [127:0] key, int width, int w, int sub);
  return hash_ref(key, width, w, sub);
endfunction

function automatic int sur_popcount(bit [15:0] value);
  int count;
  count = 0;
  for (int i = 0; i < 16; i++)
    count += value[i];
  return count;
endfunction

function automatic int sur_lowest_zero(bit [15:0] value);
  for (int i = 0; i < 16; i++)
    if (!value[i])
      return i;
  return -1;
endfunction

function automatic longint unsigned sur_lot_size(int code);
  case (code)
    0: return 1;
    1: return 10;
    2: return 100;
    3: return 1000;
    default: return 0;
  endcase
endfunction

function automatic longint unsigned sur_tick_size(int code);
  case (code)
    0: return 1;
    1: return 100;
    2: return 10000;
    3: return 50000;
    4: return 100000;
    default: return 0;
  endcase
endfunction

function automatic string sur_event_name(int code);
  case (code)
    1: return "ACK";
    2: return "FILL";
    3: return "CANCEL_ACK";
    4: return "REPLACE_ACK";
    5: return "REPLACE_REJECT";
    6: return "CANCEL_REJECT";
    7: return "EXCH_REJECT";
    8: return "UNSOL_CANCEL";
    9: return "REF_PRICE";
    default: return $sformatf("type %0d", code);
  endcase
endfunction

function automatic string sur_reason_name(int code);
  case (code)
    8'h00: return "NONE";
    8'h01: return "TRUNCATED";
    8'h02: return "TOO_LONG";
    8'h03: return "TUSER_ERROR";
    8'h04: return "CRC";
    8'h05: return "SEQUENCE";
    8'h06: return "MSG_TYPE";
    8'h07: return "SIDE";
    8'h08: return "ORDER_TYPE";
    8'h09: return "QTY_ZERO";
    8'h0A: return "QTY_RANGE";
    8'h0B: return "LOT";
    8'h0C: return "TICK";
    8'h0D: return "PRICE";
    8'h10: return "ECC";
    8'h11: return "ACCOUNT_UNKNOWN";
    8'h12: return "ACCOUNT_LOCKED";
    8'h13: return "KILL_GLOBAL";
    8'h14: return "KILL_SESSION";
    8'h15: return "KILL_ACCOUNT";
    8'h16: return "SYMBOL_UNKNOWN";
    8'h17: return "SYMBOL_RULE";
    8'h18: return "UNKNOWN_ORDER";
    8'h19: return "ORDER_MISMATCH";
    8'h1A: return "ORDER_CLOSING";
    8'h1B: return "DUPLICATE_ID";
    8'h1C: return "GROUP_MOVE";
    8'h1D: return "THROTTLE_SESS";
    8'h1E: return "THROTTLE_ACCT";
    8'h1F: return "REPEAT";
    8'h20: return "REF_MISSING";
    8'h21: return "REF_STALE";
    8'h22: return "COLLAR";
    8'h23: return "QTY_LIMIT";
    8'h24: return "NOTIONAL_RANGE";
    8'h25: return "NOTIONAL_LIMIT";
    8'h26: return "WORKING_LIMIT";
    8'h27: return "OPEN_BUY";
    8'h28: return "OPEN_SELL";
    8'h29: return "CREDIT";
    8'h2A: return "POSITION";
    8'h2B: return "INDEX_FULL";
    8'h2C: return "ORDERS_FULL";
    8'h2D: return "POSITION_FULL";
    8'h2E: return "WASH_SET_FULL";
    8'h2F: return "WASH_SIDE_FULL";
    8'h30: return "WASH_PENDING";
    8'h31: return "WASH_CROSS";
    8'h32: return "WASH_RETRY";
    8'h40: return "EV_GARBAGE";
    8'h41: return "EV_UNKNOWN";
    8'h42: return "EV_STALE";
    8'h43: return "EV_MISMATCH";
    8'h44: return "EV_LEAVES";
    8'h45: return "EV_DUP_EXEC";
    8'h46: return "EV_STATE";
    8'h47: return "EV_OVERFILL";
    8'h48: return "ECC_SINGLE";
    8'h49: return "ECC_DOUBLE";
    default: return $sformatf("0x%02h", code);
  endcase
endfunction

// Descriptor fields before packing
class sur_order_fields;
  bit [7:0]  msg;
  bit [7:0]  side;
  bit [7:0]  otype;
  bit [3:0]  lot;
  bit [3:0]  tick;
  bit [31:0] seq;
  bit [15:0] account;
  bit [15:0] symbol;
  bit [31:0] qty;
  bit [63:0] price;
  bit [63:0] clordid;
  bit [63:0] origid;
  bit [3:0]  session;

  function new();
    msg   = SUR_MSG_NEW;
    side  = SUR_SIDE_BUY;
    otype = SUR_ORD_LIMIT;
  endfunction

  function sur_order_fields copy();
    sur_order_fields other = new();
    other.msg     = msg;
    other.side    = side;
    other.otype   = otype;
    other.lot     = lot;
    other.tick    = tick;
    other.seq     = seq;
    other.account = account;
    other.symbol  = symbol;
    other.qty     = qty;
    other.price   = price;
    other.clordid = clordid;
    other.origid  = origid;
    other.session = session;
    return other;
  endfunction

  // packet with a good CRC
  function bit [511:0] pack();
    bit [511:0] packet;
    packet = '0;
    packet[SUR_D_MSG +: 8]        = msg;
    packet[SUR_D_SIDE +: 8]       = side;
    packet[SUR_D_ORD_TYPE +: 8]   = otype;
    packet[SUR_D_LOT_CODE +: 4]   = lot;
    packet[SUR_D_TICK_CODE +: 4]  = tick;
    packet[SUR_D_SEQ +: 32]       = seq;
    packet[SUR_D_ACCOUNT +: 16]   = account;
    packet[SUR_D_SYMBOL +: 16]    = symbol;
    packet[SUR_D_QTY +: 32]       = qty;
    packet[SUR_D_PRICE +: 64]     = price;
    packet[SUR_D_CLORDID +: 64]   = clordid;
    packet[SUR_D_ORIG_ID +: 64]   = origid;
    packet[SUR_D_CRC +: 32]       = sur_crc32_bytes(packet, SUR_D_CRC_BYTES);
    return packet;
  endfunction
endclass

function automatic bit [511:0] sur_fix_crc(bit [511:0] packet);
  packet[SUR_D_CRC +: 32] = sur_crc32_bytes(packet, SUR_D_CRC_BYTES);
  return packet;
endfunction

// Two-beat stimulus from a packed descriptor
function automatic sur_stim sur_make_stim(bit [511:0] packet, bit [3:0] session);
  sur_stim       stim = new();
  sur_ord_beat_t beat;
  beat.data = packet[255:0];
  beat.last = 1'b0;
  beat.user = {1'b0, session};
  stim.beats.push_back(beat);
  beat.data = packet[511:256];
  beat.last = 1'b1;
  stim.beats.push_back(beat);
  return stim;
endfunction
