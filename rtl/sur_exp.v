// Exposure accumulators
//
// sur_exp keeps the open buy and sell notional, credit use and working orders
// of every account (sur_exp_acc) and the open quantities and net position of
// every account and symbol (sur_exp_pos). New orders and replaces are checked
// against their limits and reserve on commit. The checks of P9 come in two
// versions, with and without the operation one ahead, so the loop through
// sur_vdt at P10 is a two-way mux on vdt_commit_p11.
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
  ari_notional_p9,
  vdt_commit_p11,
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
  exp_ecc_addr
);

  parameter ACCOUNTS = 16384;
  parameter POS_SETS = 16384;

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
  input [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  input vdt_commit_p11;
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

  localparam AW = $clog2(ACCOUNTS);
  localparam SET_W = $clog2(POS_SETS);
  localparam KEY_W = SUR_SYM_W + SUR_ACCT_W;
  localparam CHUNKS = (KEY_W + SET_W - 1) / SET_W;
  localparam READ_STAGE = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam DATA_STAGE = SUR_P_FORWARD - 1;
  localparam [SUR_ACCT_FIELD_W:0] ACCOUNT_LIMIT = ACCOUNTS[SUR_ACCT_FIELD_W:0];

  // Error reports come out at P8. Of the writes the arbiter lets through
  // after a stall, those of the last three stages carry no new read.
  localparam ECC_SOURCES = 3;
  localparam ECC_DEPTH = 16;
  localparam ECC_LATE = SUR_TBL_LATE - (SUR_P_COMMIT - DATA_STAGE);

  // record from P0 to the read stage
  localparam T_ORDER = 0;
  localparam T_EXP_READ = 1;
  localparam T_POS_READ = 2;
  localparam T_ACCOUNT_OK = 3;
  localparam T_SYMBOL_OK = 4;
  localparam T_BUY = 5;
  localparam T_SELL = 6;
  localparam T_QTY = 7;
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
  localparam FLAG_W = 5;

  // set in sub-table 0: XOR of the SET_W-bit chunks of the key
  function [SET_W-1:0] fold;
    input [KEY_W-1:0] key;
    reg [CHUNKS*SET_W-1:0] padded;
    integer c;
    begin
      padded            = {CHUNKS * SET_W{1'b0}};
      padded[KEY_W-1:0] = key;
      fold              = {SET_W{1'b0}};
      for (c = 0; c < CHUNKS; c = c + 1) fold = fold ^ padded[c*SET_W+:SET_W];
    end
  endfunction

  // set in sub-table 1: chunk c rotated left by c mod SET_W before the XOR
  function [SET_W-1:0] rfold;
    input [KEY_W-1:0] key;
    reg [CHUNKS*SET_W-1:0] padded;
    reg [SET_W-1:0] rotated;
    integer c;
    integer b;
    integer turn;
    integer target;
    begin
      padded            = {CHUNKS * SET_W{1'b0}};
      padded[KEY_W-1:0] = key;
      rfold             = {SET_W{1'b0}};
      turn              = 0;
      for (c = 0; c < CHUNKS; c = c + 1) begin
        for (b = 0; b < SET_W; b = b + 1) begin
          target = b + turn;
          if (target >= SET_W) target = target - SET_W;
          rotated[target] = padded[c*SET_W+b];
        end
        rfold = rfold ^ rotated;
        turn  = turn + 1;
        if (turn == SET_W) turn = 0;
      end
    end
  endfunction

  integer                        i;

  // P0 decode
  wire                           order_p0;
  wire                           exp_read_p0;
  wire                           pos_read_p0;
  wire                           control_p0;
  wire    [SUR_ACCT_FIELD_W-1:0] account_field_p0;
  wire    [ SUR_SYM_FIELD_W-1:0] symbol_field_p0;
  wire    [                 7:0] side_p0;
  wire    [           KEY_W-1:0] key_p0;
  wire                           account_ok_p0;
  wire                           symbol_ok_p0;

  // pipeline
  reg     [           TOP_W-1:0] top_q               [             1:READ_STAGE];
  reg     [          FLAG_W-1:0] flag_q              [READ_STAGE+1:SUR_P_COMMIT];
  wire    [           TOP_W-1:0] read_rec;

  // submodule results
  wire    [    SUR_REASON_W-1:0] acc_own_reason_p9;
  wire    [    SUR_REASON_W-1:0] acc_chain_reason_p9;
  wire                           acc_double_p9;
  wire    [       SUR_EXP_W-1:0] acc_record_p11;
  wire                           acc_double_p11;
  wire                           acc_single_p11;
  wire                           acc_err_valid;
  wire    [              AW-1:0] acc_err_addr;
  wire                           acc_err_double;
  wire                           acc_stall;
  wire                           acc_init_done;
  wire    [    SUR_REASON_W-1:0] pos_own_reason_p9;
  wire    [    SUR_REASON_W-1:0] pos_chain_reason_p9;
  wire                           pos_double_p9;
  wire                           pos_found_p11;
  wire    [       SUR_POS_W-1:0] pos_record_p11;
  wire                           pos_double_p11;
  wire                           pos_single_p11;
  wire    [                 1:0] pos_err_valid;
  wire    [         2*SET_W-1:0] pos_err_addr;
  wire    [                 1:0] pos_err_double;
  wire                           pos_stall;
  wire                           pos_init_done;
  wire                           ecc_stall;

  // decision
  wire    [          FLAG_W-1:0] flags9;
  wire                           double9;
  wire    [    SUR_REASON_W-1:0] own_reason9;
  wire    [    SUR_REASON_W-1:0] chain_reason9;
  reg     [    SUR_REASON_W-1:0] own_reason10_q;
  reg     [    SUR_REASON_W-1:0] chain_reason10_q;
  reg                            own_fail10_q;
  reg                            chain_fail10_q;
  reg                            double10_q;

  // control results
  wire    [          FLAG_W-1:0] flags11;
  wire                           exp_read11;
  wire                           pos_read11;
  wire                           account_ok11;
  wire                           pos_ok11;

  // P0 decode
  assign order_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign exp_read_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_EXP_READ);
  assign pos_read_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_POS_READ);
  assign control_p0 = exp_read_p0 | pos_read_p0;

  assign account_field_p0 = control_p0 ? ctl_addr_p0[SUR_ACCT_FIELD_W-1:0]
                                       : op_desc_p0[SUR_D_ACCOUNT +: SUR_ACCT_FIELD_W];
  assign symbol_field_p0 = pos_read_p0 ? ctl_data_p0[SUR_SYM_FIELD_W-1:0] : op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W];
  assign side_p0 = op_desc_p0[SUR_D_SIDE+:8];
  assign key_p0 = {symbol_field_p0[SUR_SYM_W-1:0], account_field_p0[SUR_ACCT_W-1:0]};
  assign account_ok_p0 = {1'b0, account_field_p0} < ACCOUNT_LIMIT;
  assign symbol_ok_p0 = symbol_field_p0[SUR_SYM_FIELD_W-1:SUR_SYM_W] == {(SUR_SYM_FIELD_W - SUR_SYM_W) {1'b0}};

  // P0 to the read stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= READ_STAGE; i = i + 1) top_q[i] <= {TOP_W{1'b0}};
    end else begin
      top_q[1] <= {
        rfold(key_p0),
        fold(key_p0),
        key_p0,
        op_desc_p0[SUR_D_QTY+:SUR_QTY_W],
        side_p0 == SUR_SIDE_SELL,
        side_p0 == SUR_SIDE_BUY,
        symbol_ok_p0,
        account_ok_p0,
        pos_read_p0,
        exp_read_p0,
        order_p0
      };
      for (i = 2; i <= READ_STAGE; i = i + 1) top_q[i] <= top_q[i-1];
    end
  end

  // read stage to P11
  assign read_rec = top_q[READ_STAGE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = READ_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) flag_q[i] <= {FLAG_W{1'b0}};
    end else begin
      flag_q[READ_STAGE+1] <= {
        read_rec[T_SYMBOL_OK], read_rec[T_ACCOUNT_OK], read_rec[T_POS_READ], read_rec[T_EXP_READ], read_rec[T_ORDER]
      };
      for (i = READ_STAGE + 2; i <= SUR_P_COMMIT; i = i + 1) flag_q[i] <= flag_q[i-1];
    end
  end

  // account exposure
  sur_exp_acc #(
      .ACCOUNTS(ACCOUNTS)
  ) u_acc (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_valid     ((read_rec[T_ORDER] | read_rec[T_EXP_READ]) & read_rec[T_ACCOUNT_OK]),
      .read_reserve   (read_rec[T_ORDER] & read_rec[T_ACCOUNT_OK]),
      .read_account   (read_rec[T_KEY+:AW]),
      .read_buy       (read_rec[T_BUY]),
      .read_sell      (read_rec[T_SELL]),
      .group_p5       (map_group_p5),
      .max_buy_p5     (map_limits_p5[SUR_LIM_MAX_BUY+:SUR_NOTIONAL_W]),
      .max_sell_p5    (map_limits_p5[SUR_LIM_MAX_SELL+:SUR_NOTIONAL_W]),
      .credit_limit_p5(map_limits_p5[SUR_LIM_CREDIT+:SUR_NOTIONAL_W]),
      .max_working_p5 (map_limits_p5[SUR_LIM_MAX_WORKING+:SUR_COUNT_W]),
      .notional_p9    (ari_notional_p9),
      .commit_p11     (vdt_commit_p11),
      .own_reason_p9  (acc_own_reason_p9),
      .chain_reason_p9(acc_chain_reason_p9),
      .double_p9      (acc_double_p9),
      .record_p11     (acc_record_p11),
      .double_p11     (acc_double_p11),
      .single_p11     (acc_single_p11),
      .err_valid      (acc_err_valid),
      .err_addr       (acc_err_addr),
      .err_double     (acc_err_double),
      .stall_req      (acc_stall),
      .init_done      (acc_init_done)
  );

  // positions
  sur_exp_pos #(
      .POS_SETS(POS_SETS)
  ) u_pos (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_valid     ((read_rec[T_ORDER] | read_rec[T_POS_READ]) & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_reserve   (read_rec[T_ORDER] & read_rec[T_ACCOUNT_OK] & read_rec[T_SYMBOL_OK]),
      .read_key       (read_rec[T_KEY+:KEY_W]),
      .read_set0      (read_rec[T_SET0+:SET_W]),
      .read_set1      (read_rec[T_SET1+:SET_W]),
      .read_buy       (read_rec[T_BUY]),
      .read_sell      (read_rec[T_SELL]),
      .read_qty       (read_rec[T_QTY+:SUR_QTY_W]),
      .max_position_p5(map_limits_p5[SUR_LIM_MAX_POSITION+:SUR_POSITION_W]),
      .commit_p11     (vdt_commit_p11),
      .own_reason_p9  (pos_own_reason_p9),
      .chain_reason_p9(pos_chain_reason_p9),
      .double_p9      (pos_double_p9),
      .found_p11      (pos_found_p11),
      .record_p11     (pos_record_p11),
      .double_p11     (pos_double_p11),
      .single_p11     (pos_single_p11),
      .err_valid      (pos_err_valid),
      .err_addr       (pos_err_addr),
      .err_double     (pos_err_double),
      .stall_req      (pos_stall),
      .init_done      (pos_init_done)
  );

  // P9: lowest reason of each state
  assign flags9 = flag_q[9];
  assign double9 = acc_double_p9 | pos_double_p9;

  assign own_reason9 = !flags9[F_ORDER] ? SUR_RSN_NONE
                     : double9 ? SUR_RSN_ECC
                     : (acc_own_reason_p9 != SUR_RSN_NONE) ? acc_own_reason_p9
                     : pos_own_reason_p9;
  assign chain_reason9 = !flags9[F_ORDER] ? SUR_RSN_NONE
                       : double9 ? SUR_RSN_ECC
                       : (acc_chain_reason_p9 != SUR_RSN_NONE) ? acc_chain_reason_p9
                       : pos_chain_reason_p9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_reason10_q   <= SUR_RSN_NONE;
      chain_reason10_q <= SUR_RSN_NONE;
      own_fail10_q     <= 1'b0;
      chain_fail10_q   <= 1'b0;
      double10_q       <= 1'b0;
    end else begin
      own_reason10_q   <= own_reason9;
      chain_reason10_q <= chain_reason9;
      own_fail10_q     <= own_reason9 != SUR_RSN_NONE;
      chain_fail10_q   <= chain_reason9 != SUR_RSN_NONE;
      double10_q       <= flags9[F_ORDER] & double9;
    end
  end

  // P10: the decision loop through sur_vdt
  assign exp_fail_p10 = vdt_commit_p11 ? chain_fail10_q : own_fail10_q;
  assign exp_reason_p10 = vdt_commit_p11 ? chain_reason10_q : own_reason10_q;
  assign exp_dbe_p10 = double10_q;

  // P11: control reads
  assign flags11 = flag_q[SUR_P_COMMIT];
  assign exp_read11 = flags11[F_EXP_READ];
  assign pos_read11 = flags11[F_POS_READ];
  assign account_ok11 = flags11[F_ACCOUNT_OK];
  assign pos_ok11 = pos_read11 & account_ok11 & flags11[F_SYMBOL_OK];

  // A symbol of 2^14 or above has no entry and reads nothing.
  assign exp_ctl_done = exp_read11 | pos_read11;
  assign exp_ctl_rdata =
      (exp_read11 & account_ok11) ? {{(SUR_CTL_DATA_W - SUR_EXP_W){1'b0}}, acc_record_p11}
    : pos_ok11 ? {{(SUR_CTL_DATA_W - SUR_POS_W){1'b0}}, pos_record_p11}
    : {SUR_CTL_DATA_W{1'b0}};
  assign exp_ctl_status[0] = exp_read11 ? account_ok11 & acc_double_p11 : pos_ok11 & pos_double_p11;
  assign exp_ctl_status[1] = exp_read11 ? account_ok11 & acc_single_p11 : pos_ok11 & pos_single_p11;
  assign exp_ctl_status[2] = pos_read11 & account_ok11 & ~(pos_ok11 & pos_found_p11);
  assign exp_ctl_status[3] = ~account_ok11;

  // ECC reports: the exposure table at the account, then sub-tables 0 and 1
  // of the positions with the sub-table in bit 15 and the set below
  sur_exp_ecc #(
      .SOURCES(ECC_SOURCES),
      .DEPTH  (ECC_DEPTH),
      .LATE   (ECC_LATE)
  ) u_ecc (
      .clk(clk),
      .rst_n(rst_n),
      .source_valid({pos_err_valid, acc_err_valid}),
      .source_double({pos_err_double, acc_err_double}),
      .source_table({SUR_TID_POSITION, SUR_TID_POSITION, SUR_TID_EXPOSURE}),
      .source_addr({
        1'b1,
        {(15 - SET_W) {1'b0}},
        pos_err_addr[SET_W+:SET_W],
        {(16 - SET_W) {1'b0}},
        pos_err_addr[0+:SET_W],
        {(16 - AW) {1'b0}},
        acc_err_addr
      }),
      .report_valid(exp_ecc_valid),
      .report_double(exp_ecc_double),
      .report_table(exp_ecc_table),
      .report_addr(exp_ecc_addr),
      .stall_req(ecc_stall)
  );

  assign exp_stall     = acc_stall | pos_stall | ecc_stall;
  assign exp_init_done = acc_init_done & pos_init_done;

endmodule
