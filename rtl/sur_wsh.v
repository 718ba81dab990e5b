// Wash-trade matcher
//
// Every group and symbol pair with live orders has an entry in a two-choice
// hashed store: the tags (entry valid and key) of both candidate sets are read
// at P2, and the entry's payload word of 16 buy and 16 sell slots at P5. Events
// find the payload word through a WASH_LOC word per handle, read at P0. Each
// stage merges the writes issued at P11 into its view, so the checks at P9 see
// every earlier operation, and a second set of results with the event at P10
// applied is picked at P10 by that event's commit. A WASH clear runs down the
// pipeline like a WASH read and an ORDER retire like an event that closes.
module sur_wsh #(
    parameter SYMBOLS   = 16384,
    parameter ORDERS    = 32768,
    parameter WASH_SETS = 4096
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_session_p0,
  op_desc_p0,
  ctl_table_p0,
  ctl_addr_p0,
  ctl_data_p0,
  csr_scrub_en,
  map_group_p2,
  map_group_known_p2,
  map_policy_p5,
  wot_token_p11,
  wot_close_p10,
  wot_unmark_p10,
  vdt_commit_p11,
  vdt_mark_p11,
  wsh_fail_p10,
  wsh_reason_p10,
  wsh_dbe_p10,
  wsh_cancel_p10,
  wsh_cancel_mask_p11,
  wsh_cancel_slots_p11,
  wsh_stall,
  wsh_init_done,
  wsh_scrub_lap,
  wsh_ctl_done,
  wsh_ctl_rdata,
  wsh_ctl_status,
  wsh_ecc_valid,
  wsh_ecc_double,
  wsh_ecc_table,
  wsh_ecc_addr
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  // only the side, type, symbol, price and token fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_scrub_en;
  input [SUR_GROUP_W-1:0] map_group_p2;
  input map_group_known_p2;
  input [SUR_POLICY_W-1:0] map_policy_p5;
  input [SUR_TOKEN_W-1:0] wot_token_p11;
  input wot_close_p10;
  input wot_unmark_p10;
  input vdt_commit_p11;
  input vdt_mark_p11;
  output wsh_fail_p10;
  output [SUR_REASON_W-1:0] wsh_reason_p10;
  output wsh_dbe_p10;
  output wsh_cancel_p10;
  output [SUR_WASH_SLOTS-1:0] wsh_cancel_mask_p11;
  output [SUR_WASH_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  output wsh_stall;
  output wsh_init_done;
  output wsh_scrub_lap;
  output wsh_ctl_done;
  output [SUR_CTL_DATA_W-1:0] wsh_ctl_rdata;
  output [3:0] wsh_ctl_status;
  output wsh_ecc_valid;
  output wsh_ecc_double;
  output [SUR_TID_W-1:0] wsh_ecc_table;
  output [15:0] wsh_ecc_addr;

  localparam ST_LOC_DATA = SUR_TBL_RD_LAT;
  localparam ST_TAG_READ = SUR_P_RD_WASH_TAG;
  localparam ST_TAG_DATA = SUR_P_RD_WASH_TAG + SUR_TBL_RD_LAT;
  localparam ST_POLICY = 5;
  localparam ST_PAY_READ = SUR_P_RD_WASH_SLOT;
  localparam ST_PAY_DATA = SUR_P_RD_WASH_SLOT + SUR_TBL_RD_LAT;
  localparam ST_CHECK = SUR_P_FORWARD;
  localparam ST_DECIDE = SUR_P_DECIDE;
  localparam ST_LAST = SUR_P_COMMIT;
  localparam STAGES = ST_LAST + 1;

  localparam SET_W = $clog2(WASH_SETS);
  localparam HANDLE_AW = $clog2(ORDERS);
  localparam WAYS = SUR_WASH_WAYS;
  localparam WAY_W = SUR_WASH_WAY_W;
  localparam TAGS = 2 * WAYS;
  localparam SIDE_SLOTS = SUR_WASH_SLOTS;
  localparam SLOTS = 2 * SIDE_SLOTS;
  localparam WORD_W = SLOTS * SUR_WS_W;
  localparam KEY_W = SUR_WASH_KEY_W;
  localparam PAY_AW = SET_W + WAY_W;
  localparam LOC_PAD_W = SUR_WASH_SET_W - SET_W;

  // tag word
  localparam TAG_VALID = 0;
  localparam TAG_KEY = 1;
  localparam TAG_W = TAG_KEY + KEY_W;

  // place of an entry: sub-table, set and way
  localparam FOC_WAY = 0;
  localparam FOC_SET = FOC_WAY + WAY_W;
  localparam FOC_SUB = FOC_SET + SET_W;
  localparam FOC_W = FOC_SUB + 1;

  // WASH_LOC word
  localparam LOC_WAY = 0;
  localparam LOC_SET = LOC_WAY + WAY_W;
  localparam LOC_SUB = LOC_SET + SUR_WASH_SET_W;

  // operation fields carried down the pipeline
  localparam OP_ORDER = 0;
  localparam OP_EVENT = 1;
  localparam OP_READ = 2;
  localparam OP_SELL = 3;
  localparam OP_MARKET = 4;
  localparam OP_KNOWN = 5;
  localparam OP_SYM_OK = 6;
  localparam OP_HANDLE_OK = 7;
  localparam OP_BAD = 8;
  localparam OP_CLEAR = 9;
  localparam OP_RETIRE = 10;
  localparam OP_CTL_SUB = 11;
  localparam OP_CTL_SIDE = 12;
  localparam OP_CTL_WAY = 13;
  localparam OP_CTL_SLOT = OP_CTL_WAY + WAY_W;
  localparam OP_SESSION = OP_CTL_SLOT + SUR_WASH_SLOT_W;
  localparam OP_HANDLE = OP_SESSION + SUR_SESSION_W;
  localparam OP_SYMBOL = OP_HANDLE + SUR_HANDLE_W;
  localparam OP_GROUP = OP_SYMBOL + SUR_SYM_W;
  localparam OP_POLICY = OP_GROUP + SUR_GROUP_W;
  localparam OP_SET0 = OP_POLICY + SUR_POLICY_W;
  localparam OP_SET1 = OP_SET0 + SET_W;
  localparam OP_PRICE = OP_SET1 + SET_W;
  localparam OP_SHORT = OP_PRICE + SUR_WS_PRICE_W;
  localparam OP_W = OP_SHORT + 1;

  localparam [31:0] SYMBOLS_WORD = SYMBOLS;
  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [31:0] SETS_WORD = WASH_SETS;

  function [WAY_W-1:0] way_of;
    input [WAYS-1:0] onehot;
    integer i;
    begin
      way_of = {WAY_W{1'b0}};
      for (i = 0; i < WAYS; i = i + 1) begin
        if (onehot[i]) way_of = way_of | i[WAY_W-1:0];
      end
    end
  endfunction

  // launch decode
  wire                              p0_order;
  wire                              p0_event;
  wire                              p0_read;
  wire                              p0_clear;
  wire                              p0_retire;
  wire [          SUR_HANDLE_W-1:0] p0_handle;
  wire                              retire11;
  // the generation of an event's token is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           SUR_TOKEN_W-1:0] p0_token;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                  OP_W-1:0] p0_op;

  // stage registers, stage k at slice k-1
  reg  [          ST_LAST*OP_W-1:0] st_op;
  reg  [          ST_LAST*TAGS-1:0] st_taken;
  reg  [          ST_LAST*TAGS-1:0] st_match;
  reg  [          ST_LAST*TAGS-1:0] st_tovr;
  reg  [          ST_LAST*TAGS-1:0] st_trsbe;
  reg  [          ST_LAST*TAGS-1:0] st_trdbe;
  reg  [          ST_LAST*TAGS-1:0] st_tdbe;
  reg  [         ST_LAST*KEY_W-1:0] st_rkey;
  reg  [ST_LAST*SUR_WASH_LOC_W-1:0] st_loc;
  reg  [               ST_LAST-1:0] st_lovr;
  reg  [               ST_LAST-1:0] st_lgone;
  reg  [               ST_LAST-1:0] st_lrsbe;
  reg  [               ST_LAST-1:0] st_lrdbe;
  reg  [               ST_LAST-1:0] st_ldbe;
  reg  [         ST_LAST*FOC_W-1:0] st_focus;
  reg  [               ST_LAST-1:0] st_fvalid;

  // every stage, stage 0 from the launch bus; the commit stage uses only part
  // of the view and synthesis drops the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           STAGES*OP_W-1:0] cur_op;
  wire [           STAGES*TAGS-1:0] cur_taken;
  wire [           STAGES*TAGS-1:0] cur_match;
  wire [           STAGES*TAGS-1:0] cur_tovr;
  wire [           STAGES*TAGS-1:0] cur_trsbe;
  wire [           STAGES*TAGS-1:0] cur_trdbe;
  wire [           STAGES*TAGS-1:0] cur_tdbe;
  wire [          STAGES*KEY_W-1:0] cur_rkey;
  wire [ STAGES*SUR_WASH_LOC_W-1:0] cur_loc;
  wire [                STAGES-1:0] cur_lovr;
  wire [                STAGES-1:0] cur_lgone;
  wire [                STAGES-1:0] cur_lrsbe;
  wire [                STAGES-1:0] cur_lrdbe;
  wire [                STAGES-1:0] cur_ldbe;
  wire [          STAGES*FOC_W-1:0] cur_focus;
  wire [                STAGES-1:0] cur_fvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  // views after this cycle's commit, written into stage k+1
  wire [          ST_LAST*OP_W-1:0] nxt_op;
  wire [          ST_LAST*TAGS-1:0] nxt_taken;
  wire [          ST_LAST*TAGS-1:0] nxt_match;
  wire [          ST_LAST*TAGS-1:0] nxt_tovr;
  wire [          ST_LAST*TAGS-1:0] nxt_trsbe;
  wire [          ST_LAST*TAGS-1:0] nxt_trdbe;
  wire [          ST_LAST*TAGS-1:0] nxt_tdbe;
  wire [         ST_LAST*KEY_W-1:0] nxt_rkey;
  wire [ST_LAST*SUR_WASH_LOC_W-1:0] nxt_loc;
  wire [               ST_LAST-1:0] nxt_lovr;
  wire [               ST_LAST-1:0] nxt_lgone;
  wire [               ST_LAST-1:0] nxt_lrsbe;
  wire [               ST_LAST-1:0] nxt_lrdbe;
  wire [               ST_LAST-1:0] nxt_ldbe;
  wire [         ST_LAST*FOC_W-1:0] nxt_focus;
  wire [               ST_LAST-1:0] nxt_fvalid;

  // P2 key and tag reads
  wire [                 KEY_W-1:0] p2_key;
  wire                              p2_read;
  wire [           SUR_GROUP_W-1:0] p2_group;
  wire [                 SET_W-1:0] group_hash0;
  wire [                 SET_W-1:0] group_hash1;
  wire [                 SET_W-1:0] symbol_hash0;
  wire [                 SET_W-1:0] symbol_hash1;
  wire                              p2_known;
  wire                              tag_rd_en;
  wire [                 SET_W-1:0] tag_rd_set0;
  wire [                 SET_W-1:0] tag_rd_set1;
  wire [            TAGS*TAG_W-1:0] tag_rd_word;
  wire [                  TAGS-1:0] tag_rd_single;
  wire [                  TAGS-1:0] tag_rd_double;
  wire [                  TAGS-1:0] tag_rd_valid;
  wire [                  TAGS-1:0] tag_rd_match;
  wire                              tag_stall;
  wire                              tag_init_done;

  // WASH_LOC
  wire                              loc_rd_en;
  wire [        SUR_WASH_LOC_W-1:0] loc_rd_data;
  wire                              loc_rd_single;
  wire                              loc_rd_double;
  wire                              loc_stall;
  wire                              loc_init_done;

  // payload read at P5, data and views from P8
  wire [                 FOC_W-1:0] p5_focus;
  wire                              p5_read;
  wire [                       1:0] pay_rd_en;
  wire                              pay_rd_valid;
  wire [                 FOC_W-1:0] pay_rd_place;
  wire [                WORD_W-1:0] pay_rd_data;
  wire                              pay_rd_single;
  wire                              pay_rd_double;
  wire                              pay_stall;
  wire                              pay_init_done;
  wire [                WORD_W-1:0] pw9;
  wire [                WORD_W-1:0] pw10;
  wire [                WORD_W-1:0] pw11;
  wire                              pw_dbe9;
  wire                              pw_read_sbe;
  wire                              pw_read_dbe;
  wire [                 FOC_W-1:0] pw_read_place;
  wire                              pw_read_sbe11;
  wire                              pw_read_dbe11;
  wire                              pw_view_dbe10;
  wire                              pw_dbe10;

  // the P10 place as if no WASH_LOC write hit it, for the double at P10
  wire [                 FOC_W-1:0] stay_focus10;
  wire                              stay_fvalid10;
  wire                              loc_hit10;

  // commit bus at P11
  wire                              bus_tag_we;
  wire [                 TAG_W-1:0] bus_tag_word;
  wire                              bus_pay_we;
  wire [                 FOC_W-1:0] bus_focus;
  wire [                WORD_W-1:0] bus_pay_word;
  wire                              bus_loc_we;
  // the WASH_LOC table takes the address bits of the handle only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          SUR_HANDLE_W-1:0] bus_loc_handle;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        SUR_WASH_LOC_W-1:0] bus_loc_word;

  wire [                  WAYS-1:0] bus_tag_ways;

  // the commit bus for either value of vdt_commit_p11, index 1 for a commit
  wire [                       1:0] tag_we_by_commit;
  wire [                       1:0] tag_new_by_commit;
  wire [                       1:0] loc_we_by_commit;
  wire [                 KEY_W-1:0] commit_key;
  wire [          SUR_HANDLE_W-1:0] commit_handle;
  wire [                       1:0] pay_we_by_commit;
  wire [                       1:0] sweep_by_commit;
  wire [               2*FOC_W-1:0] pay_focus_by_commit;

  // payload write port, shared by the commit bus and the sweep
  wire                              pay_wr_en;
  wire [                 FOC_W-1:0] pay_wr_focus;
  wire [                WORD_W-1:0] pay_wr_word;

  // sweep of a set that a clear empties
  reg  [                  WAYS-1:0] sweep_ways;
  reg                               sweep_sub;
  reg  [                 SET_W-1:0] sweep_set;
  wire [                  WAYS-1:0] sweep_first;
  wire [                  WAYS-1:0] sweep_hit;
  wire                              sweep_we;
  wire [               ST_DECIDE:0] clear_at;
  wire                              clear_hold;

  // scrub findings and laps of the tables
  wire                              scrub_hold;
  wire [                  TAGS-1:0] tag_lap;
  wire [                       1:0] tag_err_valid;
  wire [                       1:0] tag_err_double;
  wire [               2*SET_W-1:0] tag_err_set;
  wire [                       3:0] pay_lap;
  wire [                       1:0] pay_err_valid;
  wire [                       1:0] pay_err_double;
  wire [              2*PAY_AW-1:0] pay_err_addr;
  wire                              loc_lap;
  wire                              loc_err_valid;
  wire                              loc_err_double;
  wire [             HANDLE_AW-1:0] loc_err_addr;
  wire                              ecc_stall;

  genvar k;
  genvar g;
  genvar c;

  // ---------------------------------------------------------------------
  // launch
  // ---------------------------------------------------------------------

  assign p0_order = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign p0_event = op_valid_p0 & (op_kind_p0 >= SUR_OP_EV_ACK) & (op_kind_p0 <= SUR_OP_EV_UNSOL_CANCEL);
  assign p0_read = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_WASH_READ);
  assign p0_clear = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_WASH);
  assign p0_retire = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_ORDER_RETIRE);

  // the second operation of a replace ack acts on the replacement in token 2
  assign p0_token = op_desc_p0[SUR_E_TOKEN+:SUR_TOKEN_W];
  assign p0_handle = p0_retire ? ctl_addr_p0[SUR_HANDLE_W-1:0] : p0_token[SUR_HANDLE_W-1:0];

  assign p0_op[OP_ORDER] = p0_order;
  assign p0_op[OP_EVENT] = p0_event | p0_retire;
  assign p0_op[OP_READ] = p0_read | p0_clear;
  assign p0_op[OP_SELL] = (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SELL) | (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SHORT);
  assign p0_op[OP_MARKET] = (op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET);
  assign p0_op[OP_KNOWN] = 1'b0;
  assign p0_op[OP_SYM_OK] = ({16'd0, op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W]} < SYMBOLS_WORD);
  assign p0_op[OP_HANDLE_OK] = ({17'd0, p0_handle} < ORDERS_WORD) & ~(p0_retire & ctl_addr_p0[15]);
  assign p0_op[OP_BAD] = ({17'd0, ctl_addr_p0[14:0]} >= SETS_WORD);
  assign p0_op[OP_CLEAR] = p0_clear;
  assign p0_op[OP_RETIRE] = p0_retire;
  assign p0_op[OP_CTL_SUB] = ctl_addr_p0[15];
  assign p0_op[OP_CTL_SIDE] = ctl_data_p0[SUR_WR_SEL_SIDE];
  assign p0_op[OP_CTL_WAY+:WAY_W] = ctl_data_p0[SUR_WR_SEL_WAY+:WAY_W];
  assign p0_op[OP_CTL_SLOT+:SUR_WASH_SLOT_W] = ctl_data_p0[SUR_WR_SEL_SLOT+:SUR_WASH_SLOT_W];
  assign p0_op[OP_SESSION+:SUR_SESSION_W] = op_session_p0;
  assign p0_op[OP_HANDLE+:SUR_HANDLE_W] = p0_handle;
  assign p0_op[OP_SYMBOL+:SUR_SYM_W] = op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_W];
  assign p0_op[OP_GROUP+:SUR_GROUP_W] = {SUR_GROUP_W{1'b0}};
  assign p0_op[OP_POLICY+:SUR_POLICY_W] = {SUR_POLICY_W{1'b0}};
  assign p0_op[OP_SET0+:SET_W] = ctl_addr_p0[SET_W-1:0];
  assign p0_op[OP_SET1+:SET_W] = ctl_addr_p0[SET_W-1:0];
  assign p0_op[OP_PRICE+:SUR_WS_PRICE_W] = (op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET)
                                         ? {SUR_WS_PRICE_W{1'b0}} : op_desc_p0[SUR_D_PRICE+:SUR_WS_PRICE_W];
  assign p0_op[OP_SHORT] = (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SHORT);

  assign cur_op = {st_op, p0_op};
  assign cur_taken = {st_taken, {TAGS{1'b0}}};
  assign cur_match = {st_match, {TAGS{1'b0}}};
  assign cur_tovr = {st_tovr, {TAGS{1'b0}}};
  assign cur_trsbe = {st_trsbe, {TAGS{1'b0}}};
  assign cur_trdbe = {st_trdbe, {TAGS{1'b0}}};
  assign cur_tdbe = {st_tdbe, {TAGS{1'b0}}};
  assign cur_rkey = {st_rkey, {KEY_W{1'b0}}};
  assign cur_loc = {st_loc, {SUR_WASH_LOC_W{1'b0}}};
  assign cur_lovr = {st_lovr, 1'b0};
  assign cur_lgone = {st_lgone, 1'b0};
  assign cur_lrsbe = {st_lrsbe, 1'b0};
  assign cur_lrdbe = {st_lrdbe, 1'b0};
  assign cur_ldbe = {st_ldbe, 1'b0};
  assign cur_focus = {st_focus, {FOC_W{1'b0}}};
  assign cur_fvalid = {st_fvalid, 1'b0};

  // ---------------------------------------------------------------------
  // WASH_LOC at P0, by the event's handle
  // ---------------------------------------------------------------------

  assign loc_rd_en = p0_op[OP_EVENT] & p0_op[OP_HANDLE_OK];

  sur_wsh_loc #(
      .ORDERS(ORDERS)
  ) u_loc (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (loc_rd_en),
      .rd_addr         (p0_handle[HANDLE_AW-1:0]),
      .rd_data         (loc_rd_data),
      .rd_single       (loc_rd_single),
      .rd_double       (loc_rd_double),
      .wr_en           (bus_loc_we),
      .wr_addr         (bus_loc_handle[HANDLE_AW-1:0]),
      .wr_data         (bus_loc_word),
      .scrub_en        (csr_scrub_en),
      .scrub_hold      (scrub_hold),
      .scrub_lap       (loc_lap),
      .scrub_err_valid (loc_err_valid),
      .scrub_err_double(loc_err_double),
      .scrub_err_addr  (loc_err_addr),
      .stall_req       (loc_stall),
      .init_done       (loc_init_done)
  );

  // ---------------------------------------------------------------------
  // tags at P2: both candidate sets of the key, or the set of a WASH read
  // ---------------------------------------------------------------------

  assign p2_key   = {map_group_p2, cur_op[ST_TAG_READ*OP_W+OP_SYMBOL+:SUR_SYM_W]};
  assign p2_known = cur_op[ST_TAG_READ*OP_W+OP_ORDER] & cur_op[ST_TAG_READ*OP_W+OP_SYM_OK] & map_group_known_p2;

  // The hash is linear over GF(2), so the symbol, which comes from a
  // register, is hashed apart from the late group and the two are added last.
  // A WASH read masks the group off and puts its own sets in place of the
  // symbol's hash, which keeps the read mux off the path of the group.
  assign p2_read  = cur_op[ST_TAG_READ*OP_W+OP_READ];
  assign p2_group = map_group_p2 & {SUR_GROUP_W{~p2_read}};

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_group (
      .key ({p2_group, {SUR_SYM_W{1'b0}}}),
      .set0(group_hash0),
      .set1(group_hash1)
  );

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_symbol (
      .key ({{SUR_GROUP_W{1'b0}}, cur_op[ST_TAG_READ*OP_W+OP_SYMBOL+:SUR_SYM_W]}),
      .set0(symbol_hash0),
      .set1(symbol_hash1)
  );

  assign tag_rd_en   = p2_known | (p2_read & ~cur_op[ST_TAG_READ*OP_W+OP_BAD]);
  assign tag_rd_set0 = (p2_read ? cur_op[ST_TAG_READ*OP_W+OP_SET0+:SET_W] : symbol_hash0) ^ group_hash0;
  assign tag_rd_set1 = (p2_read ? cur_op[ST_TAG_READ*OP_W+OP_SET1+:SET_W] : symbol_hash1) ^ group_hash1;

  sur_wsh_tags #(
      .WASH_SETS(WASH_SETS),
      .WORD_W   (TAG_W)
  ) u_tags (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (tag_rd_en),
      .rd_set0         (tag_rd_set0),
      .rd_set1         (tag_rd_set1),
      .rd_word         (tag_rd_word),
      .rd_single       (tag_rd_single),
      .rd_double       (tag_rd_double),
      .wr_en           (bus_tag_we),
      .wr_sub          (bus_focus[FOC_SUB]),
      .wr_ways         (bus_tag_ways),
      .wr_set          (bus_focus[FOC_SET+:SET_W]),
      .wr_word         (bus_tag_word),
      .scrub_en        (csr_scrub_en),
      .scrub_hold      (scrub_hold),
      .scrub_lap       (tag_lap),
      .scrub_err_valid (tag_err_valid),
      .scrub_err_double(tag_err_double),
      .scrub_err_set   (tag_err_set),
      .stall_req       (tag_stall),
      .init_done       (tag_init_done)
  );

  generate
    for (g = 0; g < TAGS; g = g + 1) begin : gen_tag_word
      wire [TAG_W-1:0] word = tag_rd_word[g*TAG_W+:TAG_W];
      // A tag with a double-bit error matches no key, whichever bits failed.
      wire readable = word[TAG_VALID] & ~tag_rd_double[g];
      assign tag_rd_valid[g] = word[TAG_VALID];
      assign tag_rd_match[g] = readable & (word[TAG_KEY+:KEY_W] == cur_op[ST_TAG_DATA*OP_W+OP_SYMBOL+:KEY_W]);
    end
  endgenerate

  // ---------------------------------------------------------------------
  // stages: fields, tag view, WASH_LOC view and the entry's place
  // ---------------------------------------------------------------------

  generate
    for (k = 0; k < ST_LAST; k = k + 1) begin : gen_stage
      wire [OP_W-1:0] op = cur_op[k*OP_W+:OP_W];
      wire is_read = op[OP_READ] & ~op[OP_BAD];
      wire known = (k == ST_TAG_READ) ? p2_known : op[OP_KNOWN];
      wire tag_tracked = (k >= ST_TAG_READ) & ((op[OP_ORDER] & known) | is_read);
      wire [KEY_W-1:0] key = (k == ST_TAG_READ) ? p2_key : op[OP_SYMBOL+:KEY_W];
      wire [SET_W-1:0] set0 = (k == ST_TAG_READ) ? tag_rd_set0 : op[OP_SET0+:SET_W];
      wire [SET_W-1:0] set1 = (k == ST_TAG_READ) ? tag_rd_set1 : op[OP_SET1+:SET_W];
      wire tag_data = (k == ST_TAG_DATA);
      wire [TAGS-1:0] in_ovr = cur_tovr[k*TAGS+:TAGS];
      wire [TAGS-1:0] take_read = {TAGS{tag_data}} & ~in_ovr;
      wire [TAGS-1:0] base_taken = (take_read & tag_rd_valid) | (~take_read & cur_taken[k*TAGS+:TAGS]);
      wire [TAGS-1:0] base_match = (take_read & tag_rd_match) | (~take_read & cur_match[k*TAGS+:TAGS]);
      wire [TAGS-1:0] base_dbe = (take_read & tag_rd_double) | (~take_read & cur_tdbe[k*TAGS+:TAGS]);
      wire [TAGS-1:0] tag_place;
      wire [TAGS-1:0] tag_hit;
      wire [TAGS-1:0] after_match;
      wire [3:0] sel = {op[OP_CTL_SUB], op[OP_CTL_WAY+:WAY_W]};
      wire [KEY_W-1:0] base_rkey;
      wire [SUR_WASH_LOC_W-1:0] base_loc;
      wire base_ldbe;
      wire loc_same;
      wire loc_hit;
      wire [SUR_WASH_LOC_W-1:0] after_loc;
      wire after_ldbe;
      wire [FOC_W-1:0] focus;
      wire fvalid;
      wire [OP_W-1:0] next_op;

      // forwarding for either value of vdt_commit_p11
      wire [2*TAGS-1:0] hit_by_commit;
      wire [2*TAGS-1:0] match_by_commit;
      wire [1:0] loc_hit_by_commit;
      wire [2*SUR_WASH_LOC_W-1:0] loc_by_commit;
      wire [1:0] ldbe_by_commit;
      wire [1:0] gone_by_commit;
      wire [2*FOC_W-1:0] focus_by_commit;
      // only the stage at P10 reads the place of an order apart
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*FOC_W-1:0] order_focus_by_commit;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [1:0] fvalid_by_commit;

      for (g = 0; g < TAGS; g = g + 1) begin : gen_hit
        localparam SUB = g / WAYS;
        localparam WAY = g % WAYS;
        localparam [0:0] SUB_CODE = SUB[0];
        assign tag_place[g] = (bus_focus[FOC_SUB] == SUB_CODE) & bus_tag_ways[WAY]
                            & (bus_focus[FOC_SET+:SET_W] == ((g < WAYS) ? set0 : set1));
      end

      assign base_loc = ((k == ST_LOC_DATA) & ~cur_lovr[k]) ? loc_rd_data : cur_loc[k*SUR_WASH_LOC_W+:SUR_WASH_LOC_W];
      assign base_ldbe = ((k == ST_LOC_DATA) & ~cur_lovr[k]) ? loc_rd_double : cur_ldbe[k];
      assign loc_same  = retire11 ? (commit_handle == op[OP_HANDLE+:SUR_HANDLE_W])
                                  : (wot_token_p11[SUR_HANDLE_W-1:0] == op[OP_HANDLE+:SUR_HANDLE_W]);

      // The place at P5 is the payload read address, so the whole view of
      // the stage is worked out for a commit and for none, and the late
      // vdt_commit_p11 picks one just before the table.
      for (c = 0; c < 2; c = c + 1) begin : gen_commit
        wire [TAGS-1:0] hit = {TAGS{tag_we_by_commit[c]}} & tag_place;
        wire [TAGS-1:0] match = (base_match & ~hit) | (hit & {TAGS{tag_new_by_commit[c] & (commit_key == key)}});
        wire lhit = loc_we_by_commit[c] & loc_same;
        wire [SUR_WASH_LOC_W-1:0] loc = lhit ? bus_loc_word : base_loc;
        wire ldbe = ~lhit & base_ldbe;
        // A retire writes the WASH_LOC word without a payload word at the
        // place it names. An event that learns of it after its payload read
        // has no word to act on, so it loses its place.
        wire gone = cur_lgone[k] | (lhit & retire11 & (k > ST_PAY_READ));
        wire found;
        wire [FOC_W-1:0] order_focus = {
          |match[TAGS-1:WAYS], (|match[TAGS-1:WAYS]) ? set1 : set0, way_of(match[WAYS-1:0] | match[TAGS-1:WAYS])
        };

        if (LOC_PAD_W > 0) begin : gen_loc_range
          wire loc_in_range = (loc[LOC_SET+SET_W+:LOC_PAD_W] == {LOC_PAD_W{1'b0}});
          assign found = (op[OP_ORDER] & known & (|match))
                       | (op[OP_EVENT] & op[OP_HANDLE_OK] & ~ldbe & ~gone & loc_in_range) | is_read;
        end else begin : gen_loc_full
          assign found = (op[OP_ORDER] & known & (|match)) | (op[OP_EVENT] & op[OP_HANDLE_OK] & ~ldbe & ~gone) | is_read;
        end

        assign hit_by_commit[c*TAGS+:TAGS] = hit;
        assign match_by_commit[c*TAGS+:TAGS] = match;
        assign loc_hit_by_commit[c] = lhit;
        assign loc_by_commit[c*SUR_WASH_LOC_W+:SUR_WASH_LOC_W] = loc;
        assign ldbe_by_commit[c] = ldbe;
        assign gone_by_commit[c] = gone;
        assign fvalid_by_commit[c] = found;
        assign order_focus_by_commit[c*FOC_W+:FOC_W] = order_focus;
        assign focus_by_commit[c*FOC_W+:FOC_W] = op[OP_ORDER] ? order_focus
                                               : op[OP_EVENT] ? {loc[LOC_SUB], loc[LOC_SET+:SET_W], loc[LOC_WAY+:WAY_W]}
                                               : {op[OP_CTL_SUB], op[OP_SET0+:SET_W], op[OP_CTL_WAY+:WAY_W]};
      end

      assign tag_hit = vdt_commit_p11 ? hit_by_commit[TAGS+:TAGS] : hit_by_commit[0+:TAGS];
      assign after_match = vdt_commit_p11 ? match_by_commit[TAGS+:TAGS] : match_by_commit[0+:TAGS];
      assign loc_hit = vdt_commit_p11 ? loc_hit_by_commit[1] : loc_hit_by_commit[0];
      assign after_loc = vdt_commit_p11 ? loc_by_commit[SUR_WASH_LOC_W+:SUR_WASH_LOC_W] : loc_by_commit[0+:SUR_WASH_LOC_W];
      assign after_ldbe = vdt_commit_p11 ? ldbe_by_commit[1] : ldbe_by_commit[0];
      assign focus = vdt_commit_p11 ? focus_by_commit[FOC_W+:FOC_W] : focus_by_commit[0+:FOC_W];
      assign fvalid = vdt_commit_p11 ? fvalid_by_commit[1] : fvalid_by_commit[0];

      if (k == ST_DECIDE) begin : gen_stay
        wire [FOC_W-1:0] order_focus = vdt_commit_p11 ? order_focus_by_commit[FOC_W+:FOC_W]
                                                      : order_focus_by_commit[0+:FOC_W];
        wire stay_event;

        if (LOC_PAD_W > 0) begin : gen_loc_range
          assign stay_event = op[OP_EVENT] & op[OP_HANDLE_OK] & ~base_ldbe & ~cur_lgone[k]
                            & (base_loc[LOC_SET+SET_W+:LOC_PAD_W] == {LOC_PAD_W{1'b0}});
        end else begin : gen_loc_full
          assign stay_event = op[OP_EVENT] & op[OP_HANDLE_OK] & ~base_ldbe & ~cur_lgone[k];
        end

        assign stay_focus10 = op[OP_ORDER] ? order_focus
                            : op[OP_EVENT] ? {base_loc[LOC_SUB], base_loc[LOC_SET+:SET_W], base_loc[LOC_WAY+:WAY_W]}
                            : {op[OP_CTL_SUB], op[OP_SET0+:SET_W], op[OP_CTL_WAY+:WAY_W]};
        assign stay_fvalid10 = (op[OP_ORDER] & known & (|after_match)) | stay_event | is_read;
        assign loc_hit10 = loc_hit;
      end

      assign nxt_taken[k*TAGS+:TAGS] = {TAGS{tag_tracked}}
                                     & ((base_taken & ~tag_hit) | (tag_hit & {TAGS{bus_tag_word[TAG_VALID]}}));
      assign nxt_match[k*TAGS+:TAGS] = {TAGS{tag_tracked}} & after_match;
      assign nxt_tovr[k*TAGS+:TAGS] = {TAGS{tag_tracked}} & (in_ovr | tag_hit);

      // Findings are reported as read, also when a write overtook the word.
      assign nxt_trsbe[k*TAGS+:TAGS] = {TAGS{tag_tracked}} & (tag_data ? tag_rd_single : cur_trsbe[k*TAGS+:TAGS]);
      assign nxt_trdbe[k*TAGS+:TAGS] = {TAGS{tag_tracked}} & (tag_data ? tag_rd_double : cur_trdbe[k*TAGS+:TAGS]);
      assign nxt_tdbe[k*TAGS+:TAGS] = {TAGS{tag_tracked}} & base_dbe & ~tag_hit;

      // key of the way a WASH read selects
      assign base_rkey = (tag_data & ~in_ovr[sel]) ? tag_rd_word[sel*TAG_W+TAG_KEY+:KEY_W] : cur_rkey[k*KEY_W+:KEY_W];
      assign nxt_rkey[k*KEY_W+:KEY_W] = tag_hit[sel] ? bus_tag_word[TAG_KEY+:KEY_W] : base_rkey;

      // WASH_LOC view, forwarded by handle
      assign nxt_loc[k*SUR_WASH_LOC_W+:SUR_WASH_LOC_W] = after_loc;
      assign nxt_lovr[k] = cur_lovr[k] | loc_hit;
      assign nxt_lgone[k] = vdt_commit_p11 ? gone_by_commit[1] : gone_by_commit[0];
      assign nxt_lrsbe[k] = (k == ST_LOC_DATA) ? loc_rd_single : cur_lrsbe[k];
      assign nxt_lrdbe[k] = (k == ST_LOC_DATA) ? loc_rd_double : cur_lrdbe[k];
      assign nxt_ldbe[k] = after_ldbe;

      // place of the entry after this cycle's commit
      assign nxt_focus[k*FOC_W+:FOC_W] = focus;
      assign nxt_fvalid[k] = fvalid;

      // the group and its policy join the fields at their stages
      assign next_op[OP_KNOWN-1:0] = op[OP_KNOWN-1:0];
      assign next_op[OP_KNOWN] = known;
      assign next_op[OP_GROUP-1:OP_KNOWN+1] = op[OP_GROUP-1:OP_KNOWN+1];
      assign next_op[OP_GROUP+:SUR_GROUP_W] = (k == ST_TAG_READ) ? map_group_p2 : op[OP_GROUP+:SUR_GROUP_W];
      assign next_op[OP_POLICY+:SUR_POLICY_W] = (k == ST_POLICY) ? map_policy_p5 : op[OP_POLICY+:SUR_POLICY_W];
      assign next_op[OP_SET0+:SET_W] = set0;
      assign next_op[OP_SET1+:SET_W] = set1;
      assign next_op[OP_PRICE+:SUR_WS_PRICE_W] = op[OP_PRICE+:SUR_WS_PRICE_W];
      assign next_op[OP_SHORT] = op[OP_SHORT];
      assign nxt_op[k*OP_W+:OP_W] = next_op;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_op     <= {ST_LAST * OP_W{1'b0}};
      st_taken  <= {ST_LAST * TAGS{1'b0}};
      st_match  <= {ST_LAST * TAGS{1'b0}};
      st_tovr   <= {ST_LAST * TAGS{1'b0}};
      st_trsbe  <= {ST_LAST * TAGS{1'b0}};
      st_trdbe  <= {ST_LAST * TAGS{1'b0}};
      st_tdbe   <= {ST_LAST * TAGS{1'b0}};
      st_rkey   <= {ST_LAST * KEY_W{1'b0}};
      st_loc    <= {ST_LAST * SUR_WASH_LOC_W{1'b0}};
      st_lovr   <= {ST_LAST{1'b0}};
      st_lgone  <= {ST_LAST{1'b0}};
      st_lrsbe  <= {ST_LAST{1'b0}};
      st_lrdbe  <= {ST_LAST{1'b0}};
      st_ldbe   <= {ST_LAST{1'b0}};
      st_focus  <= {ST_LAST * FOC_W{1'b0}};
      st_fvalid <= {ST_LAST{1'b0}};
    end else begin
      st_op     <= nxt_op;
      st_taken  <= nxt_taken;
      st_match  <= nxt_match;
      st_tovr   <= nxt_tovr;
      st_trsbe  <= nxt_trsbe;
      st_trdbe  <= nxt_trdbe;
      st_tdbe   <= nxt_tdbe;
      st_rkey   <= nxt_rkey;
      st_loc    <= nxt_loc;
      st_lovr   <= nxt_lovr;
      st_lgone  <= nxt_lgone;
      st_lrsbe  <= nxt_lrsbe;
      st_lrdbe  <= nxt_lrdbe;
      st_ldbe   <= nxt_ldbe;
      st_focus  <= nxt_focus;
      st_fvalid <= nxt_fvalid;
    end
  end

  // ---------------------------------------------------------------------
  // payload word at P5, at the place found in the same cycle
  // ---------------------------------------------------------------------

  // The place comes straight from the key compare and the tag forwarding of
  // P5, not from a register, so that the data still arrives at P8. The table
  // registers the address after its buffer lookup.
  assign p5_focus     = nxt_focus[ST_PAY_READ*FOC_W+:FOC_W];
  assign p5_read      = nxt_fvalid[ST_PAY_READ];

  assign pay_rd_en[0] = p5_read & ~p5_focus[FOC_SUB];
  assign pay_rd_en[1] = p5_read & p5_focus[FOC_SUB];

  sur_wsh_pay #(
      .WASH_SETS(WASH_SETS)
  ) u_pay (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (pay_rd_en),
      .rd_addr         (p5_focus[FOC_WAY+:PAY_AW]),
      .rd_valid        (pay_rd_valid),
      .rd_place        (pay_rd_place),
      .rd_data         (pay_rd_data),
      .rd_single       (pay_rd_single),
      .rd_double       (pay_rd_double),
      .wr_en           (pay_wr_en),
      .wr_sub          (pay_wr_focus[FOC_SUB]),
      .wr_addr         (pay_wr_focus[FOC_WAY+:PAY_AW]),
      .wr_word         (pay_wr_word),
      .scrub_en        (csr_scrub_en),
      .scrub_hold      (scrub_hold),
      .scrub_lap       (pay_lap),
      .scrub_err_valid (pay_err_valid),
      .scrub_err_double(pay_err_double),
      .scrub_err_addr  (pay_err_addr),
      .stall_req       (pay_stall),
      .init_done       (pay_init_done)
  );

  // P8 merges the read with the writes issued since, P9 and P10 the write of the cycle
  sur_wsh_view #(
      .FOC_W (FOC_W),
      .WORD_W(WORD_W)
  ) u_view (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_valid  (pay_rd_valid),
      .read_focus  (pay_rd_place),
      .read_word   (pay_rd_data),
      .read_single (pay_rd_single),
      .read_double (pay_rd_double),
      .bus_valid   (pay_wr_en),
      .bus_focus   (pay_wr_focus),
      .bus_word    (pay_wr_word),
      .focus       (nxt_focus[ST_PAY_DATA*FOC_W+:3*FOC_W]),
      .fvalid      (nxt_fvalid[ST_PAY_DATA+:3]),
      .view9       (pw9),
      .view10      (pw10),
      .view11      (pw11),
      .view_dbe9   (pw_dbe9),
      .read_sbe10  (pw_read_sbe),
      .read_dbe10  (pw_read_dbe),
      .read_place10(pw_read_place),
      .read_sbe11  (pw_read_sbe11),
      .read_dbe11  (pw_read_dbe11),
      .view_dbe10  (pw_view_dbe10)
  );

  // ---------------------------------------------------------------------
  // P9 to P11: decision and commit
  // ---------------------------------------------------------------------

  wire [OP_W-1:0] op9 = cur_op[ST_CHECK*OP_W+:OP_W];
  wire [OP_W-1:0] op10 = cur_op[ST_DECIDE*OP_W+:OP_W];
  wire [OP_W-1:0] op11 = cur_op[ST_LAST*OP_W+:OP_W];

  assign retire11          = op11[OP_RETIRE] & op11[OP_HANDLE_OK];
  assign commit_key        = op11[OP_SYMBOL+:KEY_W];
  assign commit_handle     = op11[OP_HANDLE+:SUR_HANDLE_W];
  assign tag_new_by_commit = {op11[OP_ORDER] & op11[OP_KNOWN], 1'b0};
  assign loc_we_by_commit  = {tag_new_by_commit[1] | retire11, retire11};
  wire applies9 = op9[OP_ORDER] & op9[OP_KNOWN];
  wire applies10 = op10[OP_ORDER] & op10[OP_KNOWN];
  // A retire always commits, so it frees nothing when its payload word is double.
  // A double in the P10 view decides unless the write of this cycle replaces
  // the word. An event whose handle the WASH_LOC write of this cycle hits
  // has none: an insert also writes the payload word at the place it gives,
  // and a retire takes the place away. The compare therefore runs on the
  // place before that forwarding, which keeps the late token of the order at
  // P11 off the place compare.
  wire stay_write10 = pay_wr_en & (pay_wr_focus == stay_focus10);
  assign pw_dbe10 = ~(op10[OP_EVENT] & loc_hit10) & stay_fvalid10 & ~stay_write10 & pw_view_dbe10;

  wire close10 = wot_close_p10 | (op10[OP_RETIRE] & ~pw_dbe10);
  wire unmark10 = wot_unmark_p10 & ~op10[OP_RETIRE];
  wire used10 = op10[OP_EVENT] & (wot_close_p10 | wot_unmark_p10 | op10[OP_RETIRE]);

  // The words as they stand after the write of this cycle decide.
  wire event_dbe10 = used10 & ~op10[OP_RETIRE] & ((op10[OP_HANDLE_OK] & nxt_ldbe[ST_DECIDE]) | pw_dbe10);
  wire order_dbe10;

  // the ways of the set that a WASH clear reads, and whether it empties them all
  wire [TAGS-1:0] set_ways10 = {{WAYS{op10[OP_CTL_SUB]}}, {WAYS{~op10[OP_CTL_SUB]}}};
  wire clear10 = op10[OP_CLEAR] & ~op10[OP_BAD];
  wire clear_all10 = |(nxt_tdbe[ST_DECIDE*TAGS+:TAGS] & set_ways10);

  sur_wsh_decide #(
      .WASH_SETS(WASH_SETS)
  ) u_decide (
      .clk                 (clk),
      .rst_n               (rst_n),
      .check_order         (applies9),
      .check_sell          (op9[OP_SELL]),
      .check_market        (op9[OP_MARKET]),
      .check_price         (op9[OP_PRICE+:SUR_WS_PRICE_W]),
      .check_policy        (op9[OP_POLICY+:SUR_POLICY_W]),
      .check_tag_dbe       (nxt_tdbe[ST_CHECK*TAGS+:TAGS]),
      .check_pay_dbe       (pw_dbe9),
      .check_found         (cur_fvalid[ST_CHECK]),
      .check_focus         (cur_focus[ST_CHECK*FOC_W+:FOC_W]),
      .check_key           (op9[OP_SYMBOL+:KEY_W]),
      .check_set0          (op9[OP_SET0+:SET_W]),
      .check_set1          (op9[OP_SET1+:SET_W]),
      .check_taken         (nxt_taken[ST_CHECK*TAGS+:TAGS]),
      .check_word          (pw9),
      .decide_order        (applies10),
      .decide_event        (op10[OP_EVENT]),
      .decide_sell         (op10[OP_SELL]),
      .decide_handle       (op10[OP_HANDLE+:SUR_HANDLE_W]),
      .decide_found        (cur_fvalid[ST_DECIDE]),
      .decide_focus        (cur_focus[ST_DECIDE*FOC_W+:FOC_W]),
      .decide_key          (op10[OP_SYMBOL+:KEY_W]),
      .decide_set0         (op10[OP_SET0+:SET_W]),
      .decide_set1         (op10[OP_SET1+:SET_W]),
      .decide_taken        (nxt_taken[ST_DECIDE*TAGS+:TAGS]),
      .decide_word         (pw10),
      .decide_clear        (clear10),
      .decide_clear_all    (clear_all10),
      .commit_order        (op11[OP_ORDER] & op11[OP_KNOWN]),
      .commit_sell         (op11[OP_SELL]),
      .commit_market       (op11[OP_MARKET]),
      .commit_short        (op11[OP_SHORT]),
      .commit_session      (op11[OP_SESSION+:SUR_SESSION_W]),
      .commit_price        (op11[OP_PRICE+:SUR_WS_PRICE_W]),
      .commit_key          (op11[OP_SYMBOL+:KEY_W]),
      .commit_word         (pw11),
      .commit_retire       (retire11),
      .commit_handle       (op11[OP_HANDLE+:SUR_HANDLE_W]),
      .wot_token_p11       (wot_token_p11),
      .wot_close_p10       (close10),
      .wot_unmark_p10      (unmark10),
      .vdt_commit_p11      (vdt_commit_p11),
      .vdt_mark_p11        (vdt_mark_p11),
      .wsh_fail_p10        (wsh_fail_p10),
      .wsh_reason_p10      (wsh_reason_p10),
      .wsh_cancel_p10      (wsh_cancel_p10),
      .order_dbe_p10       (order_dbe10),
      .wsh_cancel_mask_p11 (wsh_cancel_mask_p11),
      .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
      .bus_tag_we          (bus_tag_we),
      .bus_tag_we_by_commit(tag_we_by_commit),
      .bus_tag_ways        (bus_tag_ways),
      .bus_tag_word        (bus_tag_word),
      .bus_pay_we          (bus_pay_we),
      .bus_pay_we_by_commit(pay_we_by_commit),
      .bus_pay_word        (bus_pay_word),
      .bus_focus           (bus_focus),
      .bus_loc_we          (bus_loc_we),
      .bus_loc_handle      (bus_loc_handle),
      .bus_loc_word        (bus_loc_word)
  );

  assign wsh_dbe_p10 = order_dbe10 | event_dbe10;

  // A clear that empties its whole set writes the named way at P11, and the
  // other ways follow one a cycle when no operation writes a payload word.
  // We hold the launch from the clear's P0 until the sweep ends, so no event,
  // WASH read or retire meets an old word. Orders already past ingress still
  // launch, but they see the set through its zero tags, and a way that one of
  // them writes leaves the sweep.
  assign sweep_first = sweep_ways & (~sweep_ways + {{(WAYS - 1) {1'b0}}, 1'b1});
  assign sweep_we = vdt_commit_p11 ? sweep_by_commit[1] : sweep_by_commit[0];
  assign sweep_hit = {WAYS{bus_pay_we & (bus_focus[FOC_SUB] == sweep_sub) & (bus_focus[FOC_SET+:SET_W] == sweep_set)}}
                   & ({{(WAYS - 1) {1'b0}}, 1'b1} << bus_focus[FOC_WAY+:WAY_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ways <= {WAYS{1'b0}};
      sweep_sub  <= 1'b0;
      sweep_set  <= {SET_W{1'b0}};
    end else if (clear10 & clear_all10) begin
      sweep_ways <= ~({{(WAYS - 1) {1'b0}}, 1'b1} << op10[OP_CTL_WAY+:WAY_W]);
      sweep_sub  <= op10[OP_CTL_SUB];
      sweep_set  <= op10[OP_SET0+:SET_W];
    end else begin
      sweep_ways <= sweep_ways & ~sweep_hit & ~({WAYS{sweep_we}} & sweep_first);
    end
  end

  // The write port is worked out for either value of vdt_commit_p11, which
  // picks just before the table, since the table looks the write address up
  // in its write buffer in the same cycle.
  generate
    for (c = 0; c < 2; c = c + 1) begin : gen_pay_write
      wire sweep_turn = (|sweep_ways) & ~pay_we_by_commit[c];
      assign sweep_by_commit[c] = sweep_turn;
      assign pay_focus_by_commit[c*FOC_W+:FOC_W] = sweep_turn ? {sweep_sub, sweep_set, way_of(sweep_first)} : bus_focus;
    end
  endgenerate

  assign pay_wr_en    = bus_pay_we | (|sweep_ways);
  assign pay_wr_focus = vdt_commit_p11 ? pay_focus_by_commit[FOC_W+:FOC_W] : pay_focus_by_commit[0+:FOC_W];
  assign pay_wr_word  = bus_pay_word & {WORD_W{~sweep_we}};

  generate
    for (k = 0; k <= ST_DECIDE; k = k + 1) begin : gen_clear_at
      assign clear_at[k] = cur_op[k*OP_W+OP_CLEAR];
    end
  endgenerate

  assign clear_hold = (|clear_at) | (|sweep_ways);

  // WASH read and clear answer, from the tags of every way of the set
  wire [3:0] sel11 = {op11[OP_CTL_SUB], op11[OP_CTL_WAY+:WAY_W]};
  wire [4:0] slot_sel11 = {op11[OP_CTL_SIDE], op11[OP_CTL_SLOT+:SUR_WASH_SLOT_W]};
  wire ctl11 = op11[OP_READ] & ~op11[OP_BAD];
  wire read11 = ctl11 & ~op11[OP_CLEAR];
  wire [TAGS-1:0] ways11 = {{WAYS{op11[OP_CTL_SUB]}}, {WAYS{~op11[OP_CTL_SUB]}}};

  // Status of a WASH command or a retire, from its findings as read. The tag
  // word of the set, the payload word and the WASH_LOC word each give one
  // finding, so a single in one word shows beside a double in another, and a
  // word that a write ahead replaced still shows what the read found.
  wire tag_dbe11 = |(cur_trdbe[ST_LAST*TAGS+:TAGS] & ways11);
  wire tag_sbe11 = (|(cur_trsbe[ST_LAST*TAGS+:TAGS] & ways11)) & ~tag_dbe11;
  wire cmd11 = ctl11 | retire11;
  wire status_dbe11 = (ctl11 & tag_dbe11) | (cmd11 & pw_read_dbe11) | (retire11 & cur_lrdbe[ST_LAST]);
  wire status_sbe11 = (ctl11 & tag_sbe11) | (cmd11 & pw_read_sbe11) | (retire11 & cur_lrsbe[ST_LAST]);

  assign wsh_ctl_done = op11[OP_READ];
  assign wsh_ctl_rdata = {SUR_CTL_DATA_W{read11}} & {
    {(SUR_CTL_DATA_W - SUR_WR_SLOT - SUR_WS_W) {1'b0}},
    pw11[slot_sel11*SUR_WS_W+:SUR_WS_W],
    {(SUR_WR_SLOT - SUR_WR_VALID - 1) {1'b0}},
    cur_taken[ST_LAST*TAGS+sel11],
    cur_rkey[ST_LAST*KEY_W+:KEY_W]
  };

  // A retire is answered by sur_wot, and sur_csr adds these findings to its status.
  assign wsh_ctl_status = {op11[OP_READ] & op11[OP_BAD], 1'b0, status_sbe11, status_dbe11};

  // ECC reports at P10, of the words the operation uses, and the scrub
  wire read10 = op10[OP_READ] & ~op10[OP_BAD];

  sur_wsh_ecc #(
      .WASH_SETS(WASH_SETS),
      .ORDERS   (ORDERS)
  ) u_ecc (
      .clk           (clk),
      .rst_n         (rst_n),
      .order10       (applies10),
      .read10        (read10),
      .used10        (used10),
      .handle_ok10   (op10[OP_HANDLE_OK]),
      .ctl_sub10     (op10[OP_CTL_SUB]),
      .set0_10       (op10[OP_SET0+:SET_W]),
      .set1_10       (op10[OP_SET1+:SET_W]),
      .handle10      (op10[OP_HANDLE+:SUR_HANDLE_W]),
      .tag_single10  (cur_trsbe[ST_DECIDE*TAGS+:TAGS]),
      .tag_double10  (cur_trdbe[ST_DECIDE*TAGS+:TAGS]),
      .pay_used10    (applies10 | read10 | used10),
      .pay_single10  (pw_read_sbe),
      .pay_double10  (pw_read_dbe),
      .pay_sub10     (pw_read_place[FOC_SUB]),
      .pay_set10     (pw_read_place[FOC_SET+:SET_W]),
      .loc_single10  (cur_lrsbe[ST_DECIDE]),
      .loc_double10  (cur_lrdbe[ST_DECIDE]),
      .tag_lap       (tag_lap),
      .tag_err_valid (tag_err_valid),
      .tag_err_double(tag_err_double),
      .tag_err_set   (tag_err_set),
      .pay_lap       (pay_lap),
      .pay_err_valid (pay_err_valid),
      .pay_err_double(pay_err_double),
      .pay_err_addr  (pay_err_addr),
      .loc_lap       (loc_lap),
      .loc_err_valid (loc_err_valid),
      .loc_err_double(loc_err_double),
      .loc_err_addr  (loc_err_addr),
      .scrub_hold    (scrub_hold),
      .stall         (ecc_stall),
      .wsh_scrub_lap (wsh_scrub_lap),
      .wsh_ecc_valid (wsh_ecc_valid),
      .wsh_ecc_double(wsh_ecc_double),
      .wsh_ecc_table (wsh_ecc_table),
      .wsh_ecc_addr  (wsh_ecc_addr)
  );

  assign wsh_stall     = tag_stall | loc_stall | pay_stall | ecc_stall | clear_hold;
  assign wsh_init_done = tag_init_done & loc_init_done & pay_init_done;

endmodule
