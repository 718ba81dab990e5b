// Surin-PTR shared definitions, included inside every module body

// Identifier and value widths
localparam SUR_SESSIONS = 16;
localparam SUR_SESSION_W = 4;
localparam SUR_ACCT_W = 14;
localparam SUR_ACCT_FIELD_W = 16;
localparam SUR_GROUP_W = 12;
localparam SUR_LIMIT_W = 12;
localparam SUR_SYM_W = 14;
localparam SUR_SYM_FIELD_W = 16;
localparam SUR_HANDLE_W = 15;
localparam SUR_GEN_W = 17;
localparam SUR_TOKEN_W = 32;
localparam SUR_QTY_W = 32;
localparam SUR_PRICE_W = 64;
localparam SUR_NOTIONAL_W = 64;
localparam SUR_PRODUCT_W = 96;
localparam SUR_CLORDID_W = 64;
localparam SUR_SEQ_W = 32;
localparam SUR_EXECID_W = 32;
localparam SUR_BP_W = 16;
localparam SUR_POSITION_W = 64;
localparam SUR_LOCATE_W = 48;
localparam SUR_OPEN_SHORT_W = 48;
localparam SUR_COUNT_W = 16;
localparam SUR_REASON_W = 8;
localparam SUR_STAMP_W = 32;
localparam SUR_TIME_W = 64;
localparam SUR_OP_W = 5;
localparam SUR_POLICY_W = 2;
localparam SUR_STATE_W = 3;

// Notional range: an order notional at or above 2^63 is rejected
localparam SUR_NOTIONAL_MAX_LOG2 = 63;

// Locate: a signed count that saturates at its own extremes
localparam [SUR_LOCATE_W-1:0] SUR_LOCATE_MAX = {1'b0, {(SUR_LOCATE_W - 1) {1'b1}}};
localparam [SUR_LOCATE_W-1:0] SUR_LOCATE_MIN = {1'b1, {(SUR_LOCATE_W - 1) {1'b0}}};

// Table sizes at full size (top-level parameter defaults)
localparam SUR_ACCOUNTS = 16384;
localparam SUR_GROUPS = 4096;
localparam SUR_LIMITS = 4096;
localparam SUR_SYMBOLS = 16384;
localparam SUR_ORDERS = 32768;
localparam SUR_INDEX_SETS = 8192;
localparam SUR_INDEX_WAYS = 4;
localparam SUR_POS_SETS = 16384;
localparam SUR_POS_WAYS = 4;
localparam SUR_WASH_SETS = 4096;
localparam SUR_WASH_WAYS = 8;
localparam SUR_WASH_SLOTS = 16;
localparam SUR_EXECID_SETS = 2048;
localparam SUR_EXECID_WAYS = 4;

// Hashed tables: bit j of the set in sub-table s is the parity of the key AND
// bits [j+KEY_W-1:j] of SUR_HASH_Ts (interface, Hashing and two-choice
// placement), KEY_W + SET_W at most 129. The hexadecimal digits 4,193 to
// 4,256 of the fraction of pi, picked by scripts/hash_windows.
localparam [127:0] SUR_HASH_T0 = 128'h3D28F89EF16DFF20153E21E78FB03D4A;
localparam [127:0] SUR_HASH_T1 = 128'hE6E39F2BDB83ADF7E93D5A68948140F7;

// Index sets of an order's two keys, hashed at ingress at full width. Bit j of
// a set does not depend on W, so a smaller index takes the low bits.
localparam SUR_INDEX_SET_W = 13;
localparam SUR_SETS_CLIENT = 0;
localparam SUR_SETS_ORIG = 2 * SUR_INDEX_SET_W;
localparam SUR_SETS_W = 4 * SUR_INDEX_SET_W;

// Queues and flow control
localparam SUR_EVT_QUEUE = 64;
localparam SUR_EVT_MARK = 32;
localparam SUR_TBL_BUF = 32;
localparam SUR_TBL_LATE = 14;
localparam SUR_NOTICE_QUEUE = 64;
localparam SUR_CTL_STARVE = 256;
localparam SUR_AXIL_WAIT = 16;

// Slot pipeline: c0 is the cycle of the last ingress beat, P0 is c2
localparam SUR_LAUNCH_CYCLE = 2;
localparam SUR_TBL_RD_LAT = 3;
localparam SUR_VERDICT_CYCLE = 24;
localparam SUR_P_VERDICT = SUR_VERDICT_CYCLE - SUR_LAUNCH_CYCLE;
localparam SUR_P_RD_ACCOUNT = 0;
localparam SUR_P_RD_SYMBOL = 0;
localparam SUR_P_RD_INDEX_A = 0;
localparam SUR_P_RD_INDEX_B = 1;
localparam SUR_P_RD_LIMIT = 2;
localparam SUR_P_RD_GROUP = 2;
localparam SUR_P_RD_RECORD = SUR_P_RD_INDEX_A + SUR_TBL_RD_LAT + 1;
localparam SUR_P_RD_WASH_TAG = 2;
localparam SUR_P_RD_WASH_SLOT = 5;
localparam SUR_P_RD_LATE = 6;
localparam SUR_P_RD_EV_RECORD = 0;
localparam SUR_P_RD_EXECID = 0;
localparam SUR_P_EV_KEYS = 4;
localparam SUR_P_EV_PRICE = 6;
localparam SUR_P_FORWARD = 9;
localparam SUR_P_DECIDE = 10;
localparam SUR_P_COMMIT = 11;
localparam SUR_RAM_RD_LAT = 1;

// Operation kinds on the slot pipeline
localparam [SUR_OP_W-1:0] SUR_OP_NONE = 5'd0;
localparam [SUR_OP_W-1:0] SUR_OP_NEW = 5'd1;
localparam [SUR_OP_W-1:0] SUR_OP_CANCEL = 5'd2;
localparam [SUR_OP_W-1:0] SUR_OP_REPLACE = 5'd3;
localparam [SUR_OP_W-1:0] SUR_OP_BAD = 5'd4;
localparam [SUR_OP_W-1:0] SUR_OP_EV_ACK = 5'd8;
localparam [SUR_OP_W-1:0] SUR_OP_EV_FILL = 5'd9;
localparam [SUR_OP_W-1:0] SUR_OP_EV_CANCEL_ACK = 5'd10;
localparam [SUR_OP_W-1:0] SUR_OP_EV_REPL_CLOSE = 5'd11;
localparam [SUR_OP_W-1:0] SUR_OP_EV_REPL_SET = 5'd12;
localparam [SUR_OP_W-1:0] SUR_OP_EV_REPL_REJECT = 5'd13;
localparam [SUR_OP_W-1:0] SUR_OP_EV_CANCEL_REJ = 5'd14;
localparam [SUR_OP_W-1:0] SUR_OP_EV_EXCH_REJECT = 5'd15;
localparam [SUR_OP_W-1:0] SUR_OP_EV_UNSOL_CANCEL = 5'd16;
localparam [SUR_OP_W-1:0] SUR_OP_EV_REF_PRICE = 5'd17;
localparam [SUR_OP_W-1:0] SUR_OP_EV_BAD = 5'd18;
localparam [SUR_OP_W-1:0] SUR_OP_EV_REPL_RESTORE = 5'd19;
// Slot table commands take the kinds 20 to 30. A write acts at P11 and takes its
// address and data from ctl_addr_p0 and ctl_data_p0, which hold still from the
// launch until the command is done. SUR_OP_CTL_CLEAR acts on the table that
// ctl_table_p0 names: INDEX, WASH, BUCKET or EXECID.
localparam [SUR_OP_W-1:0] SUR_OP_CTL_FIRST = 5'd20;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_EXP_WRITE = 5'd20;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_POS_WRITE = 5'd21;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_ORDER_RETIRE = 5'd22;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_CLEAR = 5'd23;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_LOCK_CLEAR = 5'd24;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_LOCK_READ = 5'd25;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_EXP_READ = 5'd26;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_POS_READ = 5'd27;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_ORDER_READ = 5'd28;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_WASH_READ = 5'd29;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_LOCATE = 5'd30;
localparam [SUR_OP_W-1:0] SUR_OP_CTL_LAST = 5'd30;

// Descriptor message types, sides, order types
localparam [7:0] SUR_MSG_NEW = 8'd1;
localparam [7:0] SUR_MSG_CANCEL = 8'd2;
localparam [7:0] SUR_MSG_REPLACE = 8'd3;
localparam [7:0] SUR_SIDE_BUY = 8'd1;
localparam [7:0] SUR_SIDE_SELL = 8'd2;
localparam [7:0] SUR_SIDE_SHORT = 8'd3;
localparam [7:0] SUR_ORD_LIMIT = 8'd1;
localparam [7:0] SUR_ORD_MARKET = 8'd2;

// Order descriptor: bit offsets in the 512-bit packet (byte 0 at bit 0)
localparam SUR_DESC_W = 512;
localparam SUR_DESC_KEEP_W = 320;
localparam SUR_D_MSG = 0;
localparam SUR_D_SIDE = 8;
localparam SUR_D_ORD_TYPE = 16;
localparam SUR_D_LOT_CODE = 24;
localparam SUR_D_TICK_CODE = 28;
localparam SUR_D_SEQ = 32;
localparam SUR_D_ACCOUNT = 64;
localparam SUR_D_SYMBOL = 80;
localparam SUR_D_QTY = 96;
localparam SUR_D_PRICE = 128;
localparam SUR_D_CLORDID = 192;
localparam SUR_D_ORIG_ID = 256;
localparam SUR_D_CRC = 480;
localparam SUR_D_CRC_BYTES = 60;
localparam SUR_RULE_CODE_W = 4;

// Lot and tick codes (quantity and price multiples)
localparam SUR_LOT_CODES = 4;
localparam SUR_TICK_CODES = 5;

// Event beat: bit offsets in the 256-bit beat
localparam [7:0] SUR_EV_ACK = 8'd1;
localparam [7:0] SUR_EV_FILL = 8'd2;
localparam [7:0] SUR_EV_CANCEL_ACK = 8'd3;
localparam [7:0] SUR_EV_REPLACE_ACK = 8'd4;
localparam [7:0] SUR_EV_REPLACE_REJ = 8'd5;
localparam [7:0] SUR_EV_CANCEL_REJ = 8'd6;
localparam [7:0] SUR_EV_EXCH_REJECT = 8'd7;
localparam [7:0] SUR_EV_UNSOL_CANCEL = 8'd8;
localparam [7:0] SUR_EV_REF_PRICE = 8'd9;
localparam SUR_E_TYPE = 0;
localparam SUR_E_SESSION = 8;
localparam SUR_E_SYMBOL = 16;
localparam SUR_E_TOKEN = 32;
localparam SUR_E_TOKEN2 = 64;
localparam SUR_E_CLORDID_LO = 64;
localparam SUR_E_LEAVES = 96;
localparam SUR_E_PRICE = 128;
localparam SUR_E_FILL_QTY = 192;
localparam SUR_E_NEW_ID_LO = 192;
localparam SUR_E_EXEC_ID = 224;

// On the launch bus an event operation carries the token of the order it acts
// on at SUR_E_TOKEN and the other token of a two-operation event at SUR_E_TOKEN2

// Egress beat: bit offsets in the 256-bit beat, tdest is the session
localparam [7:0] SUR_EGR_NEW = 8'd1;
localparam [7:0] SUR_EGR_CANCEL = 8'd2;
localparam [7:0] SUR_EGR_REPLACE = 8'd3;
localparam [7:0] SUR_EGR_GATE_CANCEL = 8'd4;
localparam SUR_G_MSG = 0;
localparam SUR_G_SIDE = 8;
localparam SUR_G_ORD_TYPE = 16;
localparam SUR_G_TOKEN = 32;
localparam SUR_G_ORIG_TOKEN = 64;
localparam SUR_G_ACCOUNT = 96;
localparam SUR_G_SYMBOL = 112;
localparam SUR_G_PRICE = 128;
localparam SUR_G_QTY = 192;
localparam SUR_G_CLORDID_LO = 224;

// Reject, alarm and notice beat: bit offsets in the 128-bit beat
localparam [7:0] SUR_RJ_REJECT = 8'd1;
localparam [7:0] SUR_RJ_ALARM = 8'd2;
localparam [7:0] SUR_RJ_NOTICE = 8'd3;
localparam SUR_R_KIND = 0;
localparam SUR_R_REASON = 8;
localparam SUR_R_SESSION = 16;
localparam SUR_R_MSG = 24;
localparam SUR_R_STAMP = 32;
localparam SUR_R_CLORDID = 64;
localparam SUR_R_TOKEN = 64;
localparam SUR_R_DETAIL = 96;

// State stamp: control commits in the upper half, events in the lower
localparam SUR_STAMP_EVT = 0;
localparam SUR_STAMP_CTL = 16;

// Reason codes. Among several failed checks the one that ranks first is
// reported: the numeric order, except that LOCATE and LONG_SALE rank directly
// after POSITION.
localparam [SUR_REASON_W-1:0] SUR_RSN_NONE = 8'h00;
localparam [SUR_REASON_W-1:0] SUR_RSN_TRUNCATED = 8'h01;
localparam [SUR_REASON_W-1:0] SUR_RSN_TOO_LONG = 8'h02;
localparam [SUR_REASON_W-1:0] SUR_RSN_TUSER_ERROR = 8'h03;
localparam [SUR_REASON_W-1:0] SUR_RSN_CRC = 8'h04;
localparam [SUR_REASON_W-1:0] SUR_RSN_SEQUENCE = 8'h05;
localparam [SUR_REASON_W-1:0] SUR_RSN_MSG_TYPE = 8'h06;
localparam [SUR_REASON_W-1:0] SUR_RSN_SIDE = 8'h07;
localparam [SUR_REASON_W-1:0] SUR_RSN_ORDER_TYPE = 8'h08;
localparam [SUR_REASON_W-1:0] SUR_RSN_QTY_ZERO = 8'h09;
localparam [SUR_REASON_W-1:0] SUR_RSN_QTY_RANGE = 8'h0A;
localparam [SUR_REASON_W-1:0] SUR_RSN_LOT = 8'h0B;
localparam [SUR_REASON_W-1:0] SUR_RSN_TICK = 8'h0C;
localparam [SUR_REASON_W-1:0] SUR_RSN_PRICE = 8'h0D;
localparam [SUR_REASON_W-1:0] SUR_RSN_ECC = 8'h10;
localparam [SUR_REASON_W-1:0] SUR_RSN_ACCOUNT_UNKNOWN = 8'h11;
localparam [SUR_REASON_W-1:0] SUR_RSN_ACCOUNT_LOCKED = 8'h12;
localparam [SUR_REASON_W-1:0] SUR_RSN_KILL_GLOBAL = 8'h13;
localparam [SUR_REASON_W-1:0] SUR_RSN_KILL_SESSION = 8'h14;
localparam [SUR_REASON_W-1:0] SUR_RSN_KILL_ACCOUNT = 8'h15;
localparam [SUR_REASON_W-1:0] SUR_RSN_SYMBOL_UNKNOWN = 8'h16;
localparam [SUR_REASON_W-1:0] SUR_RSN_SYMBOL_RULE = 8'h17;
localparam [SUR_REASON_W-1:0] SUR_RSN_UNKNOWN_ORDER = 8'h18;
localparam [SUR_REASON_W-1:0] SUR_RSN_ORDER_MISMATCH = 8'h19;
localparam [SUR_REASON_W-1:0] SUR_RSN_ORDER_CLOSING = 8'h1A;
localparam [SUR_REASON_W-1:0] SUR_RSN_DUPLICATE_ID = 8'h1B;
localparam [SUR_REASON_W-1:0] SUR_RSN_GROUP_MOVE = 8'h1C;
localparam [SUR_REASON_W-1:0] SUR_RSN_THROTTLE_SESS = 8'h1D;
localparam [SUR_REASON_W-1:0] SUR_RSN_THROTTLE_ACCT = 8'h1E;
localparam [SUR_REASON_W-1:0] SUR_RSN_REPEAT = 8'h1F;
localparam [SUR_REASON_W-1:0] SUR_RSN_REF_MISSING = 8'h20;
localparam [SUR_REASON_W-1:0] SUR_RSN_REF_STALE = 8'h21;
localparam [SUR_REASON_W-1:0] SUR_RSN_COLLAR = 8'h22;
localparam [SUR_REASON_W-1:0] SUR_RSN_QTY_LIMIT = 8'h23;
localparam [SUR_REASON_W-1:0] SUR_RSN_NOTIONAL_RANGE = 8'h24;
localparam [SUR_REASON_W-1:0] SUR_RSN_NOTIONAL_LIMIT = 8'h25;
localparam [SUR_REASON_W-1:0] SUR_RSN_WORKING_LIMIT = 8'h26;
localparam [SUR_REASON_W-1:0] SUR_RSN_OPEN_BUY = 8'h27;
localparam [SUR_REASON_W-1:0] SUR_RSN_OPEN_SELL = 8'h28;
localparam [SUR_REASON_W-1:0] SUR_RSN_CREDIT = 8'h29;
localparam [SUR_REASON_W-1:0] SUR_RSN_POSITION = 8'h2A;
localparam [SUR_REASON_W-1:0] SUR_RSN_INDEX_FULL = 8'h2B;
localparam [SUR_REASON_W-1:0] SUR_RSN_ORDERS_FULL = 8'h2C;
localparam [SUR_REASON_W-1:0] SUR_RSN_POSITION_FULL = 8'h2D;
localparam [SUR_REASON_W-1:0] SUR_RSN_WASH_SET_FULL = 8'h2E;
localparam [SUR_REASON_W-1:0] SUR_RSN_WASH_SIDE_FULL = 8'h2F;
localparam [SUR_REASON_W-1:0] SUR_RSN_WASH_PENDING = 8'h30;
localparam [SUR_REASON_W-1:0] SUR_RSN_WASH_CROSS = 8'h31;
localparam [SUR_REASON_W-1:0] SUR_RSN_WASH_RETRY = 8'h32;
localparam [SUR_REASON_W-1:0] SUR_RSN_LOCATE = 8'h33;
localparam [SUR_REASON_W-1:0] SUR_RSN_LONG_SALE = 8'h34;

// Alarm and notice codes on the reject stream
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_GARBAGE = 8'h40;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_UNKNOWN = 8'h41;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_STALE = 8'h42;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_MISMATCH = 8'h43;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_LEAVES = 8'h44;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_DUP_EXEC = 8'h45;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_STATE = 8'h46;
localparam [SUR_REASON_W-1:0] SUR_RSN_EV_OVERFILL = 8'h47;
localparam [SUR_REASON_W-1:0] SUR_RSN_ECC_SINGLE = 8'h48;
localparam [SUR_REASON_W-1:0] SUR_RSN_ECC_DOUBLE = 8'h49;

// Wash policies (group record)
localparam [SUR_POLICY_W-1:0] SUR_POLICY_REJECT_NEW = 2'd0;
localparam [SUR_POLICY_W-1:0] SUR_POLICY_CANCEL_OLD = 2'd1;
localparam [SUR_POLICY_W-1:0] SUR_POLICY_BOTH = 2'd2;

// Order states (order record)
localparam [SUR_STATE_W-1:0] SUR_ST_FREE = 3'd0;
localparam [SUR_STATE_W-1:0] SUR_ST_SENT = 3'd1;
localparam [SUR_STATE_W-1:0] SUR_ST_WORKING = 3'd2;
localparam [SUR_STATE_W-1:0] SUR_ST_CANCEL_SENT = 3'd3;
localparam [SUR_STATE_W-1:0] SUR_ST_REPLACE_SENT = 3'd4;

// Table identifiers (indirect access, ECC reports)
localparam SUR_TID_W = 4;
localparam [SUR_TID_W-1:0] SUR_TID_ACCOUNT = 4'd0;
localparam [SUR_TID_W-1:0] SUR_TID_LIMIT = 4'd1;
localparam [SUR_TID_W-1:0] SUR_TID_GROUP = 4'd2;
localparam [SUR_TID_W-1:0] SUR_TID_SYMBOL = 4'd3;
localparam [SUR_TID_W-1:0] SUR_TID_LOCK = 4'd4;
localparam [SUR_TID_W-1:0] SUR_TID_EXPOSURE = 4'd5;
localparam [SUR_TID_W-1:0] SUR_TID_POSITION = 4'd6;
localparam [SUR_TID_W-1:0] SUR_TID_ORDER = 4'd7;
localparam [SUR_TID_W-1:0] SUR_TID_INDEX = 4'd8;
localparam [SUR_TID_W-1:0] SUR_TID_FREE = 4'd9;
localparam [SUR_TID_W-1:0] SUR_TID_WASH = 4'd10;
localparam [SUR_TID_W-1:0] SUR_TID_BUCKET = 4'd11;
localparam [SUR_TID_W-1:0] SUR_TID_EXECID = 4'd12;
localparam [SUR_TID_W-1:0] SUR_TID_WASH_LOC = 4'd13;
localparam [SUR_TID_W-1:0] SUR_TID_LOCATE = 4'd14;

// ECC report entry, one finding: into sur_ecc_q and from each unit to sur_csr_ecc
localparam SUR_ER_DOUBLE = 0;
localparam SUR_ER_TABLE = 1;
localparam SUR_ER_ADDR = 5;
localparam SUR_ER_W = 21;

// Position write and LOCATE: the symbol sits in TBL_DATA[15] bits [15:0], and
// the LOCATE delta in bits [47:0]
localparam SUR_PW_SYMBOL = 480;
localparam SUR_LC_DELTA = 0;

// Control operations: data bus and address widths
localparam SUR_CTL_DATA_W = 512;
localparam SUR_CTL_ADDR_W = 16;

// Account record
localparam SUR_ACC_VALID = 0;
localparam SUR_ACC_KILL = 1;
localparam SUR_ACC_GROUP = 2;
localparam SUR_ACC_LIMIT = 14;
localparam SUR_ACC_LONG_SALE = 26;
localparam SUR_ACC_W = 27;

// Limit record
localparam SUR_LIM_MAX_QTY = 0;
localparam SUR_LIM_MAX_NOTIONAL = 32;
localparam SUR_LIM_MAX_BUY = 96;
localparam SUR_LIM_MAX_SELL = 160;
localparam SUR_LIM_CREDIT = 224;
localparam SUR_LIM_MAX_POSITION = 288;
localparam SUR_LIM_MAX_WORKING = 352;
localparam SUR_LIM_W = 368;

// Group record
localparam SUR_GRP_POLICY = 0;
localparam SUR_GRP_W = 2;

// Symbol record
localparam SUR_SYM_VALID = 0;
localparam SUR_SYM_LOT = 1;
localparam SUR_SYM_TICK = 5;
localparam SUR_SYM_COLLAR = 9;
localparam SUR_SYM_REF_VALID = 25;
localparam SUR_SYM_REF_PRICE = 26;
localparam SUR_SYM_REF_TIME = 90;
localparam SUR_SYM_REC_W = 154;

// Account exposure record
localparam SUR_EXP_OPEN_BUY = 0;
localparam SUR_EXP_OPEN_SELL = 64;
localparam SUR_EXP_CREDIT = 128;
localparam SUR_EXP_WORKING = 192;
localparam SUR_EXP_GROUP = 208;
localparam SUR_EXP_W = 220;

// Position record (software view; the stored way adds its key)
localparam SUR_POS_NET = 0;
localparam SUR_POS_OPEN_BUY = 64;
localparam SUR_POS_OPEN_SELL = 128;
localparam SUR_POS_LOCATE = 192;
localparam SUR_POS_OPEN_SHORT = 240;
localparam SUR_POS_W = 288;

// Order record (software view)
localparam SUR_ORD_STATE = 0;
localparam SUR_ORD_GEN = 3;
localparam SUR_ORD_SESSION = 20;
localparam SUR_ORD_SIDE = 24;
localparam SUR_ORD_IS_MARKET = 25;
localparam SUR_ORD_REPLACEMENT = 26;
localparam SUR_ORD_SHORT = 27;
localparam SUR_ORD_ACCOUNT = 32;
localparam SUR_ORD_SYMBOL = 48;
localparam SUR_ORD_LINK = 64;
localparam SUR_ORD_INDEX_WAY = 80;
localparam SUR_ORD_QTY = 96;
localparam SUR_ORD_LEAVES = 128;
localparam SUR_ORD_EXEC_ID = 160;
localparam SUR_ORD_PRICE = 192;
localparam SUR_ORD_RESERVED = 256;
localparam SUR_ORD_CLORDID = 320;
localparam SUR_ORD_W = 384;

// Wash store key and the place of an order's slot
localparam SUR_WASH_KEY_W = SUR_GROUP_W + SUR_SYM_W;
localparam SUR_WASH_SET_W = 12;
localparam SUR_WASH_WAY_W = 3;
localparam SUR_WASH_SLOT_W = 4;
localparam SUR_WASH_LOC_W = 1 + SUR_WASH_SET_W + SUR_WASH_WAY_W;

// Wash slot, 16 per side of an entry. Prices are positive, so 63 bits hold them.
localparam SUR_WS_VALID = 0;
localparam SUR_WS_PENDING = 1;
localparam SUR_WS_MARKET = 2;
localparam SUR_WS_SESSION = 3;
localparam SUR_WS_TOKEN = 7;
localparam SUR_WS_PRICE = 39;
localparam SUR_WS_PRICE_W = 63;
localparam SUR_WS_SHORT = 102;
localparam SUR_WS_W = 103;

// WASH table read: selection in TBL_DATA, result layout
localparam SUR_WR_SEL_WAY = 0;
localparam SUR_WR_SEL_SIDE = 3;
localparam SUR_WR_SEL_SLOT = 4;
localparam SUR_WR_KEY = 0;
localparam SUR_WR_VALID = 26;
localparam SUR_WR_SLOT = 32;

// Gate cancel of one crossing slot, as the wash matcher hands it to the verdict unit
localparam SUR_GC_TOKEN = 0;
localparam SUR_GC_SESSION = 32;
localparam SUR_GC_SHORT = 36;
localparam SUR_GC_W = 37;

// Account bucket word: token bucket and repeat fingerprint of one account
localparam SUR_BK_DEFICIT = 0;
localparam SUR_BK_MARK = 32;
localparam SUR_BK_SYMBOL = 64;
localparam SUR_BK_SIDE = 78;
localparam SUR_BK_SIDE_W = 2;
localparam SUR_BK_QTY = 80;
localparam SUR_BK_PRICE = 112;
localparam SUR_BK_TIME = 176;
localparam SUR_BK_W = 240;
localparam SUR_BUCKET_W = 32;

// Execution-ID filter set: four ways of valid bit and ID, then the round-robin way
localparam SUR_XID_VALID = 0;
localparam SUR_XID_ID = 1;
localparam SUR_XID_WAY_W = 1 + SUR_EXECID_W;
localparam SUR_XID_NEXT = SUR_EXECID_WAYS * SUR_XID_WAY_W;
localparam SUR_XID_W = SUR_XID_NEXT + 2;
