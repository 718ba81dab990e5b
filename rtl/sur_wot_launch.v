// Launch decode of the working-order table: keys, index sets and index reads
module sur_wot_launch #(
    parameter ORDERS     = 32768,
    parameter INDEX_SETS = 8192
) (
  op_valid_p0,
  op_kind_p0,
  op_session_p0,
  op_desc_p0,
  op_sets_p0,
  ctl_table_p0,
  ctl_addr_p0,
  ctl_data_p0,
  p1_valid,
  p1_kind,
  p1_set0,
  p1_set1,
  p0_op,
  p0_event,
  p0_rec_addr,
  p0_token_ok,
  p0_found,
  p0_handle,
  clear_sub,
  retire_key,
  retire_set0,
  retire_set1,
  idx_rd_en,
  idx_rd_set0,
  idx_rd_set1
);

  `include "sur_defs.vh"
  `include "sur_wot_fields.vh"

  localparam HANDLE_AW = $clog2(ORDERS);

  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  // only the fields an order or event keys on are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  // the index sets of an order's keys, hashed at ingress at full width
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_SETS_W-1:0] op_sets_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  // a retire takes its session and client order ID
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input p1_valid;
  input [SUR_OP_W-1:0] p1_kind;
  input [SET_W-1:0] p1_set0;
  input [SET_W-1:0] p1_set1;
  output [OP_W-1:0] p0_op;
  output p0_event;
  output [HANDLE_AW-1:0] p0_rec_addr;
  output p0_token_ok;
  output p0_found;
  output [SUR_HANDLE_W-1:0] p0_handle;
  output clear_sub;
  output [KEY_W-1:0] retire_key;
  output [SET_W-1:0] retire_set0;
  output [SET_W-1:0] retire_set1;
  output [1:0] idx_rd_en;
  output [SET_W-1:0] idx_rd_set0;
  output [SET_W-1:0] idx_rd_set1;

  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [SUR_HANDLE_W:0] ORDERS_LIMIT = ORDERS_WORD[SUR_HANDLE_W:0];

  wire                    p0_new;
  wire                    p0_cancel;
  wire                    p0_replace;
  wire                    p0_order;
  wire                    p0_read;
  wire                    p0_retire;
  wire                    p0_clear;
  wire                    p0_keyed;
  wire                    p0_fixed_ok;
  wire                    idx_rd_b;
  wire [       SET_W-1:0] clear_set;
  wire [       KEY_W-1:0] p0_client_key;
  wire [       KEY_W-1:0] p0_orig_key;
  wire [       KEY_W-1:0] p0_key_a;
  wire                    pick_retire;
  wire [       SET_W-1:0] p0_low_set0;
  wire [       SET_W-1:0] p0_low_set1;
  wire [       SET_W-1:0] p0_rest_set0;
  wire [       SET_W-1:0] p0_rest_set1;
  wire [       SET_W-1:0] p0_b_set0;
  wire [       SET_W-1:0] p0_b_set1;
  wire [       SET_W-1:0] p0_orig_set0;
  wire [       SET_W-1:0] p0_orig_set1;
  wire [ SUR_TOKEN_W-1:0] p0_token;
  wire [SUR_HANDLE_W-1:0] p0_fixed_handle;

  // kinds
  assign p0_new          = (op_kind_p0 == SUR_OP_NEW);
  assign p0_cancel       = (op_kind_p0 == SUR_OP_CANCEL);
  assign p0_replace      = (op_kind_p0 == SUR_OP_REPLACE);
  assign p0_order        = p0_new | p0_cancel | p0_replace;
  assign p0_event        = reads_record(op_kind_p0);
  assign p0_read         = (op_kind_p0 == SUR_OP_CTL_ORDER_READ);
  assign p0_retire       = (op_kind_p0 == SUR_OP_CTL_ORDER_RETIRE);
  assign p0_clear        = (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX);
  assign p0_keyed        = p0_order | p0_retire;

  // table command fields, still from launch to done
  assign retire_key      = {ctl_data_p0[SUR_ORD_SESSION+:SUR_SESSION_W], ctl_data_p0[SUR_ORD_CLORDID+:SUR_CLORDID_W]};
  assign clear_set       = ctl_addr_p0[SET_W-1:0];
  assign clear_sub       = ctl_addr_p0[SUR_CTL_ADDR_W-1];

  assign p0_client_key   = {op_session_p0, op_desc_p0[SUR_D_CLORDID+:SUR_CLORDID_W]};
  assign p0_orig_key     = {op_session_p0, op_desc_p0[SUR_D_ORIG_ID+:SUR_CLORDID_W]};
  assign p0_key_a        = p0_new ? p0_client_key : p0_retire ? retire_key : p0_orig_key;

  // events name their order by token, control reads by handle
  assign p0_token        = op_desc_p0[SUR_E_TOKEN+:SUR_TOKEN_W];
  assign p0_fixed_handle = p0_read ? ctl_addr_p0[SUR_HANDLE_W-1:0] : p0_token[SUR_HANDLE_W-1:0];
  assign p0_token_ok     = ({1'b0, p0_token[SUR_HANDLE_W-1:0]} < ORDERS_LIMIT);
  assign p0_fixed_ok     = p0_read ? ({1'b0, ctl_addr_p0} < {1'b0, ORDERS_LIMIT}) : p0_token_ok;
  assign p0_found        = (p0_event | p0_read) & p0_fixed_ok;
  assign p0_handle       = p0_keyed ? {SUR_HANDLE_W{1'b0}} : p0_fixed_handle;

  // Only events read their record at P0, so the record address is the token.
  assign p0_rec_addr     = p0_token[HANDLE_AW-1:0];

  // An order brings the sets of both its keys, and a retire hashes its own.
  assign p0_b_set0       = op_sets_p0[SUR_SETS_CLIENT+:SET_W];
  assign p0_b_set1       = op_sets_p0[SUR_SETS_CLIENT+SUR_INDEX_SET_W+:SET_W];
  assign p0_orig_set0    = op_sets_p0[SUR_SETS_ORIG+:SET_W];
  assign p0_orig_set1    = op_sets_p0[SUR_SETS_ORIG+SUR_INDEX_SET_W+:SET_W];

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_retire (
      .key (retire_key),
      .set0(retire_set0),
      .set1(retire_set1)
  );

  // the insert buckets are those of the client order ID, key A of a new order
  // and key B of a replace, and an INDEX clear watches its own bucket
  assign p0_op[OP_KEY_A+:KEY_W] = p0_key_a;
  assign p0_op[OP_KEY_B+:KEY_W] = p0_client_key;
  assign p0_op[OP_SET0+:SET_W] = p0_clear ? clear_set : p0_b_set0;
  assign p0_op[OP_SET1+:SET_W] = p0_clear ? clear_set : p0_b_set1;
  assign p0_op[OP_ACCOUNT+:SUR_ACCT_FIELD_W] = op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign p0_op[OP_SYMBOL+:SUR_SYM_FIELD_W] = op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W];
  assign p0_op[OP_SELL] = (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SELL) | (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SHORT);
  assign p0_op[OP_SHORT] = (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SHORT);
  assign p0_op[OP_MARKET] = (op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET);
  assign p0_op[OP_QTY+:SUR_QTY_W] = op_desc_p0[SUR_D_QTY+:SUR_QTY_W];
  assign p0_op[OP_GEN+:SUR_GEN_W] = p0_token[SUR_HANDLE_W+:SUR_GEN_W];
  assign p0_op[OP_EV_SESSION+:8] = op_desc_p0[SUR_E_SESSION+:8];
  assign p0_op[OP_EV_WORD2+:32] = op_desc_p0[SUR_E_TOKEN2+:32];
  assign p0_op[OP_EV_LEAVES+:SUR_QTY_W] = op_desc_p0[SUR_E_LEAVES+:SUR_QTY_W];
  assign p0_op[OP_EV_QTY+:SUR_QTY_W] = op_desc_p0[SUR_E_FILL_QTY+:SUR_QTY_W];
  assign p0_op[OP_EV_EXEC+:SUR_EXECID_W] = op_desc_p0[SUR_E_EXEC_ID+:SUR_EXECID_W];
  assign p0_op[OP_EV_GATE] = op_desc_p0[SUR_E_SYMBOL];

  // Orders are at least two cycles apart, so the two reads never meet, and
  // the launch rule keeps a retire or INDEX clear from the cycle after a
  // replace. A clear reads only the sub-table it names.
  assign idx_rd_b = p1_valid & (p1_kind == SUR_OP_REPLACE);
  assign idx_rd_en[0] = (op_valid_p0 & (p0_keyed | (p0_clear & ~clear_sub))) | idx_rd_b;
  assign idx_rd_en[1] = (op_valid_p0 & (p0_keyed | (p0_clear & clear_sub))) | idx_rd_b;

  // The set matters only when the index is read, and the five kinds that
  // read it at P0 part by three bits of their codes: bit 4 sets RETIRE and
  // CLEAR apart from NEW, CANCEL and REPLACE, bit 0 sets CLEAR apart from
  // RETIRE, and bit 1 sets CANCEL and REPLACE apart from NEW. We select by
  // those bits alone, with no full decode, and the retire hash, the latest
  // of the sets, passes only the last gate.
  assign pick_retire = ~idx_rd_b & op_kind_p0[4] & ~op_kind_p0[0];
  assign p0_low_set0 = op_kind_p0[1] ? p0_orig_set0 : p0_b_set0;
  assign p0_low_set1 = op_kind_p0[1] ? p0_orig_set1 : p0_b_set1;
  assign p0_rest_set0 = idx_rd_b ? p1_set0 : op_kind_p0[4] ? clear_set : p0_low_set0;
  assign p0_rest_set1 = idx_rd_b ? p1_set1 : op_kind_p0[4] ? clear_set : p0_low_set1;
  assign idx_rd_set0 = pick_retire ? retire_set0 : p0_rest_set0;
  assign idx_rd_set1 = pick_retire ? retire_set1 : p0_rest_set1;

endmodule
