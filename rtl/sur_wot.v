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
// bucket at P0, and both write at P11 through the same commit bus. The stages
// live in sur_wot_launch, sur_wot_pipe and sur_wot_decide, and the ECC
// reports of all tables in sur_wot_ecc.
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
  op_sets_p0,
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
  wot_ev_short_p4,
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
  input [SUR_SETS_W-1:0] op_sets_p0;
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
  output wot_ev_short_p4;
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

  `include "sur_wot_fields.vh"

  localparam HANDLE_AW = $clog2(ORDERS);
  localparam FREE_W = $clog2(ORDERS + 1);

  // launch decode
  wire [                OP_W-1:0] p0_op;
  wire                            p0_event;
  wire                            p0_token_ok;
  wire [           HANDLE_AW-1:0] p0_rec_addr;
  wire                            p0_found;
  wire [        SUR_HANDLE_W-1:0] p0_handle;
  wire                            clear_sub;
  wire [               KEY_W-1:0] retire_key;
  wire [               SET_W-1:0] retire_set0;
  wire [               SET_W-1:0] retire_set1;

  // Every stage and its next values. Each user takes only a few stages, and
  // synthesis drops the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              STAGES-1:0] cur_valid;
  wire [     STAGES*SUR_OP_W-1:0] cur_kind;
  wire [         STAGES*OP_W-1:0] cur_op;
  wire [              STAGES-1:0] cur_a_found;
  wire [ STAGES*SUR_HANDLE_W-1:0] cur_a_handle;
  wire [    STAGES*SUR_ORD_W-1:0] cur_rec;
  wire [       STAGES*PEND_W-1:0] cur_pend;
  wire [              STAGES-1:0] cur_dbe;
  wire [              STAGES-1:0] cur_sbe;
  wire [             ST_LAST-1:0] nxt_a_found;
  wire [ST_LAST*SUR_HANDLE_W-1:0] nxt_a_handle;
  wire [           ST_LAST*3-1:0] nxt_a_place;
  wire [      ST_LAST*2*WAYS-1:0] nxt_clear_ways;
  wire [             ST_LAST-1:0] nxt_b_found;
  wire [      ST_LAST*2*WAYS-1:0] nxt_taken;
  wire [   ST_LAST*SUR_ORD_W-1:0] nxt_rec;
  wire [      ST_LAST*PEND_W-1:0] nxt_pend;
  wire [             ST_LAST-1:0] nxt_dbe;
  wire [             ST_LAST-1:0] nxt_ev_taken;
  /* verilator lint_on UNUSEDSIGNAL */

  // index reads
  wire [                     1:0] idx_rd_en;
  wire [               SET_W-1:0] idx_rd_set0;
  wire [               SET_W-1:0] idx_rd_set1;
  wire [        2*WAYS*IDX_W-1:0] idx_rd_word;
  wire [              2*WAYS-1:0] idx_rd_single;
  wire [              2*WAYS-1:0] idx_rd_double;
  wire [              2*WAYS-1:0] idx_scrub_lap;
  wire [              2*WAYS-1:0] idx_err_valid;
  wire [              2*WAYS-1:0] idx_err_double;
  wire [           2*WAYS*16-1:0] idx_err_addr;
  wire [              2*WAYS-1:0] idx_err_scrub;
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

  // ---------------------------------------------------------------------
  // launch and index reads
  // ---------------------------------------------------------------------

  sur_wot_launch #(
      .ORDERS    (ORDERS),
      .INDEX_SETS(INDEX_SETS)
  ) u_launch (
      .op_valid_p0  (op_valid_p0),
      .op_kind_p0   (op_kind_p0),
      .op_session_p0(op_session_p0),
      .op_desc_p0   (op_desc_p0),
      .op_sets_p0   (op_sets_p0),
      .ctl_table_p0 (ctl_table_p0),
      .ctl_addr_p0  (ctl_addr_p0),
      .ctl_data_p0  (ctl_data_p0),
      .p1_valid     (cur_valid[1]),
      .p1_kind      (cur_kind[SUR_OP_W+:SUR_OP_W]),
      .p1_set0      (cur_op[OP_W+OP_SET0+:SET_W]),
      .p1_set1      (cur_op[OP_W+OP_SET1+:SET_W]),
      .p0_op        (p0_op),
      .p0_event     (p0_event),
      .p0_token_ok  (p0_token_ok),
      .p0_rec_addr  (p0_rec_addr),
      .p0_found     (p0_found),
      .p0_handle    (p0_handle),
      .clear_sub    (clear_sub),
      .retire_key   (retire_key),
      .retire_set0  (retire_set0),
      .retire_set1  (retire_set1),
      .idx_rd_en    (idx_rd_en),
      .idx_rd_set0  (idx_rd_set0),
      .idx_rd_set1  (idx_rd_set1)
  );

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
  // stages P0 to P10
  // ---------------------------------------------------------------------

  sur_wot_pipe #(
      .ORDERS    (ORDERS),
      .INDEX_SETS(INDEX_SETS)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid_p0    (op_valid_p0),
      .op_kind_p0     (op_kind_p0),
      .p0_op          (p0_op),
      .p0_event       (p0_event),
      .p0_token_ok    (p0_token_ok),
      .p0_rec_addr    (p0_rec_addr),
      .p0_found       (p0_found),
      .p0_handle      (p0_handle),
      .ctl_table_p0   (ctl_table_p0),
      .clear_sub      (clear_sub),
      .idx_rd_word    (idx_rd_word),
      .idx_rd_single  (idx_rd_single),
      .idx_rd_double  (idx_rd_double),
      .rec_rd_data    (rec_rd_data),
      .rec_rd_single  (rec_rd_single),
      .rec_rd_double  (rec_rd_double),
      .pend_rd_data   (pend_rd_data),
      .pend_rd_single (pend_rd_single),
      .pend_rd_double (pend_rd_double),
      .bus_idx_we     (bus_idx_we),
      .bus_idx_insert (bus_idx_insert),
      .bus_idx_sub    (bus_idx_sub),
      .bus_idx_way    (bus_idx_way),
      .bus_idx_ways   (bus_idx_ways),
      .bus_idx_clear  (bus_idx_clear),
      .bus_idx_set    (bus_idx_set),
      .bus_idx_key    (bus_idx_key),
      .bus_idx_handle (bus_idx_handle),
      .bus_rec_we     (bus_rec_we),
      .bus_rec_handle (bus_rec_handle),
      .bus_rec_data   (bus_rec_data),
      .bus_pend_we    (bus_pend_we),
      .bus_pend_handle(bus_pend_handle),
      .bus_pend_data  (bus_pend_data),
      .bus_take       (bus_take),
      .rec_rd_en      (rec_rd_en),
      .rec_rd_addr    (rec_rd_addr),
      .cur_valid      (cur_valid),
      .cur_kind       (cur_kind),
      .cur_op         (cur_op),
      .cur_a_found    (cur_a_found),
      .cur_a_handle   (cur_a_handle),
      .cur_rec        (cur_rec),
      .cur_pend       (cur_pend),
      .cur_dbe        (cur_dbe),
      .cur_sbe        (cur_sbe),
      .nxt_a_found    (nxt_a_found),
      .nxt_a_handle   (nxt_a_handle),
      .nxt_a_place    (nxt_a_place),
      .nxt_clear_ways (nxt_clear_ways),
      .nxt_b_found    (nxt_b_found),
      .nxt_taken      (nxt_taken),
      .nxt_rec        (nxt_rec),
      .nxt_pend       (nxt_pend),
      .nxt_dbe        (nxt_dbe),
      .nxt_ev_taken   (nxt_ev_taken)
  );

  // ---------------------------------------------------------------------
  // execution reports
  // ---------------------------------------------------------------------

  // event keys at P4
  localparam K = ST_EV_KEYS;
  wire [SUR_ORD_W-1:0] k_rec = cur_rec[K*SUR_ORD_W+:SUR_ORD_W];

  assign wot_ev_valid_p4   = cur_valid[K] & is_report(cur_kind[K*SUR_OP_W+:SUR_OP_W]) & cur_a_found[K];
  assign wot_ev_account_p4 = k_rec[SUR_ORD_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign wot_ev_symbol_p4  = k_rec[SUR_ORD_SYMBOL+:SUR_SYM_FIELD_W];
  assign wot_ev_sell_p4    = k_rec[SUR_ORD_SIDE];
  assign wot_ev_short_p4   = k_rec[SUR_ORD_SHORT];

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

  // ---------------------------------------------------------------------
  // checks at P9, decision at P10, commit at P11
  // ---------------------------------------------------------------------

  sur_wot_decide #(
      .ORDERS    (ORDERS),
      .INDEX_SETS(INDEX_SETS)
  ) u_decide (
      .clk               (clk),
      .rst_n             (rst_n),
      .cur_valid         (cur_valid),
      .cur_kind          (cur_kind),
      .cur_op            (cur_op),
      .cur_a_found       (cur_a_found),
      .cur_a_handle      (cur_a_handle),
      .cur_rec           (cur_rec),
      .cur_pend          (cur_pend),
      .cur_dbe           (cur_dbe),
      .cur_sbe           (cur_sbe),
      .nxt_a_found       (nxt_a_found),
      .nxt_a_handle      (nxt_a_handle),
      .nxt_a_place       (nxt_a_place),
      .nxt_clear_ways    (nxt_clear_ways),
      .nxt_b_found       (nxt_b_found),
      .nxt_taken         (nxt_taken),
      .nxt_rec           (nxt_rec),
      .nxt_pend          (nxt_pend),
      .nxt_dbe           (nxt_dbe),
      .nxt_ev_taken      (nxt_ev_taken),
      .ari_notional_p9   (ari_notional_p9),
      .ari_price_p9      (ari_price_p9),
      .vdt_commit_p11    (vdt_commit_p11),
      .ctl_table_p0      (ctl_table_p0),
      .ctl_addr_p0       (ctl_addr_p0),
      .retire_gen        (ctl_data_p0[SUR_ORD_GEN+:SUR_GEN_W]),
      .retire_key        (retire_key),
      .retire_set0       (retire_set0),
      .retire_set1       (retire_set1),
      .xid_hit_p9        (xid_hit_p9),
      .xid_dbe_p9        (xid_dbe_p9),
      .wot_ev_amount_p9  (wot_ev_amount_p9),
      .spare_valid       (spare_valid),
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
      .wot_ev_leaves_p9  (wot_ev_leaves_p9),
      .wot_ev_reserved_p9(wot_ev_reserved_p9),
      .wot_ev_close_p9   (wot_ev_close_p9),
      .wot_fail_p10      (wot_fail_p10),
      .wot_reason_p10    (wot_reason_p10),
      .wot_detail_p10    (wot_detail_p10),
      .wot_used_p10      (wot_used_p10),
      .wot_dbe_p10       (wot_dbe_p10),
      .wot_close_p10     (wot_close_p10),
      .wot_unmark_p10    (wot_unmark_p10),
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

  // flagged by the checker, not used by the unit
  /* verilator lint_off UNUSEDSIGNAL */
  wire ecc_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ecc_stall;

  sur_wot_ecc #(
      .ORDERS(ORDERS)
  ) u_ecc (
      .clk             (clk),
      .rst_n           (rst_n),
      .idx_err_valid   (idx_err_valid),
      .idx_err_double  (idx_err_double),
      .idx_err_addr    (idx_err_addr),
      .idx_err_scrub   (idx_err_scrub),
      .rec_err_valid   (rec_err_valid),
      .rec_err_double  (rec_err_double),
      .rec_err_addr    (rec_err_addr),
      .rec_err_scrub   (rec_err_scrub),
      .pend_err_valid  (pend_err_valid),
      .pend_err_double (pend_err_double),
      .pend_err_addr   (pend_err_addr),
      .pend_err_scrub  (pend_err_scrub),
      .xid_err_valid   (xid_ecc_valid),
      .xid_err_double  (xid_ecc_double),
      .xid_err_addr    (xid_ecc_addr),
      .xid_err_scrub   (xid_ecc_scrub),
      .alloc_err_valid (alloc_err_valid),
      .alloc_err_double(alloc_err_double),
      .alloc_err_addr  (alloc_err_addr),
      .alloc_err_scrub (alloc_err_scrub),
      .scrub_hold      (ecc_scrub_hold),
      .wot_ecc_valid   (wot_ecc_valid),
      .wot_ecc_double  (wot_ecc_double),
      .wot_ecc_table   (wot_ecc_table),
      .wot_ecc_addr    (wot_ecc_addr),
      .stall           (ecc_stall),
      .lost            (ecc_lost)
  );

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
