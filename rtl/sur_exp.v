// Exposure accumulators
//
// sur_exp keeps the open buy and sell notional, credit use and working orders
// of every account (sur_exp_acc) and the open quantities and net position of
// every account and symbol (sur_exp_pos). New orders and replaces are checked
// against their limits and reserve on commit, and execution reports release
// and fill from the figures sur_wot hands over at P9. The results of P9 come
// in two versions, with and without the operation one ahead, so the loop
// through sur_vdt at P10 is a two-way mux on vdt_commit_p11. The EXPOSURE and
// POSITION table writes and the LOCATE command run down the same pipeline and
// write at P11.
module sur_exp (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_desc_p0,
  ctl_addr_p0,
  ctl_data_p0,
  map_group_p5,
  map_limits_p5,
  map_long_sale_p5,
  ari_notional_p9,
  wot_ev_valid_p4,
  wot_ev_account_p4,
  wot_ev_symbol_p4,
  wot_ev_sell_p4,
  wot_ev_short_p4,
  wot_ev_close_p9,
  wot_ev_leaves_p9,
  wot_ev_reserved_p9,
  wot_ev_amount_p9,
  vdt_commit_p11,
  csr_scrub_en,
  exp_fail_p10,
  exp_reason_p10,
  exp_dbe_p10,
  exp_stall,
  exp_init_done,
  exp_ctl_done,
  exp_ctl_rdata,
  exp_ctl_status,
  exp_ecc_valid,
  exp_ecc_double,
  exp_ecc_table,
  exp_ecc_addr,
  exp_scrub_lap
);

  parameter ACCOUNTS = 16384;
  parameter POS_SETS = 16384;
  parameter SYMBOLS = 16384;

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  // Of the descriptor we use side, account, symbol and quantity, of the
  // control data the symbol word, and of the limit record the limits we check.
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  input [SUR_GROUP_W-1:0] map_group_p5;
  input [SUR_LIM_W-1:0] map_limits_p5;
  /* verilator lint_on UNUSEDSIGNAL */
  input map_long_sale_p5;
  input [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  input wot_ev_valid_p4;
  input [SUR_ACCT_FIELD_W-1:0] wot_ev_account_p4;
  input [SUR_SYM_FIELD_W-1:0] wot_ev_symbol_p4;
  input wot_ev_sell_p4;
  input wot_ev_short_p4;
  input [1:0] wot_ev_close_p9;
  input [2*SUR_QTY_W-1:0] wot_ev_leaves_p9;
  input [2*SUR_NOTIONAL_W-1:0] wot_ev_reserved_p9;
  input [SUR_NOTIONAL_W-1:0] wot_ev_amount_p9;
  input vdt_commit_p11;
  input csr_scrub_en;
  output exp_fail_p10;
  output [SUR_REASON_W-1:0] exp_reason_p10;
  output exp_dbe_p10;
  output exp_stall;
  output exp_init_done;
  output exp_ctl_done;
  output [SUR_CTL_DATA_W-1:0] exp_ctl_rdata;
  output [3:0] exp_ctl_status;
  output exp_ecc_valid;
  output exp_ecc_double;
  output [SUR_TID_W-1:0] exp_ecc_table;
  output [15:0] exp_ecc_addr;
  output exp_scrub_lap;

  localparam AW = $clog2(ACCOUNTS);
  localparam SET_W = $clog2(POS_SETS);
  localparam KEY_W = SUR_SYM_W + SUR_ACCT_W;
  localparam READ_STAGE = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam [SUR_ACCT_FIELD_W:0] ACCOUNT_LIMIT = ACCOUNTS[SUR_ACCT_FIELD_W:0];
  localparam [SUR_SYM_FIELD_W:0] SYMBOL_LIMIT = SYMBOLS[SUR_SYM_FIELD_W:0];

  // report queue: the exposure table and the two position sub-tables
  localparam ECC_SOURCES = 3;
  localparam ECC_STALL_LEVEL = 4;
  localparam ECC_SCRUB_LEVEL = 2;
  localparam ECC_DEPTH = 1 << $clog2(
      ECC_STALL_LEVEL + ECC_SOURCES * (SUR_TBL_LATE + 1) + ECC_SCRUB_LEVEL + 2 * ECC_SOURCES
  );

  // record from P0 to the read stage
  localparam T_ORDER = 0;
  localparam T_EXP_READ = 1;
  localparam T_POS_READ = 2;
  localparam T_ACCOUNT_OK = 3;
  localparam T_SYMBOL_OK = 4;
  localparam T_BUY = 5;
  localparam T_SELL = 6;
  localparam T_REPORT = 7;
  localparam T_EFFECT = 8;
  localparam T_FILL = 9;
  localparam T_SET = 10;
  localparam T_EXP_WRITE = 11;
  localparam T_POS_WRITE = 12;
  localparam T_SHORT = 13;
  localparam T_LOCATE = 14;
  localparam T_QTY = 15;
  localparam T_KEY = T_QTY + SUR_QTY_W;
  localparam T_SET0 = T_KEY + KEY_W;
  localparam T_SET1 = T_SET0 + SET_W;
  localparam TOP_W = T_SET1 + SET_W;

  // flags from the read stage to P11
  localparam F_ORDER = 0;
  localparam F_EXP_READ = 1;
  localparam F_POS_READ = 2;
  localparam F_ACCOUNT_OK = 3;
  localparam F_SYMBOL_OK = 4;
  localparam F_REPORT = 5;
  localparam F_EXP_WRITE = 6;
  localparam F_POS_WRITE = 7;
  localparam F_LOCATE = 8;
  localparam FLAG_W = 9;

  integer                            i;

  // P0 decode
  wire                               order_p0;
  wire                               exp_read_p0;
  wire                               pos_read_p0;
  wire                               exp_write_p0;
  wire                               pos_write_p0;
  wire                               locate_p0;
  wire                               control_p0;
  wire    [    SUR_ACCT_FIELD_W-1:0] account_field_p0;
  wire    [     SUR_SYM_FIELD_W-1:0] symbol_field_p0;
  wire    [                     7:0] side_p0;
  wire    [               KEY_W-1:0] key_p0;
  wire    [               SET_W-1:0] set0_p0;
  wire    [               SET_W-1:0] set1_p0;
  wire                               account_ok_p0;
  wire                               symbol_ok_p0;
  wire                               report_p0;
  wire                               effect_p0;
  wire                               fill_p0;
  wire                               set_p0;
  wire    [           SUR_QTY_W-1:0] qty_p0;

  // event keys at P4
  wire    [               TOP_W-1:0] top_p4;
  wire                               event_p4;
  wire                               report_p4;
  wire    [               KEY_W-1:0] event_key_p4;
  wire    [               SET_W-1:0] event_set0_p4;
  wire    [               SET_W-1:0] event_set1_p4;
  reg     [               TOP_W-1:0] next_p5;

  // credit product of a fill
  reg     [         SUR_PRICE_W-1:0] price_p1_q;
  wire    [       SUR_PRODUCT_W-1:0] product_p4;
  reg     [      SUR_NOTIONAL_W-1:0] credit_q            [                      5:9];
  reg                                credit_high_q       [                      5:9];

  // pipeline
  reg     [               TOP_W-1:0] top_q               [             1:READ_STAGE];
  reg     [              FLAG_W-1:0] flag_q              [READ_STAGE+1:SUR_P_COMMIT];
  wire    [               TOP_W-1:0] read_rec;

  // submodule results
  wire    [        SUR_REASON_W-1:0] acc_own_reason_p9;
  wire    [        SUR_REASON_W-1:0] acc_chain_reason_p9;
  wire                               acc_own_double_p9;
  wire                               acc_chain_double_p9;
  wire    [           SUR_EXP_W-1:0] acc_record_p11;
  wire                               acc_double_p11;
  wire                               acc_single_p11;
  wire                               acc_err_valid;
  wire    [                  AW-1:0] acc_err_addr;
  wire                               acc_err_double;
  wire                               acc_err_scrub;
  wire                               acc_scrub_lap;
  wire                               acc_stall;
  wire                               acc_init_done;
  wire    [        SUR_REASON_W-1:0] pos_own_reason_p9;
  wire    [        SUR_REASON_W-1:0] pos_chain_reason_p9;
  wire                               pos_own_double_p9;
  wire                               pos_chain_double_p9;
  wire                               pos_found_p11;
  wire                               pos_missing_p11;
  wire                               pos_write_p11;
  wire    [           SUR_POS_W-1:0] pos_record_p11;
  wire                               pos_double_p11;
  wire                               pos_single_p11;
  wire    [                     1:0] pos_err_valid;
  wire    [             2*SET_W-1:0] pos_err_addr;
  wire    [                     1:0] pos_err_double;
  wire    [                     1:0] pos_err_scrub;
  wire    [                     1:0] pos_scrub_lap;
  wire                               pos_stall;
  wire                               pos_init_done;

  // report queue and scrub passes
  wire    [         ECC_SOURCES-1:0] ecc_found;
  wire    [         ECC_SOURCES-1:0] ecc_op;
  wire    [         ECC_SOURCES-1:0] ecc_scrub;
  wire    [ECC_SOURCES*SUR_ER_W-1:0] ecc_entries;
  wire    [            SUR_ER_W-1:0] ecc_out;
  wire                               ecc_hold;
  wire                               ecc_stall;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               ecc_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         ECC_SOURCES-1:0] lap_now;
  wire                               unused_all_seen;

  // decision
  wire    [              FLAG_W-1:0] flags9;
  wire                               own_double9;
  wire                               chain_double9;
  wire    [        SUR_REASON_W-1:0] own_reason9;
  wire    [        SUR_REASON_W-1:0] chain_reason9;
  reg     [        SUR_REASON_W-1:0] own_reason10_q;
  reg     [        SUR_REASON_W-1:0] chain_reason10_q;
  reg                                own_fail10_q;
  reg                                chain_fail10_q;
  reg                                own_double10_q;
  reg                                chain_double10_q;

  // control results
  wire    [              FLAG_W-1:0] flags11;
  wire                               exp_read11;
  wire                               pos_read11;
  wire                               exp_write11;
  wire                               pos_write11;
  wire                               locate11;
  wire                               account_ok11;
  wire                               symbol_ok11;
  wire                               pos_ok11;

  // P0 decode
  assign order_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign fill_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_EV_FILL);
  assign set_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_EV_REPL_SET);
  assign effect_p0 = fill_p0 | set_p0 | (op_valid_p0 & ((op_kind_p0 == SUR_OP_EV_CANCEL_ACK)
                                                      | (op_kind_p0 == SUR_OP_EV_REPL_CLOSE)
                                                      | (op_kind_p0 == SUR_OP_EV_REPL_REJECT)
                                                      | (op_kind_p0 == SUR_OP_EV_EXCH_REJECT)
                                                      | (op_kind_p0 == SUR_OP_EV_UNSOL_CANCEL)));
  assign report_p0 = effect_p0 | (op_valid_p0 & ((op_kind_p0 == SUR_OP_EV_ACK) | (op_kind_p0 == SUR_OP_EV_CANCEL_REJ)));
  assign exp_read_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_EXP_READ);
  assign pos_read_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_POS_READ);
  assign exp_write_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_EXP_WRITE);
  assign pos_write_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_POS_WRITE);
  assign locate_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_LOCATE);
  assign control_p0 = exp_read_p0 | pos_read_p0 | exp_write_p0 | pos_write_p0 | locate_p0;

  assign account_field_p0 = control_p0 ? ctl_addr_p0[SUR_ACCT_FIELD_W-1:0]
                                       : op_desc_p0[SUR_D_ACCOUNT +: SUR_ACCT_FIELD_W];
  assign symbol_field_p0 = pos_read_p0 ? ctl_data_p0[SUR_SYM_FIELD_W-1:0]
                         : (pos_write_p0 | locate_p0) ? ctl_data_p0[SUR_PW_SYMBOL+:SUR_SYM_FIELD_W]
                         : op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W];
  assign side_p0 = op_desc_p0[SUR_D_SIDE+:8];
  assign key_p0 = {symbol_field_p0[SUR_SYM_W-1:0], account_field_p0[SUR_ACCT_W-1:0]};

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_order (
      .key (key_p0),
      .set0(set0_p0),
      .set1(set1_p0)
  );
  assign account_ok_p0 = {1'b0, account_field_p0} < ACCOUNT_LIMIT;
  assign symbol_ok_p0 = {1'b0, symbol_field_p0} < SYMBOL_LIMIT;

  // An event carries the fill quantity, or for the others the new leaves.
  assign qty_p0 = fill_p0 ? op_desc_p0[SUR_E_FILL_QTY+:SUR_QTY_W]
                : report_p0 ? op_desc_p0[SUR_E_LEAVES+:SUR_QTY_W]
                : op_desc_p0[SUR_D_QTY+:SUR_QTY_W];

  // An execution report learns its keys from its record at P4. Its flags
  // are ANDed with the key valid first, so that nothing from sur_wot reaches
  // an order's stage record.
  assign top_p4 = top_q[SUR_P_EV_KEYS];
  assign event_p4 = top_p4[T_REPORT];
  assign report_p4 = event_p4 & wot_ev_valid_p4;
  assign event_key_p4 = {wot_ev_symbol_p4[SUR_SYM_W-1:0], wot_ev_account_p4[SUR_ACCT_W-1:0]};

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_event (
      .key (event_key_p4),
      .set0(event_set0_p4),
      .set1(event_set1_p4)
  );

  always @* begin
    next_p5 = top_p4;
    if (event_p4) begin
      next_p5[T_REPORT]      = report_p4;
      next_p5[T_EFFECT]      = report_p4 & top_p4[T_EFFECT];
      next_p5[T_FILL]        = report_p4 & top_p4[T_FILL];
      next_p5[T_SET]         = report_p4 & top_p4[T_SET];
      next_p5[T_BUY]         = ~wot_ev_sell_p4;
      next_p5[T_SELL]        = wot_ev_sell_p4;
      next_p5[T_SHORT]       = wot_ev_short_p4;
      next_p5[T_ACCOUNT_OK]  = {1'b0, wot_ev_account_p4} < ACCOUNT_LIMIT;
      next_p5[T_SYMBOL_OK]   = {1'b0, wot_ev_symbol_p4} < SYMBOL_LIMIT;
      next_p5[T_KEY+:KEY_W]  = event_key_p4;
      next_p5[T_SET0+:SET_W] = event_set0_p4;
      next_p5[T_SET1+:SET_W] = event_set1_p4;
    end
  end

  // P0 to the read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= READ_STAGE; i = i + 1) top_q[i] <= {TOP_W{1'b0}};
    end else begin
      top_q[1] <= {
        set1_p0,
        set0_p0,
        key_p0,
        qty_p0,
        locate_p0,
        order_p0 & (side_p0 == SUR_SIDE_SHORT),
        pos_write_p0,
        exp_write_p0,
        set_p0,
        fill_p0,
        effect_p0,
        report_p0,
        (side_p0 == SUR_SIDE_SELL) | (side_p0 == SUR_SIDE_SHORT),
        side_p0 == SUR_SIDE_BUY,
        symbol_ok_p0,
        account_ok_p0,
        pos_read_p0,
        exp_read_p0,
        order_p0
      };
      for (i = 2; i <= SUR_P_EV_KEYS; i = i + 1) top_q[i] <= top_q[i-1];
      top_q[SUR_P_EV_KEYS+1] <= next_p5;
      for (i = SUR_P_EV_KEYS + 2; i <= READ_STAGE; i = i + 1) top_q[i] <= top_q[i-1];
    end
  end

  // Credit use of a fill grows by q * p, started at P1 from the beat. The
  // ingress checks keep both positive, so the signed product is exact.
  always @(posedge clk) begin
    price_p1_q <= op_desc_p0[SUR_E_PRICE+:SUR_PRICE_W];
  end

  sur_mul #(
      .A_W(SUR_PRICE_W),
      .B_W(SUR_QTY_W),
      .P_W(SUR_PRODUCT_W)
  ) u_credit_mul (
      .clk    (clk),
      .a      (price_p1_q),
      .b      (top_q[1][T_QTY+:SUR_QTY_W]),
      .addend ({SUR_PRODUCT_W{1'b0}}),
      .product(product_p4)
  );

  always @(posedge clk) begin
    credit_q[5]      <= product_p4[SUR_NOTIONAL_W-1:0];
    credit_high_q[5] <= |product_p4[SUR_PRODUCT_W-1:SUR_NOTIONAL_W];
    for (i = 6; i <= 9; i = i + 1) begin
      credit_q[i]      <= credit_q[i-1];
      credit_high_q[i] <= credit_high_q[i-1];
    end
  end

  // read stage to P11
  assign read_rec = top_q[READ_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = READ_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) flag_q[i] <= {FLAG_W{1'b0}};
    end else begin
      flag_q[READ_STAGE+1] <= {
        read_rec[T_LOCATE],
        read_rec[T_POS_WRITE],
        read_rec[T_EXP_WRITE],
        read_rec[T_REPORT],
        read_rec[T_SYMBOL_OK],
        read_rec[T_ACCOUNT_OK],
        read_rec[T_POS_READ],
        read_rec[T_EXP_READ],
        read_rec[T_ORDER]
      };
      for (i = READ_STAGE + 2; i <= SUR_P_COMMIT; i = i + 1) flag_q[i] <= flag_q[i-1];
    end
  end

  // account exposure
  sur_exp_acc #(
      .ACCOUNTS(ACCOUNTS)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid     ((read_rec[T_ORDER] | read_rec[T_EXP_READ] | read_rec[T_EXP_WRITE] | read_rec[T_REPORT])
                       & read_rec[T_ACCOUNT_OK]),
      .read_reserve(read_rec[T_ORDER] & read_rec[T_ACCOUNT_OK]),
      .read_event(read_rec[T_EFFECT] & read_rec[T_ACCOUNT_OK]),
      .read_fill(read_rec[T_FILL]),
      .read_set(read_rec[T_SET]),
      .read_account(read_rec[T_KEY+:AW]),
      .read_buy(read_rec[T_BUY]),
      .read_sell(read_rec[T_SELL]),
      .read_write(read_rec[T_EXP_WRITE] & read_rec[T_ACCOUNT_OK]),
      .write_data(ctl_data_p0[SUR_EXP_W-1:0]),
      .group_p5(map_group_p5),
      .max_buy_p5(map_limits_p5[SUR_LIM_MAX_BUY+:SUR_NOTIONAL_W]),
      .max_sell_p5(map_limits_p5[SUR_LIM_MAX_SELL+:SUR_NOTIONAL_W]),
      .credit_limit_p5(map_limits_p5[SUR_LIM_CREDIT+:SUR_NOTIONAL_W]),
      .max_working_p5(map_limits_p5[SUR_LIM_MAX_WORKING+:SUR_COUNT_W]),
      .notional_p9(ari_notional_p9),
      .close_p9(wot_ev_close_p9),
      .reserved_p9(wot_ev_reserved_p9),
      .amount_p9(wot_ev_amount_p9),
      .credit_p9(credit_q[9]),
      .credit_high_p9(credit_high_q[9]),
      .commit_p11(vdt_commit_p11),
      .own_reason_p9(acc_own_reason_p9),
      .chain_reason_p9(acc_chain_reason_p9),
      .own_double_p9(acc_own_double_p9),
      .chain_double_p9(acc_chain_double_p9),
      .record_p11(acc_record_p11),
      .double_p11(acc_double_p11),
      .single_p11(acc_single_p11),
      .scrub_en(csr_scrub_en),
      .scrub_hold(ecc_hold),
      .scrub_lap(acc_scrub_lap),
      .err_valid(acc_err_valid),
      .err_addr(acc_err_addr),
      .err_double(acc_err_double),
      .err_scrub(acc_err_scrub),
      .stall_req(acc_stall),
      .init_done(acc_init_done)
  );

  // positions
  sur_exp_pos #(
      .POS_SETS(POS_SETS)
  ) u_pos (
      .clk(clk),
      .rst_n(rst_n),
      .read_valid((read_rec[T_ORDER] | read_rec[T_POS_READ] | read_rec[T_POS_WRITE] | read_rec[T_LOCATE]
                   | read_rec[T_REPORT]) & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_reserve(read_rec[T_ORDER] & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_event(read_rec[T_EFFECT] & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_fill(read_rec[T_FILL]),
      .read_set(read_rec[T_SET]),
      .read_key(read_rec[T_KEY+:KEY_W]),
      .read_set0(read_rec[T_SET0+:SET_W]),
      .read_set1(read_rec[T_SET1+:SET_W]),
      .read_buy(read_rec[T_BUY]),
      .read_sell(read_rec[T_SELL]),
      .read_short(read_rec[T_SHORT]),
      .read_qty(read_rec[T_QTY+:SUR_QTY_W]),
      .read_write(read_rec[T_POS_WRITE] & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_locate(read_rec[T_LOCATE] & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .write_data(ctl_data_p0[SUR_POS_W-1:0]),
      .locate_delta(ctl_data_p0[SUR_LC_DELTA+:SUR_LOCATE_W]),
      .max_position_p5(map_limits_p5[SUR_LIM_MAX_POSITION+:SUR_POSITION_W]),
      .long_sale_p5(map_long_sale_p5),
      .close_p9(wot_ev_close_p9),
      .leaves_p9(wot_ev_leaves_p9),
      .commit_p11(vdt_commit_p11),
      .own_reason_p9(pos_own_reason_p9),
      .chain_reason_p9(pos_chain_reason_p9),
      .own_double_p9(pos_own_double_p9),
      .chain_double_p9(pos_chain_double_p9),
      .found_p11(pos_found_p11),
      .missing_p11(pos_missing_p11),
      .write_p11(pos_write_p11),
      .record_p11(pos_record_p11),
      .double_p11(pos_double_p11),
      .single_p11(pos_single_p11),
      .scrub_en(csr_scrub_en),
      .scrub_hold(ecc_hold),
      .scrub_lap(pos_scrub_lap),
      .err_valid(pos_err_valid),
      .err_addr(pos_err_addr),
      .err_double(pos_err_double),
      .err_scrub(pos_err_scrub),
      .stall_req(pos_stall),
      .init_done(pos_init_done)
  );

  // P9: lowest reason of each state. An event fails nothing here, and its
  // double-bit errors go to sur_vdt and sur_map on exp_dbe_p10 alone. In
  // the chained state a write of the operation one ahead can replace a word
  // that read with a double-bit error.
  assign flags9 = flag_q[9];
  assign own_double9 = acc_own_double_p9 | pos_own_double_p9;
  assign chain_double9 = acc_chain_double_p9 | pos_chain_double_p9;

  assign own_reason9 = !flags9[F_ORDER] ? SUR_RSN_NONE
                     : own_double9 ? SUR_RSN_ECC
                     : (acc_own_reason_p9 != SUR_RSN_NONE) ? acc_own_reason_p9
                     : pos_own_reason_p9;
  assign chain_reason9 = !flags9[F_ORDER] ? SUR_RSN_NONE
                       : chain_double9 ? SUR_RSN_ECC
                       : (acc_chain_reason_p9 != SUR_RSN_NONE) ? acc_chain_reason_p9
                       : pos_chain_reason_p9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_reason10_q   <= SUR_RSN_NONE;
      chain_reason10_q <= SUR_RSN_NONE;
      own_fail10_q     <= 1'b0;
      chain_fail10_q   <= 1'b0;
      own_double10_q   <= 1'b0;
      chain_double10_q <= 1'b0;
    end else begin
      own_reason10_q   <= own_reason9;
      chain_reason10_q <= chain_reason9;
      own_fail10_q     <= own_reason9 != SUR_RSN_NONE;
      chain_fail10_q   <= chain_reason9 != SUR_RSN_NONE;
      own_double10_q   <= (flags9[F_ORDER] | flags9[F_REPORT]) & own_double9;
      chain_double10_q <= (flags9[F_ORDER] | flags9[F_REPORT]) & chain_double9;
    end
  end

  // P10: the decision loop through sur_vdt
  assign exp_fail_p10 = vdt_commit_p11 ? chain_fail10_q : own_fail10_q;
  assign exp_reason_p10 = vdt_commit_p11 ? chain_reason10_q : own_reason10_q;
  assign exp_dbe_p10 = vdt_commit_p11 ? chain_double10_q : own_double10_q;

  // P11: table commands
  assign flags11 = flag_q[SUR_P_COMMIT];
  assign exp_read11 = flags11[F_EXP_READ];
  assign pos_read11 = flags11[F_POS_READ];
  assign exp_write11 = flags11[F_EXP_WRITE];
  assign pos_write11 = flags11[F_POS_WRITE];
  assign locate11 = flags11[F_LOCATE];
  assign account_ok11 = flags11[F_ACCOUNT_OK];
  assign symbol_ok11 = flags11[F_SYMBOL_OK];
  assign pos_ok11 = (pos_read11 | pos_write11 | locate11) & account_ok11 & symbol_ok11;

  // A read of a symbol at or above SYMBOLS finds no entry, and a write or
  // LOCATE there is refused. A LOCATE that finds neither the pair nor room
  // ends NOT_FOUND, but one that stops at a double-bit error ends DOUBLE alone.
  assign exp_ctl_done = exp_read11 | pos_read11 | exp_write11 | pos_write11 | locate11;
  assign exp_ctl_rdata =
      (exp_read11 & account_ok11) ? {{(SUR_CTL_DATA_W - SUR_EXP_W){1'b0}}, acc_record_p11}
    : (pos_read11 & pos_ok11) ? {{(SUR_CTL_DATA_W - SUR_POS_W){1'b0}}, pos_record_p11}
    : {SUR_CTL_DATA_W{1'b0}};
  assign exp_ctl_status[0] = (exp_read11 | exp_write11) ? account_ok11 & acc_double_p11 : pos_ok11 & pos_double_p11;
  assign exp_ctl_status[1] = (exp_read11 | exp_write11) ? account_ok11 & acc_single_p11 : pos_ok11 & pos_single_p11;
  assign exp_ctl_status[2] = (pos_read11 & account_ok11 & ~(pos_ok11 & pos_found_p11))
                           | (pos_write11 & pos_ok11 & ~pos_write_p11)
                           | (locate11 & pos_ok11 & pos_missing_p11);
  assign exp_ctl_status[3] = ~account_ok11 | ((pos_write11 | locate11) & ~symbol_ok11);

  // ECC reports: the exposure table at the account, then sub-tables 0 and 1
  // of the positions with the sub-table in bit 15 and the set below. Every
  // operation read of these tables is of a word the operation uses.
  assign ecc_found = {pos_err_valid, acc_err_valid};
  assign ecc_scrub = ecc_found & {pos_err_scrub, acc_err_scrub};
  assign ecc_op = ecc_found & ~{pos_err_scrub, acc_err_scrub};
  assign ecc_entries = {
    1'b1,
    {(15 - SET_W) {1'b0}},
    pos_err_addr[SET_W+:SET_W],
    SUR_TID_POSITION,
    pos_err_double[1],
    {(16 - SET_W) {1'b0}},
    pos_err_addr[0+:SET_W],
    SUR_TID_POSITION,
    pos_err_double[0],
    {(16 - AW) {1'b0}},
    acc_err_addr,
    SUR_TID_EXPOSURE,
    acc_err_double
  };

  sur_ecc_q #(
      .SOURCES    (ECC_SOURCES),
      .SCRUBS     (ECC_SOURCES),
      .DEPTH      (ECC_DEPTH),
      .STALL_LEVEL(ECC_STALL_LEVEL),
      .SCRUB_LEVEL(ECC_SCRUB_LEVEL)
  ) u_ecc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ecc_op),
      .push_data (ecc_entries),
      .scrub_push(ecc_scrub),
      .scrub_data(ecc_entries),
      .scrub_hold(ecc_hold),
      .out_valid (exp_ecc_valid),
      .out_data  (ecc_out),
      .stall     (ecc_stall),
      .lost      (ecc_lost)
  );

  assign exp_ecc_double = ecc_out[SUR_ER_DOUBLE];
  assign exp_ecc_table  = ecc_out[SUR_ER_TABLE+:SUR_TID_W];
  assign exp_ecc_addr   = ecc_out[SUR_ER_ADDR+:16];

  // scrub pass: every table has ended a walk since the last pulse
  assign lap_now        = {pos_scrub_lap, acc_scrub_lap};

  sur_lap_join #(
      .WIDTH(ECC_SOURCES)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  (lap_now),
      .all_seen(unused_all_seen),
      .lap_out (exp_scrub_lap)
  );
  assign exp_stall     = acc_stall | pos_stall | ecc_stall;
  assign exp_init_done = acc_init_done & pos_init_done;

endmodule
