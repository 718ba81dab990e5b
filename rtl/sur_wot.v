// Working-order table
//
// Orders find their target through a two-choice hashed index on session and
// client order ID, and each order lives in a record addressed by its handle.
// An operation reads the index at P0 (and P1 for a replace) and its record at
// P4, then applies every write committed at P11 on top of what it read until
// its own commit, so its checks at P10 see exactly the state left by all
// earlier operations. Cancels and replaces mark their target in a narrow
// pending table, which keeps every operation at one write per table.
// Execution reports name their record by token and read it at P0, so their
// keys are known at P4, and they are checked at P9 and applied at P11.
// An ORDER retire looks up its key like a cancel and an INDEX clear reads its
// bucket at P0, and both write at P11 through the same commit bus.
module sur_wot #(
    parameter ORDERS     = 32768,
    parameter INDEX_SETS = 8192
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
  ari_notional_p9,
  ari_price_p9,
  vdt_commit_p11,
  wot_token_p11,
  wot_orig_token_p11,
  wot_ev_valid_p4,
  wot_ev_account_p4,
  wot_ev_symbol_p4,
  wot_ev_sell_p4,
  wot_ev_amount_p9,
  wot_ev_close_p9,
  wot_ev_leaves_p9,
  wot_ev_reserved_p9,
  wot_fail_p10,
  wot_reason_p10,
  wot_detail_p10,
  wot_used_p10,
  wot_dbe_p10,
  wot_close_p10,
  wot_unmark_p10,
  wot_stall,
  wot_scrub_lap,
  wot_init_done,
  wot_ctl_done,
  wot_ctl_rdata,
  wot_ctl_status,
  wot_ecc_valid,
  wot_ecc_double,
  wot_ecc_table,
  wot_ecc_addr
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  // only the fields an order or event keys on are used
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  // a retire takes its generation, session and client order ID
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_scrub_en;
  input [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  input [SUR_PRICE_W-1:0] ari_price_p9;
  input vdt_commit_p11;
  output [SUR_TOKEN_W-1:0] wot_token_p11;
  output [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  output wot_ev_valid_p4;
  output [SUR_ACCT_FIELD_W-1:0] wot_ev_account_p4;
  output [SUR_SYM_FIELD_W-1:0] wot_ev_symbol_p4;
  output wot_ev_sell_p4;
  output [SUR_NOTIONAL_W-1:0] wot_ev_amount_p9;
  output [1:0] wot_ev_close_p9;
  output [2*SUR_QTY_W-1:0] wot_ev_leaves_p9;
  output [2*SUR_NOTIONAL_W-1:0] wot_ev_reserved_p9;
  output wot_fail_p10;
  output [SUR_REASON_W-1:0] wot_reason_p10;
  output [31:0] wot_detail_p10;
  output wot_used_p10;
  output wot_dbe_p10;
  output wot_close_p10;
  output wot_unmark_p10;
  output wot_stall;
  output wot_scrub_lap;
  output wot_init_done;
  output wot_ctl_done;
  output [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  output [3:0] wot_ctl_status;
  output wot_ecc_valid;
  output wot_ecc_double;
  output [SUR_TID_W-1:0] wot_ecc_table;
  output [15:0] wot_ecc_addr;

  // Stages that carry table data follow from the table latency, so the
  // record read lands on P4 with the three-cycle tables.
  localparam TBL_LAT = SUR_TBL_RD_LAT;
  localparam ST_A_DATA = SUR_P_RD_INDEX_A + TBL_LAT;
  localparam ST_B_DATA = SUR_P_RD_INDEX_B + TBL_LAT;
  localparam ST_REC_READ = SUR_P_RD_RECORD;
  localparam ST_REC_DATA = ST_REC_READ + TBL_LAT;
  localparam ST_EV_READ = SUR_P_RD_EV_RECORD;
  localparam ST_EV_DATA = ST_EV_READ + TBL_LAT;
  localparam ST_EV_KEYS = SUR_P_EV_KEYS;
  localparam ST_EV_PRICE = SUR_P_EV_PRICE;
  localparam ST_CHECK = SUR_P_DECIDE - 1;
  localparam ST_DECIDE = SUR_P_DECIDE;
  localparam ST_LAST = SUR_P_COMMIT;

  localparam SET_W = $clog2(INDEX_SETS);
  localparam HANDLE_AW = $clog2(ORDERS);
  localparam FREE_W = $clog2(ORDERS + 1);
  localparam WAYS = SUR_INDEX_WAYS;
  localparam KEY_W = SUR_SESSION_W + SUR_CLORDID_W;
  // findings: eight index ways, record, pending word, EXECID and free list
  localparam ECC_SOURCES = 2 * WAYS + 4;
  localparam ECC_SCRUBS = ECC_SOURCES;
  localparam ECC_STALL_LEVEL = 4;
  localparam ECC_SCRUB_LEVEL = 2;
  localparam ECC_NEED = ECC_STALL_LEVEL + ECC_SOURCES * (SUR_TBL_LATE + 1) + ECC_SCRUB_LEVEL + 2 * ECC_SCRUBS;
  localparam ECC_DEPTH = 1 << $clog2(ECC_NEED);

  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [SUR_HANDLE_W:0] ORDERS_LIMIT = ORDERS_WORD[SUR_HANDLE_W:0];

  // index word
  localparam IDX_VALID = 0;
  localparam IDX_KEY = 1;
  localparam IDX_HANDLE = IDX_KEY + KEY_W;
  localparam IDX_W = IDX_HANDLE + SUR_HANDLE_W;

  // pending word: valid, replace, then the link handle
  localparam PEND_W = 2 + SUR_HANDLE_W;

  // operation fields carried unchanged down the pipeline
  localparam OP_KEY_A = 0;
  localparam OP_KEY_B = OP_KEY_A + KEY_W;
  localparam OP_SET0 = OP_KEY_B + KEY_W;
  localparam OP_SET1 = OP_SET0 + SET_W;
  localparam OP_ACCOUNT = OP_SET1 + SET_W;
  localparam OP_SYMBOL = OP_ACCOUNT + SUR_ACCT_FIELD_W;
  localparam OP_SELL = OP_SYMBOL + SUR_SYM_FIELD_W;
  localparam OP_MARKET = OP_SELL + 1;
  localparam OP_QTY = OP_MARKET + 1;
  localparam OP_GEN = OP_QTY + SUR_QTY_W;
  localparam OP_EV_SESSION = OP_GEN + SUR_GEN_W;
  localparam OP_EV_WORD2 = OP_EV_SESSION + 8;
  localparam OP_EV_LEAVES = OP_EV_WORD2 + 32;
  localparam OP_EV_QTY = OP_EV_LEAVES + SUR_QTY_W;
  localparam OP_EV_EXEC = OP_EV_QTY + SUR_QTY_W;
  localparam OP_EV_GATE = OP_EV_EXEC + SUR_EXECID_W;
  localparam OP_W = OP_EV_GATE + 1;

  localparam STAGES = ST_LAST + 1;

  // execution reports, and the second operation of a replace reject
  function is_report;
    input [SUR_OP_W-1:0] kind;
    is_report = (kind >= SUR_OP_EV_ACK) && (kind <= SUR_OP_EV_UNSOL_CANCEL);
  endfunction

  `include "sur_report_close.vh"

  function reads_record;
    input [SUR_OP_W-1:0] kind;
    reads_record = is_report(kind) || (kind == SUR_OP_EV_REPL_RESTORE);
  endfunction

  // launch decode
  wire                            p0_new;
  wire                            p0_cancel;
  wire                            p0_replace;
  wire                            p0_order;
  wire                            p0_event;
  wire                            p0_read;
  wire                            p0_retire;
  wire                            p0_clear;
  wire                            p0_keyed;
  wire [               KEY_W-1:0] retire_key;
  wire [               SET_W-1:0] retire_set0;
  wire [               SET_W-1:0] retire_set1;
  wire [               SET_W-1:0] clear_set;
  wire                            clear_sub;
  wire [               KEY_W-1:0] p0_client_key;
  wire [               KEY_W-1:0] p0_orig_key;
  wire [               KEY_W-1:0] p0_key_a;
  wire [               SET_W-1:0] p0_a_set0;
  wire [               SET_W-1:0] p0_a_set1;
  wire [               SET_W-1:0] p0_b_set0;
  wire [               SET_W-1:0] p0_b_set1;
  wire [               SET_W-1:0] p0_orig_set0;
  wire [               SET_W-1:0] p0_orig_set1;
  wire [         SUR_TOKEN_W-1:0] p0_token;
  wire [        SUR_HANDLE_W-1:0] p0_fixed_handle;
  wire                            p0_fixed_ok;
  wire [                OP_W-1:0] p0_op;

  // stage registers, stage k at slice k-1
  reg  [             ST_LAST-1:0] st_valid;
  reg  [    ST_LAST*SUR_OP_W-1:0] st_kind;
  reg  [        ST_LAST*OP_W-1:0] st_op;
  reg  [             ST_LAST-1:0] st_a_found;
  reg  [ST_LAST*SUR_HANDLE_W-1:0] st_a_handle;
  reg  [           ST_LAST*3-1:0] st_a_place;
  reg  [      ST_LAST*2*WAYS-1:0] st_clear_ways;
  reg  [             ST_LAST-1:0] st_a_override;
  reg  [             ST_LAST-1:0] st_b_found;
  reg  [             ST_LAST-1:0] st_b_override;
  reg  [      ST_LAST*2*WAYS-1:0] st_taken;
  reg  [      ST_LAST*2*WAYS-1:0] st_taken_override;
  reg  [   ST_LAST*SUR_ORD_W-1:0] st_rec;
  reg  [             ST_LAST-1:0] st_rec_override;
  reg  [      ST_LAST*PEND_W-1:0] st_pend;
  reg  [             ST_LAST-1:0] st_pend_override;
  reg  [             ST_LAST-1:0] st_rec_read;
  reg  [             ST_LAST-1:0] st_dbe;
  reg  [             ST_LAST-1:0] st_sbe;
  reg  [             ST_LAST-1:0] st_ev_taken;

  // every stage, stage 0 from the launch bus
  wire [              STAGES-1:0] cur_valid;
  wire [     STAGES*SUR_OP_W-1:0] cur_kind;
  wire [         STAGES*OP_W-1:0] cur_op;
  wire [              STAGES-1:0] cur_a_found;
  wire [ STAGES*SUR_HANDLE_W-1:0] cur_a_handle;
  // the commit stage uses only part of the view, synthesis drops the rest
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            STAGES*3-1:0] cur_a_place;
  wire [       STAGES*2*WAYS-1:0] cur_clear_ways;
  wire [              STAGES-1:0] cur_a_override;
  wire [              STAGES-1:0] cur_b_found;
  wire [              STAGES-1:0] cur_b_override;
  wire [       STAGES*2*WAYS-1:0] cur_taken;
  wire [       STAGES*2*WAYS-1:0] cur_taken_override;
  wire [    STAGES*SUR_ORD_W-1:0] cur_rec;
  wire [              STAGES-1:0] cur_rec_override;
  wire [       STAGES*PEND_W-1:0] cur_pend;
  wire [              STAGES-1:0] cur_pend_override;
  wire [              STAGES-1:0] cur_rec_read;
  wire [              STAGES-1:0] cur_dbe;
  wire [              STAGES-1:0] cur_sbe;
  wire [              STAGES-1:0] cur_ev_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  // next values, written into stage k+1
  wire [             ST_LAST-1:0] nxt_a_found;
  wire [ST_LAST*SUR_HANDLE_W-1:0] nxt_a_handle;
  wire [           ST_LAST*3-1:0] nxt_a_place;
  wire [      ST_LAST*2*WAYS-1:0] nxt_clear_ways;
  wire [             ST_LAST-1:0] nxt_a_override;
  wire [             ST_LAST-1:0] nxt_b_found;
  wire [             ST_LAST-1:0] nxt_b_override;
  wire [      ST_LAST*2*WAYS-1:0] nxt_taken;
  wire [      ST_LAST*2*WAYS-1:0] nxt_taken_override;
  wire [   ST_LAST*SUR_ORD_W-1:0] nxt_rec;
  wire [             ST_LAST-1:0] nxt_rec_override;
  wire [      ST_LAST*PEND_W-1:0] nxt_pend;
  wire [             ST_LAST-1:0] nxt_pend_override;
  wire [             ST_LAST-1:0] nxt_rec_read;
  wire [             ST_LAST-1:0] nxt_dbe;
  wire [             ST_LAST-1:0] nxt_sbe;
  wire [             ST_LAST-1:0] nxt_ev_taken;

  // index reads
  wire [                     1:0] idx_rd_en;
  wire                            idx_rd_b;
  wire [              2*WAYS-1:0] idx_rd_single;
  wire [              2*WAYS-1:0] idx_scrub_lap;
  wire [              2*WAYS-1:0] idx_err_scrub;
  reg  [                     2:0] idx_place_a;
  wire [               SET_W-1:0] idx_rd_set0;
  wire [               SET_W-1:0] idx_rd_set1;
  wire [        2*WAYS*IDX_W-1:0] idx_rd_word;
  wire [              2*WAYS-1:0] idx_rd_double;
  wire [              2*WAYS-1:0] idx_way_valid;
  wire [              2*WAYS-1:0] idx_hit_a;
  wire [              2*WAYS-1:0] idx_hit_b;
  reg  [        SUR_HANDLE_W-1:0] idx_handle_a;
  wire                            idx_found_a;
  wire                            idx_found_b;
  wire [              2*WAYS-1:0] idx_err_valid;
  wire [              2*WAYS-1:0] idx_err_double;
  wire [           2*WAYS*16-1:0] idx_err_addr;
  wire                            idx_stall;
  wire                            idx_init_done;

  // record and pending reads
  wire                            rec_rd_en;
  wire [           HANDLE_AW-1:0] rec_rd_addr;
  wire [           SUR_ORD_W-1:0] rec_rd_data;
  wire                            rec_rd_single;
  wire                            rec_rd_double;
  wire [              PEND_W-1:0] pend_rd_data;
  wire                            pend_rd_single;
  wire                            pend_rd_double;
  wire                            rec_err_valid;
  wire [           HANDLE_AW-1:0] rec_err_addr;
  wire                            rec_err_double;
  wire                            pend_err_valid;
  wire [           HANDLE_AW-1:0] pend_err_addr;
  wire                            pend_err_double;
  wire                            rec_err_scrub;
  wire                            pend_err_scrub;
  wire                            rec_scrub_lap;
  wire                            pend_scrub_lap;
  wire                            rec_stall;
  wire                            ecc_scrub_hold;
  wire                            rec_init_done;
  wire                            pend_stall;
  wire                            pend_init_done;

  // commit bus at P11
  wire                            bus_idx_we;
  wire                            bus_idx_insert;
  wire                            bus_idx_sub;
  wire [                     1:0] bus_idx_way;
  wire [                WAYS-1:0] bus_idx_ways;
  wire                            bus_idx_clear;
  wire [               SET_W-1:0] bus_idx_set;
  wire [               KEY_W-1:0] bus_idx_key;
  wire [        SUR_HANDLE_W-1:0] bus_idx_handle;
  wire [               IDX_W-1:0] bus_idx_word;
  wire                            bus_rec_we;
  wire [        SUR_HANDLE_W-1:0] bus_rec_handle;
  wire [           SUR_ORD_W-1:0] bus_rec_data;
  wire                            bus_pend_we;
  wire [        SUR_HANDLE_W-1:0] bus_pend_handle;
  wire [              PEND_W-1:0] bus_pend_data;
  wire                            bus_take;
  wire                            bus_give;
  wire [         SUR_TOKEN_W-1:0] bus_give_token;

  // allocator
  wire                            spare_valid;
  wire [         SUR_TOKEN_W-1:0] spare_token;
  wire [              FREE_W-1:0] free_count;

  genvar k;
  genvar g;

  // ---------------------------------------------------------------------
  // launch
  // ---------------------------------------------------------------------

  assign p0_new = (op_kind_p0 == SUR_OP_NEW);
  assign p0_cancel = (op_kind_p0 == SUR_OP_CANCEL);
  assign p0_replace = (op_kind_p0 == SUR_OP_REPLACE);
  assign p0_order = p0_new | p0_cancel | p0_replace;
  assign p0_event = reads_record(op_kind_p0);
  assign p0_read = (op_kind_p0 == SUR_OP_CTL_ORDER_READ);
  assign p0_retire = (op_kind_p0 == SUR_OP_CTL_ORDER_RETIRE);
  assign p0_clear = (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX);
  assign p0_keyed = p0_order | p0_retire;

  // table command fields, still from launch to done
  assign retire_key = {ctl_data_p0[SUR_ORD_SESSION+:SUR_SESSION_W], ctl_data_p0[SUR_ORD_CLORDID+:SUR_CLORDID_W]};
  assign clear_set = ctl_addr_p0[SET_W-1:0];
  assign clear_sub = ctl_addr_p0[SUR_CTL_ADDR_W-1];

  assign p0_client_key = {op_session_p0, op_desc_p0[SUR_D_CLORDID+:SUR_CLORDID_W]};
  assign p0_orig_key = {op_session_p0, op_desc_p0[SUR_D_ORIG_ID+:SUR_CLORDID_W]};
  assign p0_key_a = p0_new ? p0_client_key : p0_retire ? retire_key : p0_orig_key;

  // events name their order by token, control reads by handle
  assign p0_token = op_desc_p0[SUR_E_TOKEN+:SUR_TOKEN_W];
  assign p0_fixed_handle = p0_read ? ctl_addr_p0[SUR_HANDLE_W-1:0] : p0_token[SUR_HANDLE_W-1:0];
  assign p0_fixed_ok     = p0_read ? ({1'b0, ctl_addr_p0} < {1'b0, ORDERS_LIMIT})
                                   : ({1'b0, p0_token[SUR_HANDLE_W-1:0]} < ORDERS_LIMIT);

  // Both keys are hashed and the kind picks among the sets, which keeps the
  // kind decode out of the hash ahead of the index read.
  sur_wot_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_client (
      .key (p0_client_key),
      .set0(p0_b_set0),
      .set1(p0_b_set1)
  );

  sur_wot_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_orig (
      .key (p0_orig_key),
      .set0(p0_orig_set0),
      .set1(p0_orig_set1)
  );

  sur_wot_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_retire (
      .key (retire_key),
      .set0(retire_set0),
      .set1(retire_set1)
  );

  assign p0_a_set0 = p0_new ? p0_b_set0 : p0_retire ? retire_set0 : p0_clear ? clear_set : p0_orig_set0;
  assign p0_a_set1 = p0_new ? p0_b_set1 : p0_retire ? retire_set1 : p0_clear ? clear_set : p0_orig_set1;

  // the insert buckets are those of the client order ID, key A of a new order
  // and key B of a replace, and an INDEX clear watches its own bucket
  assign p0_op[OP_KEY_A+:KEY_W] = p0_key_a;
  assign p0_op[OP_KEY_B+:KEY_W] = p0_client_key;
  assign p0_op[OP_SET0+:SET_W] = p0_clear ? clear_set : p0_b_set0;
  assign p0_op[OP_SET1+:SET_W] = p0_clear ? clear_set : p0_b_set1;
  assign p0_op[OP_ACCOUNT+:SUR_ACCT_FIELD_W] = op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign p0_op[OP_SYMBOL+:SUR_SYM_FIELD_W] = op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W];
  assign p0_op[OP_SELL] = (op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SELL);
  assign p0_op[OP_MARKET] = (op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET);
  assign p0_op[OP_QTY+:SUR_QTY_W] = op_desc_p0[SUR_D_QTY+:SUR_QTY_W];
  assign p0_op[OP_GEN+:SUR_GEN_W] = p0_token[SUR_HANDLE_W+:SUR_GEN_W];
  assign p0_op[OP_EV_SESSION+:8] = op_desc_p0[SUR_E_SESSION+:8];
  assign p0_op[OP_EV_WORD2+:32] = op_desc_p0[SUR_E_TOKEN2+:32];
  assign p0_op[OP_EV_LEAVES+:SUR_QTY_W] = op_desc_p0[SUR_E_LEAVES+:SUR_QTY_W];
  assign p0_op[OP_EV_QTY+:SUR_QTY_W] = op_desc_p0[SUR_E_FILL_QTY+:SUR_QTY_W];
  assign p0_op[OP_EV_EXEC+:SUR_EXECID_W] = op_desc_p0[SUR_E_EXEC_ID+:SUR_EXECID_W];
  assign p0_op[OP_EV_GATE] = op_desc_p0[SUR_E_SYMBOL];

  assign cur_valid = {st_valid, op_valid_p0};
  assign cur_kind = {st_kind, op_kind_p0};
  assign cur_op = {st_op, p0_op};
  assign cur_a_found = {st_a_found, (p0_event | p0_read) & p0_fixed_ok};
  assign cur_a_handle = {st_a_handle, p0_keyed ? {SUR_HANDLE_W{1'b0}} : p0_fixed_handle};
  assign cur_a_place = {st_a_place, 3'd0};
  assign cur_clear_ways = {st_clear_ways, {2 * WAYS{1'b0}}};
  assign cur_a_override = {st_a_override, 1'b0};
  assign cur_b_found = {st_b_found, 1'b0};
  assign cur_b_override = {st_b_override, 1'b0};
  assign cur_taken = {st_taken, {2 * WAYS{1'b0}}};
  assign cur_taken_override = {st_taken_override, {2 * WAYS{1'b0}}};
  assign cur_rec = {st_rec, {SUR_ORD_W{1'b0}}};
  assign cur_rec_override = {st_rec_override, 1'b0};
  assign cur_pend = {st_pend, {PEND_W{1'b0}}};
  assign cur_pend_override = {st_pend_override, 1'b0};
  assign cur_rec_read = {st_rec_read, 1'b0};
  assign cur_dbe = {st_dbe, 1'b0};
  assign cur_sbe = {st_sbe, 1'b0};
  assign cur_ev_taken = {st_ev_taken, 1'b0};

  // ---------------------------------------------------------------------
  // index: key A at P0, key B at P1 (replace)
  // ---------------------------------------------------------------------

  // Orders are at least two cycles apart, so the two reads never meet, and
  // the launch rule keeps a retire or INDEX clear from the cycle after a
  // replace. A clear reads only the sub-table it names.
  assign idx_rd_b = cur_valid[1] & (cur_kind[SUR_OP_W+:SUR_OP_W] == SUR_OP_REPLACE);
  assign idx_rd_en[0] = (op_valid_p0 & (p0_keyed | (p0_clear & ~clear_sub))) | idx_rd_b;
  assign idx_rd_en[1] = (op_valid_p0 & (p0_keyed | (p0_clear & clear_sub))) | idx_rd_b;
  assign idx_rd_set0 = idx_rd_b ? cur_op[OP_W+OP_SET0+:SET_W] : p0_a_set0;
  assign idx_rd_set1 = idx_rd_b ? cur_op[OP_W+OP_SET1+:SET_W] : p0_a_set1;

  sur_wot_index #(
      .INDEX_SETS(INDEX_SETS),
      .WORD_W    (IDX_W)
  ) u_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (idx_rd_en),
      .rd_set0   (idx_rd_set0),
      .rd_set1   (idx_rd_set1),
      .rd_word   (idx_rd_word),
      .rd_single (idx_rd_single),
      .rd_double (idx_rd_double),
      .wr_en     (bus_idx_we),
      .wr_sub    (bus_idx_sub),
      .wr_ways   (bus_idx_ways),
      .wr_set    (bus_idx_set),
      .wr_word   (bus_idx_word),
      .scrub_en  (csr_scrub_en),
      .scrub_hold(ecc_scrub_hold),
      .scrub_lap (idx_scrub_lap),
      .err_valid (idx_err_valid),
      .err_double(idx_err_double),
      .err_addr  (idx_err_addr),
      .err_scrub (idx_err_scrub),
      .stall_req (idx_stall),
      .init_done (idx_init_done)
  );

  // way compare against the operation whose read returns now
  generate
    for (g = 0; g < 2 * WAYS; g = g + 1) begin : gen_way
      wire [IDX_W-1:0] word = idx_rd_word[g*IDX_W+:IDX_W];
      assign idx_way_valid[g] = word[IDX_VALID];
      assign idx_hit_a[g]     = word[IDX_VALID] & (word[IDX_KEY+:KEY_W] == cur_op[ST_A_DATA*OP_W+OP_KEY_A+:KEY_W]);
      assign idx_hit_b[g]     = word[IDX_VALID] & (word[IDX_KEY+:KEY_W] == cur_op[ST_B_DATA*OP_W+OP_KEY_B+:KEY_W]);
    end
  endgenerate

  integer way_index;

  always @* begin
    idx_handle_a = {SUR_HANDLE_W{1'b0}};
    idx_place_a  = 3'd0;
    for (way_index = 0; way_index < 2 * WAYS; way_index = way_index + 1) begin
      idx_handle_a = idx_handle_a
                   | ({SUR_HANDLE_W{idx_hit_a[way_index]}}
                      & idx_rd_word[way_index*IDX_W + IDX_HANDLE +: SUR_HANDLE_W]);
      idx_place_a = idx_place_a | ({3{idx_hit_a[way_index]}} & way_index[2:0]);
    end
  end

  assign idx_found_a = |idx_hit_a;
  assign idx_found_b = |idx_hit_b;

  // ---------------------------------------------------------------------
  // records and pending words at P4, or at P0 for an event
  // ---------------------------------------------------------------------

  // The launch rule keeps the two reads apart.
  wire [SUR_OP_W-1:0] rd_kind = cur_kind[ST_REC_READ*SUR_OP_W+:SUR_OP_W];
  wire                rd_order = cur_valid[ST_REC_READ] & cur_a_found[ST_REC_READ]
                               & ((rd_kind == SUR_OP_CANCEL) | (rd_kind == SUR_OP_REPLACE)
                                  | (rd_kind == SUR_OP_CTL_ORDER_READ));
  wire rd_event = op_valid_p0 & p0_event & p0_fixed_ok;

  assign rec_rd_en   = rd_order | rd_event;
  assign rec_rd_addr = rd_event ? p0_fixed_handle[HANDLE_AW-1:0] : cur_a_handle[ST_REC_READ*SUR_HANDLE_W+:HANDLE_AW];

  sur_wot_store #(
      .ORDERS(ORDERS),
      .PEND_W(PEND_W)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_en          (rec_rd_en),
      .rd_addr        (rec_rd_addr),
      .rec_rd_data    (rec_rd_data),
      .rec_rd_single  (rec_rd_single),
      .rec_rd_double  (rec_rd_double),
      .pend_rd_data   (pend_rd_data),
      .pend_rd_single (pend_rd_single),
      .pend_rd_double (pend_rd_double),
      .rec_wr_en      (bus_rec_we),
      .rec_wr_addr    (bus_rec_handle[HANDLE_AW-1:0]),
      .rec_wr_data    (bus_rec_data),
      .pend_wr_en     (bus_pend_we),
      .pend_wr_addr   (bus_pend_handle[HANDLE_AW-1:0]),
      .pend_wr_data   (bus_pend_data),
      .scrub_en       (csr_scrub_en),
      .scrub_hold     (ecc_scrub_hold),
      .rec_scrub_lap  (rec_scrub_lap),
      .pend_scrub_lap (pend_scrub_lap),
      .rec_err_valid  (rec_err_valid),
      .rec_err_addr   (rec_err_addr),
      .rec_err_double (rec_err_double),
      .rec_err_scrub  (rec_err_scrub),
      .pend_err_valid (pend_err_valid),
      .pend_err_addr  (pend_err_addr),
      .pend_err_double(pend_err_double),
      .pend_err_scrub (pend_err_scrub),
      .rec_stall      (rec_stall),
      .rec_init_done  (rec_init_done),
      .pend_stall     (pend_stall),
      .pend_init_done (pend_init_done)
  );

  // ---------------------------------------------------------------------
  // stages P0 to P10: merge read data, then apply the commit at P11
  // ---------------------------------------------------------------------

  generate
    for (k = 0; k < ST_LAST; k = k + 1) begin : gen_stage
      wire [SUR_OP_W-1:0] kind = cur_kind[k*SUR_OP_W+:SUR_OP_W];
      wire is_new = cur_valid[k] & (kind == SUR_OP_NEW);
      wire is_replace = cur_valid[k] & (kind == SUR_OP_REPLACE);
      wire is_order = cur_valid[k] & ((kind == SUR_OP_NEW) | (kind == SUR_OP_CANCEL) | (kind == SUR_OP_REPLACE));
      wire is_keyed = is_order | (cur_valid[k] & (kind == SUR_OP_CTL_ORDER_RETIRE));
      wire is_clear = cur_valid[k] & (kind == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX);
      wire is_event = cur_valid[k] & reads_record(kind);
      wire a_data = (k == ST_A_DATA) & is_keyed;
      wire clear_data = (k == ST_A_DATA) & is_clear;
      wire [2*WAYS-1:0] clear_read = clear_sub ? {{WAYS{1'b1}}, {WAYS{1'b0}}} : {{WAYS{1'b0}}, {WAYS{1'b1}}};
      wire b_data = (k == ST_B_DATA) & is_replace;
      wire taken_data = ((k == ST_A_DATA) & is_new) | b_data;
      wire rec_data = cur_rec_read[k] & (((k == ST_REC_DATA) & ~is_event) | ((k == ST_EV_DATA) & is_event));
      wire rec_issue = ((k == ST_REC_READ) & rd_order) | ((k == ST_EV_READ) & rd_event);
      wire rec_stage = is_event ? (k == ST_EV_READ) : (k == ST_REC_READ);
      wire [2*WAYS-1:0] in_taken_override = cur_taken_override[k*2*WAYS+:2*WAYS];
      wire a_override = cur_a_override[k];
      wire b_override = cur_b_override[k];
      wire mrg_a_found;
      wire [SUR_HANDLE_W-1:0] mrg_a_handle;
      wire [2:0] mrg_a_place;
      wire mrg_b_found;
      wire [2*WAYS-1:0] mrg_taken;
      wire mrg_rec_override;
      wire mrg_pend_override;
      wire [SUR_ORD_W-1:0] mrg_rec;
      wire [PEND_W-1:0] mrg_pend;

      assign mrg_a_found = (a_data & ~a_override) ? idx_found_a : cur_a_found[k];
      assign mrg_a_handle = (a_data & ~a_override) ? idx_handle_a : cur_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W];
      assign mrg_a_place = (a_data & ~a_override) ? idx_place_a : cur_a_place[k*3+:3];

      // An INDEX clear keeps the ways that read with a double-bit error, and
      // a later write to one of them leaves that way alone.
      assign nxt_clear_ways[k*2*WAYS+:2*WAYS] = (clear_data ? (idx_rd_double & clear_read)
                                                            : cur_clear_ways[k*2*WAYS+:2*WAYS])
                                              & ~nxt_taken_override[k*2*WAYS+:2*WAYS];
      assign mrg_b_found = (b_data & ~b_override) ? idx_found_b : cur_b_found[k];
      assign mrg_taken    = taken_data ? ((in_taken_override & cur_taken[k*2*WAYS +: 2*WAYS])
                                          | (~in_taken_override & idx_way_valid))
                                       : cur_taken[k*2*WAYS +: 2*WAYS];

      // Writes before the record read are in the table, so the read stage
      // drops whatever the handle matched earlier.
      assign mrg_rec_override = rec_stage ? 1'b0 : cur_rec_override[k];
      assign mrg_pend_override = rec_stage ? 1'b0 : cur_pend_override[k];
      assign mrg_rec = (rec_data & ~cur_rec_override[k]) ? rec_rd_data : cur_rec[k*SUR_ORD_W+:SUR_ORD_W];
      assign mrg_pend = (rec_data & ~cur_pend_override[k]) ? pend_rd_data : cur_pend[k*PEND_W+:PEND_W];

      assign nxt_rec_read[k] = rec_stage ? rec_issue : cur_rec_read[k];

      // A take of the handle from P4 on comes from an order that launched
      // after the report, so the report may have to give up (early report).
      assign nxt_ev_taken[k] = cur_ev_taken[k]
                             | ((k >= ST_EV_KEYS) & is_event & bus_take
                                & (bus_rec_handle == cur_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W]));

      // A word written after its read is taken from the write, so a
      // double-bit error in what was read decides nothing.
      assign nxt_dbe[k] = cur_dbe[k] | (a_data & (|idx_rd_double)) | (b_data & (|idx_rd_double))
                        | (clear_data & (|(idx_rd_double & clear_read)))
                        | (rec_data & ((rec_rd_double & ~cur_rec_override[k]) | (pend_rd_double & ~cur_pend_override[k])));
      assign nxt_sbe[k] = cur_sbe[k] | (rec_data & (rec_rd_single | pend_rd_single))
                        | (a_data & (|idx_rd_single)) | (clear_data & (|(idx_rd_single & clear_read)));

      sur_wot_snoop #(
          .SET_W (SET_W),
          .KEY_W (KEY_W),
          .PEND_W(PEND_W)
      ) u_snoop (
          .track_a           (is_keyed),
          .track_b           (is_replace),
          .track_bucket      (is_new | is_replace | is_clear),
          .key_a             (cur_op[k*OP_W+OP_KEY_A+:KEY_W]),
          .key_b             (cur_op[k*OP_W+OP_KEY_B+:KEY_W]),
          .set0              (cur_op[k*OP_W+OP_SET0+:SET_W]),
          .set1              (cur_op[k*OP_W+OP_SET1+:SET_W]),
          .bus_idx_we        (bus_idx_we),
          .bus_idx_insert    (bus_idx_insert),
          .bus_idx_sub       (bus_idx_sub),
          .bus_idx_way       (bus_idx_way),
          .bus_idx_ways      (bus_idx_ways),
          .bus_idx_clear     (bus_idx_clear),
          .bus_idx_set       (bus_idx_set),
          .bus_idx_key       (bus_idx_key),
          .bus_idx_handle    (bus_idx_handle),
          .bus_rec_we        (bus_rec_we),
          .bus_rec_handle    (bus_rec_handle),
          .bus_rec_data      (bus_rec_data),
          .bus_pend_we       (bus_pend_we),
          .bus_pend_handle   (bus_pend_handle),
          .bus_pend_data     (bus_pend_data),
          .in_a_found        (mrg_a_found),
          .in_a_handle       (mrg_a_handle),
          .in_a_place        (mrg_a_place),
          .in_a_override     (a_override),
          .in_b_found        (mrg_b_found),
          .in_b_override     (b_override),
          .in_taken          (mrg_taken),
          .in_taken_override (in_taken_override),
          .in_rec            (mrg_rec),
          .in_rec_override   (mrg_rec_override),
          .in_pend           (mrg_pend),
          .in_pend_override  (mrg_pend_override),
          .out_a_found       (nxt_a_found[k]),
          .out_a_handle      (nxt_a_handle[k*SUR_HANDLE_W+:SUR_HANDLE_W]),
          .out_a_place       (nxt_a_place[k*3+:3]),
          .out_a_override    (nxt_a_override[k]),
          .out_b_found       (nxt_b_found[k]),
          .out_b_override    (nxt_b_override[k]),
          .out_taken         (nxt_taken[k*2*WAYS+:2*WAYS]),
          .out_taken_override(nxt_taken_override[k*2*WAYS+:2*WAYS]),
          .out_rec           (nxt_rec[k*SUR_ORD_W+:SUR_ORD_W]),
          .out_rec_override  (nxt_rec_override[k]),
          .out_pend          (nxt_pend[k*PEND_W+:PEND_W]),
          .out_pend_override (nxt_pend_override[k])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= {ST_LAST{1'b0}};
      st_kind  <= {ST_LAST * SUR_OP_W{1'b0}};
    end else begin
      st_valid <= cur_valid[ST_LAST-1:0];
      st_kind  <= cur_kind[ST_LAST*SUR_OP_W-1:0];
    end
  end

  always @(posedge clk) begin
    st_op             <= cur_op[ST_LAST*OP_W-1:0];
    st_a_found        <= nxt_a_found;
    st_a_handle       <= nxt_a_handle;
    st_a_place        <= nxt_a_place;
    st_clear_ways     <= nxt_clear_ways;
    st_a_override     <= nxt_a_override;
    st_b_found        <= nxt_b_found;
    st_b_override     <= nxt_b_override;
    st_taken          <= nxt_taken;
    st_taken_override <= nxt_taken_override;
    st_rec            <= nxt_rec;
    st_rec_override   <= nxt_rec_override;
    st_pend           <= nxt_pend;
    st_pend_override  <= nxt_pend_override;
    st_rec_read       <= nxt_rec_read;
    st_dbe            <= nxt_dbe;
    st_sbe            <= nxt_sbe;
    st_ev_taken       <= nxt_ev_taken;
  end

  // ---------------------------------------------------------------------
  // checks at P9, decision at P10, commit at P11
  // ---------------------------------------------------------------------

  localparam C = ST_CHECK;
  localparam D = ST_DECIDE;
  localparam L = ST_LAST;

  wire [ SUR_OP_W-1:0] c_kind = cur_kind[C*SUR_OP_W+:SUR_OP_W];
  wire [     OP_W-1:0] c_op = cur_op[C*OP_W+:OP_W];
  wire [SUR_ORD_W-1:0] c_rec = nxt_rec[C*SUR_ORD_W+:SUR_ORD_W];
  wire                 c_found_a = nxt_a_found[C];
  wire                 c_live = (c_rec[SUR_ORD_STATE+:SUR_STATE_W] != SUR_ST_FREE);
  wire [ SUR_OP_W-1:0] d_kind = cur_kind[D*SUR_OP_W+:SUR_OP_W];
  wire [    SET_W-1:0] d_set0 = cur_op[D*OP_W+OP_SET0+:SET_W];
  wire [    SET_W-1:0] d_set1 = cur_op[D*OP_W+OP_SET1+:SET_W];
  wire [ SUR_OP_W-1:0] l_kind = cur_kind[L*SUR_OP_W+:SUR_OP_W];
  wire [     OP_W-1:0] l_op = cur_op[L*OP_W+:OP_W];

  // event keys at P4
  localparam K = ST_EV_KEYS;
  wire [SUR_ORD_W-1:0] k_rec = cur_rec[K*SUR_ORD_W+:SUR_ORD_W];

  assign wot_ev_valid_p4   = cur_valid[K] & is_report(cur_kind[K*SUR_OP_W+:SUR_OP_W]) & cur_a_found[K];
  assign wot_ev_account_p4 = k_rec[SUR_ORD_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign wot_ev_symbol_p4  = k_rec[SUR_ORD_SYMBOL+:SUR_SYM_FIELD_W];
  assign wot_ev_sell_p4    = k_rec[SUR_ORD_SIDE];

  // amount: record price times the fill quantity or the new leaves, P6 to P9
  localparam M = ST_EV_PRICE;
  wire [ SUR_OP_W-1:0] m_kind = cur_kind[M*SUR_OP_W+:SUR_OP_W];
  wire [SUR_QTY_W-1:0] m_qty = cur_op[M*OP_W+OP_EV_QTY+:SUR_QTY_W];
  wire [SUR_QTY_W-1:0] m_leaves = cur_op[M*OP_W+OP_EV_LEAVES+:SUR_QTY_W];
  wire [  SUR_QTY_W:0] m_factor;

  assign m_factor = {1'b0, (m_kind == SUR_OP_EV_FILL) ? m_qty : m_leaves};

  sur_mul #(
      .A_W(SUR_PRICE_W),
      .B_W(SUR_QTY_W + 1),
      .P_W(SUR_NOTIONAL_W)
  ) u_amount (
      .clk    (clk),
      .a      (cur_rec[M*SUR_ORD_W+SUR_ORD_PRICE+:SUR_PRICE_W]),
      .b      (m_factor),
      .addend ({SUR_NOTIONAL_W{1'b0}}),
      .product(wot_ev_amount_p9)
  );

  // ---------------------------------------------------------------------
  // the writes of the operation at P10, as the view at P9 will see them
  // ---------------------------------------------------------------------

  wire                    d_event;
  wire                    d_ev_close;
  wire                    d_ev_rec_we;
  wire [   SUR_ORD_W-1:0] d_ev_rec;
  wire                    d_ev_pend_clear;
  wire [SUR_REASON_W-1:0] d_ev_reason;
  wire                    d_ev_fail;
  wire                    d_ev_dbe;
  wire [ SUR_TOKEN_W-1:0] d_take_token;
  wire [SUR_HANDLE_W-1:0] d_take_handle;
  wire [SUR_HANDLE_W-1:0] d_target;
  wire [SUR_HANDLE_W-1:0] c_handle;
  wire                    d_insert;
  wire                    d_mark;
  wire                    hit_target;
  wire                    hit_take;
  wire                    hit_mark;
  wire                    d_retire;
  wire                    hit_retire;
  wire [      PEND_W-1:0] c_pend;
  wire [      PEND_W-1:0] mark_pend;
  wire [             1:0] d_v_close;
  wire [             1:0] d_v_rec_we;
  wire [ 2*SUR_ORD_W-1:0] d_v_rec;
  wire [             1:0] d_v_pend_clear;
  wire [ 2*SUR_ORD_W-1:0] a_rec;
  wire [    2*PEND_W-1:0] a_pend;
  wire [             1:0] a_taken;

  // An insert at P10 takes the spare, or with an empty free list the handle
  // given back at P11 in this cycle.
  assign d_take_token = spare_valid ? spare_token : bus_give_token;
  assign d_take_handle = d_take_token[SUR_HANDLE_W-1:0];
  assign d_target = nxt_a_handle[D*SUR_HANDLE_W+:SUR_HANDLE_W];
  assign c_handle = nxt_a_handle[C*SUR_HANDLE_W+:SUR_HANDLE_W];
  assign c_pend = nxt_pend[C*PEND_W+:PEND_W];

  assign d_insert = cur_valid[D] & ((d_kind == SUR_OP_NEW) | (d_kind == SUR_OP_REPLACE));
  assign d_mark = cur_valid[D] & ((d_kind == SUR_OP_CANCEL) | (d_kind == SUR_OP_REPLACE));

  assign hit_target = cur_valid[D] & d_event & (d_target == c_handle);
  assign hit_take = d_insert & (d_take_handle == c_handle);
  assign hit_mark = d_mark & (d_target == c_handle);

  // a retire at P10 always commits and leaves a free record one generation on
  assign d_retire = cur_valid[D] & (d_kind == SUR_OP_CTL_ORDER_RETIRE) & ({1'b0, ctl_addr_p0} < {1'b0, ORDERS_LIMIT});
  assign hit_retire = d_retire & (ctl_addr_p0[SUR_HANDLE_W-1:0] == c_handle);
  assign mark_pend = {
    (d_kind == SUR_OP_REPLACE) ? d_take_handle : {SUR_HANDLE_W{1'b0}}, d_kind == SUR_OP_REPLACE, 1'b1
  };

  // One applied view per outcome of the commit at P11, which decides what an
  // event at P10 writes. A fresh record matters to a report only by its
  // state and generation.
  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_applied
      reg [SUR_ORD_W-1:0] view_rec;

      always @* begin
        view_rec = c_rec;
        if (hit_target & d_v_rec_we[g]) begin
          view_rec = d_v_rec[g*SUR_ORD_W+:SUR_ORD_W];
        end else if (hit_retire) begin
          view_rec                         = {SUR_ORD_W{1'b0}};
          view_rec[SUR_ORD_GEN+:SUR_GEN_W] = ctl_data_p0[SUR_ORD_GEN+:SUR_GEN_W] + {{(SUR_GEN_W - 1) {1'b0}}, 1'b1};
        end else if (hit_take) begin
          view_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_SENT;
          view_rec[SUR_ORD_GEN+:SUR_GEN_W]     = d_take_token[SUR_HANDLE_W+:SUR_GEN_W];
        end
      end

      assign a_rec[g*SUR_ORD_W+:SUR_ORD_W] = view_rec;
      assign a_pend[g*PEND_W+:PEND_W] = ((hit_target & d_v_pend_clear[g]) | hit_take | hit_retire) ? {PEND_W{1'b0}}
                                      : hit_mark ? mark_pend : c_pend;
      assign a_taken[g] = nxt_ev_taken[C] | hit_take;
    end
  endgenerate

  // The close flags for sur_exp must come early in P9, so we work them out
  // on every record the view can end with and let the commits pick. They
  // leave the checks out, because sur_exp never uses the flag of a report
  // that is not applied.
  wire [SUR_QTY_W-1:0] c_ev_qty = c_op[OP_EV_QTY+:SUR_QTY_W];
  wire [SUR_QTY_W-1:0] c_ev_leaves = c_op[OP_EV_LEAVES+:SUR_QTY_W];
  wire c_report = cur_valid[C] & is_report(c_kind);
  wire bus_hit_c = bus_rec_we & (bus_rec_handle == cur_a_handle[C*SUR_HANDLE_W+:SUR_HANDLE_W]);
  wire close_held = report_closes(c_kind, c_ev_qty, c_ev_leaves, cur_rec[C*SUR_ORD_W+SUR_ORD_LEAVES+:SUR_QTY_W]);
  wire close_bus = report_closes(c_kind, c_ev_qty, c_ev_leaves, bus_rec_data[SUR_ORD_LEAVES+:SUR_QTY_W]);
  wire close_as_is = bus_hit_c ? close_bus : close_held;
  wire [1:0] close_applied;

  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_close_applied
      wire [SUR_QTY_W-1:0] leaves_written = d_v_rec[g*SUR_ORD_W+SUR_ORD_LEAVES+:SUR_QTY_W];
      assign close_applied[g] = (hit_target & d_v_rec_we[g]) ? report_closes(
          c_kind, c_ev_qty, c_ev_leaves, leaves_written
      ) : hit_retire ? report_closes(
          c_kind, c_ev_qty, c_ev_leaves, {SUR_QTY_W{1'b0}}
      ) : close_as_is;
    end
  endgenerate

  assign wot_ev_close_p9 = {
    c_report & ((cur_valid[L] & vdt_commit_p11) ? close_applied[1] : close_applied[0]), c_report & close_as_is
  };

  // ---------------------------------------------------------------------
  // execution reports
  // ---------------------------------------------------------------------

  wire [ 1:0] xid_hit_p9;
  wire        xid_dbe_p9;
  wire        xid_stall;
  wire        xid_init_done;
  wire        xid_ecc_valid;
  wire        xid_ecc_double;
  wire [15:0] xid_ecc_addr;
  wire        xid_ecc_scrub;
  wire        xid_scrub_lap;

  sur_wot_xid #(
      .SETS(SUR_EXECID_SETS)
  ) u_xid (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid_p0   (op_valid_p0),
      .op_kind_p0    (op_kind_p0),
      .op_desc_p0    (op_desc_p0),
      .ctl_table_p0  (ctl_table_p0),
      .ctl_addr_p0   (ctl_addr_p0),
      .vdt_commit_p11(vdt_commit_p11),
      .scrub_en      (csr_scrub_en),
      .scrub_hold    (ecc_scrub_hold),
      .scrub_lap     (xid_scrub_lap),
      .xid_hit_p9    (xid_hit_p9),
      .xid_dbe_p9    (xid_dbe_p9),
      .xid_stall     (xid_stall),
      .xid_init_done (xid_init_done),
      .xid_ecc_valid (xid_ecc_valid),
      .xid_ecc_double(xid_ecc_double),
      .xid_ecc_addr  (xid_ecc_addr),
      .xid_ecc_scrub (xid_ecc_scrub)
  );

  sur_wot_event #(
      .PEND_W(PEND_W)
  ) u_event (
      .clk           (clk),
      .rst_n         (rst_n),
      .c_valid       (cur_valid[C]),
      .c_kind        (c_kind),
      .c_found       (c_found_a),
      .c_handle      (c_handle),
      .c_token_gen   (c_op[OP_GEN+:SUR_GEN_W]),
      .c_session     (c_op[OP_EV_SESSION+:8]),
      .c_word2       (c_op[OP_EV_WORD2+:32]),
      .c_leaves      (c_op[OP_EV_LEAVES+:SUR_QTY_W]),
      .c_qty         (c_op[OP_EV_QTY+:SUR_QTY_W]),
      .c_exec_id     (c_op[OP_EV_EXEC+:SUR_EXECID_W]),
      .c_gate        (c_op[OP_EV_GATE]),
      .c_amount      (wot_ev_amount_p9),
      .c_dbe         (nxt_dbe[C]),
      .xid_hit_p9    (xid_hit_p9),
      .xid_dbe_p9    (xid_dbe_p9),
      .c_rec         (c_rec),
      .c_pend        (c_pend),
      .c_taken       (nxt_ev_taken[C]),
      .a_rec         (a_rec),
      .a_pend        (a_pend),
      .a_taken       (a_taken),
      .ev_leaves_p9  (wot_ev_leaves_p9),
      .ev_reserved_p9(wot_ev_reserved_p9),
      .l_valid       (cur_valid[L]),
      .l_kind        (l_kind),
      .vdt_commit_p11(vdt_commit_p11),
      .d_event       (d_event),
      .d_reason      (d_ev_reason),
      .d_fail        (d_ev_fail),
      .d_detail      (wot_detail_p10),
      .d_used        (wot_used_p10),
      .d_dbe         (d_ev_dbe),
      .d_close       (d_ev_close),
      .d_unmark      (wot_unmark_p10),
      .d_rec_we      (d_ev_rec_we),
      .d_rec         (d_ev_rec),
      .d_pend_clear  (d_ev_pend_clear),
      .d_v_close     (d_v_close),
      .d_v_rec_we    (d_v_rec_we),
      .d_v_rec       (d_v_rec),
      .d_v_pend_clear(d_v_pend_clear)
  );

  assign wot_close_p10 = d_ev_close;

  wire [SUR_REASON_W-1:0] order_reason_p10;
  wire                    order_fail_p10;
  wire                    order_dbe_p10;

  assign wot_reason_p10 = d_event ? d_ev_reason : order_reason_p10;
  assign wot_fail_p10   = d_event ? d_ev_fail : order_fail_p10;
  assign wot_dbe_p10    = d_event ? d_ev_dbe : order_dbe_p10;

  sur_wot_commit #(
      .ORDERS(ORDERS),
      .SET_W (SET_W),
      .KEY_W (KEY_W),
      .PEND_W(PEND_W)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .c_valid           (cur_valid[C]),
      .c_kind            (c_kind),
      .c_key_a           (c_op[OP_KEY_A+:KEY_W]),
      .c_key_b           (c_op[OP_KEY_B+:KEY_W]),
      .c_set0            (c_op[OP_SET0+:SET_W]),
      .c_set1            (c_op[OP_SET1+:SET_W]),
      .c_account         (c_op[OP_ACCOUNT+:SUR_ACCT_FIELD_W]),
      .c_symbol          (c_op[OP_SYMBOL+:SUR_SYM_FIELD_W]),
      .c_sell            (c_op[OP_SELL]),
      .c_market          (c_op[OP_MARKET]),
      .c_rec             (c_rec),
      .c_pend            (c_pend),
      .c_taken           (nxt_taken[C*2*WAYS+:2*WAYS]),
      .c_found_a         (c_found_a),
      .c_found_b         (nxt_b_found[C]),
      .c_live            (c_live),
      .c_dbe             (nxt_dbe[C]),
      .a_rec             (a_rec),
      .a_pend            (a_pend),
      .ari_notional_p9   (ari_notional_p9),
      .ari_price_p9      (ari_price_p9),
      .d_valid           (cur_valid[D]),
      .d_kind            (d_kind),
      .d_set0            (d_set0),
      .d_set1            (d_set1),
      .d_rec             (nxt_rec[D*SUR_ORD_W+:SUR_ORD_W]),
      .d_taken           (nxt_taken[D*2*WAYS+:2*WAYS]),
      .d_dbe             (cur_dbe[D]),
      .d_event           (d_event),
      .d_ev_close        (d_ev_close),
      .d_v_close         (d_v_close),
      .d_ev_rec_we       (d_ev_rec_we),
      .d_ev_rec          (d_ev_rec),
      .d_ev_pend_clear   (d_ev_pend_clear),
      .l_valid           (cur_valid[L]),
      .l_kind            (l_kind),
      .l_key_a           (l_op[OP_KEY_A+:KEY_W]),
      .l_key_b           (l_op[OP_KEY_B+:KEY_W]),
      .l_account         (l_op[OP_ACCOUNT+:SUR_ACCT_FIELD_W]),
      .l_symbol          (l_op[OP_SYMBOL+:SUR_SYM_FIELD_W]),
      .l_sell            (l_op[OP_SELL]),
      .l_market          (l_op[OP_MARKET]),
      .l_qty             (l_op[OP_QTY+:SUR_QTY_W]),
      .l_rec             (cur_rec[L*SUR_ORD_W+:SUR_ORD_W]),
      .l_pend            (cur_pend[L*PEND_W+:PEND_W]),
      .l_handle          (cur_a_handle[L*SUR_HANDLE_W+:SUR_HANDLE_W]),
      .l_found           (cur_a_found[L]),
      .l_sbe             (cur_sbe[L]),
      .l_dbe             (cur_dbe[L]),
      .vdt_commit_p11    (vdt_commit_p11),
      .ctl_table_p0      (ctl_table_p0),
      .ctl_addr_p0       (ctl_addr_p0),
      .retire_gen        (ctl_data_p0[SUR_ORD_GEN+:SUR_GEN_W]),
      .retire_key        (retire_key),
      .retire_set0       (retire_set0),
      .retire_set1       (retire_set1),
      .d_key_found       (nxt_a_found[D]),
      .d_key_handle      (nxt_a_handle[D*SUR_HANDLE_W+:SUR_HANDLE_W]),
      .d_key_place       (nxt_a_place[D*3+:3]),
      .d_clear_ways      (nxt_clear_ways[D*2*WAYS+:2*WAYS]),
      .spare_token       (spare_token),
      .free_count        (free_count),
      .bus_idx_we        (bus_idx_we),
      .bus_idx_insert    (bus_idx_insert),
      .bus_idx_sub       (bus_idx_sub),
      .bus_idx_way       (bus_idx_way),
      .bus_idx_ways      (bus_idx_ways),
      .bus_idx_clear     (bus_idx_clear),
      .bus_idx_set       (bus_idx_set),
      .bus_idx_key       (bus_idx_key),
      .bus_idx_handle    (bus_idx_handle),
      .bus_idx_word      (bus_idx_word),
      .bus_rec_we        (bus_rec_we),
      .bus_rec_handle    (bus_rec_handle),
      .bus_rec_data      (bus_rec_data),
      .bus_pend_we       (bus_pend_we),
      .bus_pend_handle   (bus_pend_handle),
      .bus_pend_data     (bus_pend_data),
      .bus_take          (bus_take),
      .bus_give          (bus_give),
      .bus_give_token    (bus_give_token),
      .wot_token_p11     (wot_token_p11),
      .wot_orig_token_p11(wot_orig_token_p11),
      .wot_fail_p10      (order_fail_p10),
      .wot_reason_p10    (order_reason_p10),
      .wot_dbe_p10       (order_dbe_p10),
      .wot_ctl_done      (wot_ctl_done),
      .wot_ctl_rdata     (wot_ctl_rdata),
      .wot_ctl_status    (wot_ctl_status)
  );

  wire        alloc_scrub_lap;
  wire        alloc_err_valid;
  wire        alloc_err_double;
  wire [15:0] alloc_err_addr;
  wire        alloc_err_scrub;

  sur_wot_alloc #(
      .ORDERS(ORDERS)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .take       (bus_take),
      .give       (bus_give),
      .give_token (bus_give_token),
      .scrub_en   (csr_scrub_en),
      .scrub_hold (ecc_scrub_hold),
      .spare_valid(spare_valid),
      .spare_token(spare_token),
      .free_count (free_count),
      .scrub_lap  (alloc_scrub_lap),
      .err_valid  (alloc_err_valid),
      .err_double (alloc_err_double),
      .err_addr   (alloc_err_addr),
      .err_scrub  (alloc_err_scrub)
  );

  // ---------------------------------------------------------------------
  // ECC reports, stall and init
  // ---------------------------------------------------------------------

  wire [          ECC_SOURCES-1:0] err_valid;
  wire [          ECC_SOURCES-1:0] err_double;
  wire [ECC_SOURCES*SUR_TID_W-1:0] err_table;
  wire [       ECC_SOURCES*16-1:0] err_addr;
  wire [          ECC_SOURCES-1:0] err_scrub;
  wire [                     15:0] rec_err_addr_wide;
  wire [                     15:0] pend_err_addr_wide;
  wire [          ECC_SOURCES-1:0] ecc_push;
  wire [ ECC_SOURCES*SUR_ER_W-1:0] ecc_push_data;
  wire [           ECC_SCRUBS-1:0] ecc_scrub_push;
  wire [  ECC_SCRUBS*SUR_ER_W-1:0] ecc_scrub_data;
  wire                             ecc_out_valid;
  wire [             SUR_ER_W-1:0] ecc_out_data;
  wire                             ecc_stall;
  // flagged by the checker, not used by the unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             ecc_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // a pending word is part of its order record and reports as one
  assign rec_err_addr_wide  = {{(16 - HANDLE_AW) {1'b0}}, rec_err_addr};
  assign pend_err_addr_wide = {{(16 - HANDLE_AW) {1'b0}}, pend_err_addr};

  assign err_valid          = {alloc_err_valid, xid_ecc_valid, pend_err_valid, rec_err_valid, idx_err_valid};
  assign err_double         = {alloc_err_double, xid_ecc_double, pend_err_double, rec_err_double, idx_err_double};
  assign err_table          = {SUR_TID_FREE, SUR_TID_EXECID, SUR_TID_ORDER, SUR_TID_ORDER, {2 * WAYS{SUR_TID_INDEX}}};
  assign err_addr           = {alloc_err_addr, xid_ecc_addr, pend_err_addr_wide, rec_err_addr_wide, idx_err_addr};
  assign err_scrub          = {alloc_err_scrub, xid_ecc_scrub, pend_err_scrub, rec_err_scrub, idx_err_scrub};

  // Every source reports operation and scrub findings on one port, never
  // both in a cycle, so the scrub flag steers each to its side of the queue.
  generate
    for (g = 0; g < ECC_SOURCES; g = g + 1) begin : gen_report
      wire [SUR_ER_W-1:0] entry;

      assign entry[SUR_ER_DOUBLE]                 = err_double[g];
      assign entry[SUR_ER_TABLE+:SUR_TID_W]       = err_table[g*SUR_TID_W+:SUR_TID_W];
      assign entry[SUR_ER_ADDR+:16]               = err_addr[g*16+:16];
      assign ecc_push[g]                          = err_valid[g] & ~err_scrub[g];
      assign ecc_scrub_push[g]                    = err_valid[g] & err_scrub[g];
      assign ecc_push_data[g*SUR_ER_W+:SUR_ER_W]  = entry;
      assign ecc_scrub_data[g*SUR_ER_W+:SUR_ER_W] = entry;
    end
  endgenerate

  sur_ecc_q #(
      .SOURCES    (ECC_SOURCES),
      .SCRUBS     (ECC_SCRUBS),
      .DEPTH      (ECC_DEPTH),
      .STALL_LEVEL(ECC_STALL_LEVEL),
      .SCRUB_LEVEL(ECC_SCRUB_LEVEL)
  ) u_ecc_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ecc_push),
      .push_data (ecc_push_data),
      .scrub_push(ecc_scrub_push),
      .scrub_data(ecc_scrub_data),
      .scrub_hold(ecc_scrub_hold),
      .out_valid (ecc_out_valid),
      .out_data  (ecc_out_data),
      .stall     (ecc_stall),
      .lost      (ecc_lost)
  );

  assign wot_ecc_valid  = ecc_out_valid;
  assign wot_ecc_double = ecc_out_data[SUR_ER_DOUBLE];
  assign wot_ecc_table  = ecc_out_data[SUR_ER_TABLE+:SUR_TID_W];
  assign wot_ecc_addr   = ecc_out_data[SUR_ER_ADDR+:16];

  // scrub pass: every table has ended a walk since the last pulse
  localparam LAPS = 2 * WAYS + 4;

  wire [LAPS-1:0] table_lap;
  wire            unused_all_seen;

  assign table_lap = {alloc_scrub_lap, xid_scrub_lap, pend_scrub_lap, rec_scrub_lap, idx_scrub_lap};

  sur_lap_join #(
      .WIDTH(LAPS)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  (table_lap),
      .all_seen(unused_all_seen),
      .lap_out (wot_scrub_lap)
  );

  assign wot_stall     = idx_stall | rec_stall | pend_stall | xid_stall | ecc_stall;
  assign wot_init_done = idx_init_done & rec_init_done & pend_init_done & xid_init_done;

endmodule
