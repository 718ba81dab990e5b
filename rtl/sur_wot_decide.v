// Checks at P9, decision at P10 and commit at P11 of the working-order table
//
// sur_wot_view applies the operation at P10 to the view at P9 for both
// outcomes of the commit at P11, sur_wot_event checks execution reports and
// sur_wot_commit checks orders and table commands and drives the commit bus.
module sur_wot_decide #(
    parameter ORDERS     = 32768,
    parameter INDEX_SETS = 8192
) (
  clk,
  rst_n,
  cur_valid,
  cur_kind,
  cur_op,
  cur_a_found,
  cur_a_handle,
  cur_rec,
  cur_pend,
  cur_dbe,
  cur_sbe,
  nxt_a_found,
  nxt_a_handle,
  nxt_a_place,
  nxt_clear_ways,
  nxt_b_found,
  nxt_taken,
  nxt_rec,
  nxt_pend,
  nxt_dbe,
  nxt_ev_taken,
  ari_notional_p9,
  ari_price_p9,
  vdt_commit_p11,
  ctl_table_p0,
  ctl_addr_p0,
  retire_gen,
  retire_key,
  retire_set0,
  retire_set1,
  xid_hit_p9,
  xid_dbe_p9,
  wot_ev_amount_p9,
  spare_valid,
  spare_token,
  free_count,
  bus_idx_we,
  bus_idx_insert,
  bus_idx_sub,
  bus_idx_way,
  bus_idx_ways,
  bus_idx_clear,
  bus_idx_set,
  bus_idx_key,
  bus_idx_handle,
  bus_idx_word,
  bus_rec_we,
  bus_rec_handle,
  bus_rec_data,
  bus_pend_we,
  bus_pend_handle,
  bus_pend_data,
  bus_take,
  bus_give,
  bus_give_token,
  wot_token_p11,
  wot_orig_token_p11,
  wot_ev_leaves_p9,
  wot_ev_reserved_p9,
  wot_ev_close_p9,
  wot_fail_p10,
  wot_reason_p10,
  wot_detail_p10,
  wot_used_p10,
  wot_dbe_p10,
  wot_close_p10,
  wot_unmark_p10,
  wot_ctl_done,
  wot_ctl_rdata,
  wot_ctl_status
);

  `include "sur_defs.vh"
  `include "sur_wot_fields.vh"

  localparam FREE_W = $clog2(ORDERS + 1);

  input clk;
  input rst_n;
  // every stage, of which we use P9 to P11
  /* verilator lint_off UNUSEDSIGNAL */
  input [STAGES-1:0] cur_valid;
  input [STAGES*SUR_OP_W-1:0] cur_kind;
  input [STAGES*OP_W-1:0] cur_op;
  input [STAGES-1:0] cur_a_found;
  input [STAGES*SUR_HANDLE_W-1:0] cur_a_handle;
  input [STAGES*SUR_ORD_W-1:0] cur_rec;
  input [STAGES*PEND_W-1:0] cur_pend;
  input [STAGES-1:0] cur_dbe;
  input [STAGES-1:0] cur_sbe;
  input [ST_LAST-1:0] nxt_a_found;
  input [ST_LAST*SUR_HANDLE_W-1:0] nxt_a_handle;
  input [ST_LAST*3-1:0] nxt_a_place;
  input [ST_LAST*2*WAYS-1:0] nxt_clear_ways;
  input [ST_LAST-1:0] nxt_b_found;
  input [ST_LAST*2*WAYS-1:0] nxt_taken;
  input [ST_LAST*SUR_ORD_W-1:0] nxt_rec;
  input [ST_LAST*PEND_W-1:0] nxt_pend;
  input [ST_LAST-1:0] nxt_dbe;
  input [ST_LAST-1:0] nxt_ev_taken;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  input [SUR_PRICE_W-1:0] ari_price_p9;
  input vdt_commit_p11;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_GEN_W-1:0] retire_gen;
  input [KEY_W-1:0] retire_key;
  input [SET_W-1:0] retire_set0;
  input [SET_W-1:0] retire_set1;
  input [1:0] xid_hit_p9;
  input xid_dbe_p9;
  input [SUR_NOTIONAL_W-1:0] wot_ev_amount_p9;
  input spare_valid;
  input [SUR_TOKEN_W-1:0] spare_token;
  input [FREE_W-1:0] free_count;
  output bus_idx_we;
  output bus_idx_insert;
  output bus_idx_sub;
  output [1:0] bus_idx_way;
  output [WAYS-1:0] bus_idx_ways;
  output bus_idx_clear;
  output [SET_W-1:0] bus_idx_set;
  output [KEY_W-1:0] bus_idx_key;
  output [SUR_HANDLE_W-1:0] bus_idx_handle;
  output [IDX_W-1:0] bus_idx_word;
  output bus_rec_we;
  output [SUR_HANDLE_W-1:0] bus_rec_handle;
  output [SUR_ORD_W-1:0] bus_rec_data;
  output bus_pend_we;
  output [SUR_HANDLE_W-1:0] bus_pend_handle;
  output [PEND_W-1:0] bus_pend_data;
  output bus_take;
  output bus_give;
  output [SUR_TOKEN_W-1:0] bus_give_token;
  output [SUR_TOKEN_W-1:0] wot_token_p11;
  output [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  output [2*SUR_QTY_W-1:0] wot_ev_leaves_p9;
  output [2*SUR_NOTIONAL_W-1:0] wot_ev_reserved_p9;
  output [1:0] wot_ev_close_p9;
  output wot_fail_p10;
  output [SUR_REASON_W-1:0] wot_reason_p10;
  output [31:0] wot_detail_p10;
  output wot_used_p10;
  output wot_dbe_p10;
  output wot_close_p10;
  output wot_unmark_p10;
  output wot_ctl_done;
  output [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  output [3:0] wot_ctl_status;

  localparam C = ST_CHECK;
  localparam D = ST_DECIDE;
  localparam L = ST_LAST;

  wire [    SUR_OP_W-1:0] c_kind = cur_kind[C*SUR_OP_W+:SUR_OP_W];
  wire [        OP_W-1:0] c_op = cur_op[C*OP_W+:OP_W];
  wire [   SUR_ORD_W-1:0] c_rec = nxt_rec[C*SUR_ORD_W+:SUR_ORD_W];
  wire                    c_found_a = nxt_a_found[C];
  wire                    c_live = (c_rec[SUR_ORD_STATE+:SUR_STATE_W] != SUR_ST_FREE);
  wire [    SUR_OP_W-1:0] d_kind = cur_kind[D*SUR_OP_W+:SUR_OP_W];
  wire [       SET_W-1:0] d_set0 = cur_op[D*OP_W+OP_SET0+:SET_W];
  wire [       SET_W-1:0] d_set1 = cur_op[D*OP_W+OP_SET1+:SET_W];
  wire [    SUR_OP_W-1:0] l_kind = cur_kind[L*SUR_OP_W+:SUR_OP_W];
  wire [        OP_W-1:0] l_op = cur_op[L*OP_W+:OP_W];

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
  wire [SUR_HANDLE_W-1:0] c_handle;
  wire [      PEND_W-1:0] c_pend;
  wire                    c_report;
  wire [             1:0] d_v_close;
  wire [             1:0] d_v_rec_we;
  wire [ 2*SUR_ORD_W-1:0] d_v_rec;
  wire [             1:0] d_v_pend_clear;
  wire [ 2*SUR_ORD_W-1:0] a_rec;
  wire [    2*PEND_W-1:0] a_pend;
  wire [             1:0] a_taken;

  assign c_handle = nxt_a_handle[C*SUR_HANDLE_W+:SUR_HANDLE_W];
  assign c_pend   = nxt_pend[C*PEND_W+:PEND_W];
  assign c_report = cur_valid[C] & is_report(c_kind);

  sur_wot_view #(
      .ORDERS(ORDERS)
  ) u_view (
      .c_kind         (c_kind),
      .c_qty          (c_op[OP_EV_QTY+:SUR_QTY_W]),
      .c_leaves       (c_op[OP_EV_LEAVES+:SUR_QTY_W]),
      .c_rec          (c_rec),
      .c_taken        (nxt_ev_taken[C]),
      .c_read_handle  (cur_a_handle[C*SUR_HANDLE_W+:SUR_HANDLE_W]),
      .c_read_leaves  (cur_rec[C*SUR_ORD_W+SUR_ORD_LEAVES+:SUR_QTY_W]),
      .d_valid        (cur_valid[D]),
      .d_kind         (d_kind),
      .d_handle       (nxt_a_handle[D*SUR_HANDLE_W+:SUR_HANDLE_W]),
      .d_event        (d_event),
      .d_v_rec_we     (d_v_rec_we),
      .d_v_rec        (d_v_rec),
      .d_v_pend_clear (d_v_pend_clear),
      .l_valid        (cur_valid[L]),
      .vdt_commit_p11 (vdt_commit_p11),
      .spare_valid    (spare_valid),
      .spare_token    (spare_token),
      .bus_give_token (bus_give_token),
      .bus_rec_we     (bus_rec_we),
      .bus_rec_handle (bus_rec_handle),
      .bus_rec_leaves (bus_rec_data[SUR_ORD_LEAVES+:SUR_QTY_W]),
      .ctl_addr_p0    (ctl_addr_p0),
      .retire_gen     (retire_gen),
      .c_handle       (c_handle),
      .c_pend         (c_pend),
      .c_report       (c_report),
      .a_rec          (a_rec),
      .a_pend         (a_pend),
      .a_taken        (a_taken),
      .wot_ev_close_p9(wot_ev_close_p9)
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
      .c_short           (c_op[OP_SHORT]),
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
      .d_key_a           (cur_op[D*OP_W+OP_KEY_A+:KEY_W]),
      .d_key_b           (cur_op[D*OP_W+OP_KEY_B+:KEY_W]),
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
      .l_short           (l_op[OP_SHORT]),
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
      .retire_gen        (retire_gen),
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


endmodule
