// Throttles, repeated orders and kill switches
//
// sur_thr decides the kill, throttle and repeat reasons of every new order and
// replace. The refill counter and the session buckets are flops, and each
// account keeps its bucket and the fingerprint of its last accepted order in
// one BUCKET word of a sur_tbl, read at P5 and written at P11. Orders are at
// least two cycles apart, so at P9 only the order two ahead can still change
// the state an order sees. We work out the checks with and without its write
// and pick by its final reason, which is a register at P11. A BUCKET clear
// writes the word's reset value at P11, and the orders up to two behind it
// take that value in place of their read.
module sur_thr #(
    parameter ACCOUNTS = 16384
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_session_p0,
  op_desc_p0,
  op_time_p0,
  ctl_table_p0,
  ctl_addr_p0,
  time_ns,
  evt_init_done,
  csr_global_kill,
  csr_session_kill,
  csr_thr_interval,
  csr_thr_interval_we,
  csr_thr_sess,
  csr_thr_acct,
  csr_repeat_ns,
  map_account_kill_p3,
  csr_scrub_en,
  vdt_commit_p11,
  vdt_reason_p11,
  thr_fail_p10,
  thr_reason_p10,
  thr_dbe_p10,
  thr_stall,
  thr_init_done,
  thr_ecc_valid,
  thr_ecc_double,
  thr_ecc_table,
  thr_ecc_addr,
  thr_ctl_done,
  thr_ctl_status,
  thr_scrub_lap
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  // Of the descriptor we use side, order type, account, symbol, quantity and
  // price.
  /* verilator lint_off UNUSEDSIGNAL */
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_TIME_W-1:0] op_time_p0;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_TIME_W-1:0] time_ns;
  input evt_init_done;
  input csr_global_kill;
  input [SUR_SESSIONS-1:0] csr_session_kill;
  input [SUR_BUCKET_W-1:0] csr_thr_interval;
  input csr_thr_interval_we;
  input [SUR_BUCKET_W-1:0] csr_thr_sess;
  input [SUR_BUCKET_W-1:0] csr_thr_acct;
  input [SUR_TIME_W-1:0] csr_repeat_ns;
  input map_account_kill_p3;
  input csr_scrub_en;
  input vdt_commit_p11;
  input [SUR_REASON_W-1:0] vdt_reason_p11;
  output thr_fail_p10;
  output [SUR_REASON_W-1:0] thr_reason_p10;
  output thr_dbe_p10;
  output thr_stall;
  output thr_init_done;
  output thr_ecc_valid;
  output thr_ecc_double;
  output [SUR_TID_W-1:0] thr_ecc_table;
  output [15:0] thr_ecc_addr;
  output thr_ctl_done;
  output [3:0] thr_ctl_status;
  output thr_scrub_lap;

  localparam AW = $clog2(ACCOUNTS);
  localparam READ_STAGE = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam DATA_STAGE = SUR_P_FORWARD - 1;
  localparam CHECK_STAGE = SUR_P_FORWARD;
  localparam HISTORY = SUR_TBL_RD_LAT;
  localparam [SUR_ACCT_FIELD_W:0] ACCOUNT_LIMIT = ACCOUNTS[SUR_ACCT_FIELD_W:0];
  localparam CHECK_W = 8 * ((SUR_BK_W + 63) / 64);

  // BUCKET word: the bucket {mark, deficit} below the fingerprint {time, key}
  localparam BUCKET_PART_W = SUR_BK_SYMBOL;
  localparam KEY_W = SUR_BK_TIME - SUR_BK_SYMBOL;
  localparam PRINT_W = SUR_BK_W - SUR_BK_SYMBOL;
  localparam KEY_QTY = SUR_BK_QTY - SUR_BK_SYMBOL;
  localparam CW = SUR_BUCKET_W;
  localparam TAKE_CASES = 8;

  // report queue: one table
  localparam ECC_STALL_LEVEL = 4;
  localparam ECC_SCRUB_LEVEL = 2;
  localparam ECC_DEPTH = 1 << $clog2(ECC_STALL_LEVEL + (SUR_TBL_LATE + 1) + ECC_SCRUB_LEVEL + 2);

  // stage record from P0 to P11
  localparam R_ORDER = 0;
  localparam R_ACCOUNT_OK = 1;
  localparam R_KILL_GLOBAL = 2;
  localparam R_KILL_SESSION = 3;
  localparam R_CLEAR = 4;
  localparam R_SESSION = 5;
  localparam R_ACCOUNT = R_SESSION + SUR_SESSION_W;
  localparam R_COUNT = R_ACCOUNT + AW;
  localparam R_TIME = R_COUNT + CW;
  localparam R_KEY = R_TIME + SUR_TIME_W;
  localparam REC_W = R_KEY + KEY_W;

  // Deficit after the refill since the mark, and whether a token is left:
  // {token, deficit}
  function [CW:0] level_of;
    input [BUCKET_PART_W-1:0] bucket;
    input [CW-1:0] count;
    input [CW-1:0] depth;
    reg [CW-1:0] gained;
    reg [CW-1:0] deficit;
    begin
      gained = count - bucket[SUR_BK_MARK+:CW];
      if (bucket[SUR_BK_DEFICIT+:CW] > gained) deficit = bucket[SUR_BK_DEFICIT+:CW] - gained;
      else deficit = {CW{1'b0}};
      level_of = {deficit < depth, deficit};
    end
  endfunction

  // An empty fingerprint has quantity 0 and never matches.
  function repeats;
    input [PRINT_W-1:0] print;
    input [KEY_W-1:0] key;
    input [SUR_TIME_W-1:0] launch;
    input [SUR_TIME_W-1:0] window;
    reg [SUR_TIME_W-1:0] age;
    begin
      age     = launch - print[KEY_W+:SUR_TIME_W];
      repeats = (print[KEY_QTY+:SUR_QTY_W] != {SUR_QTY_W{1'b0}}) & (print[KEY_W-1:0] == key) & (age < window);
    end
  endfunction

  function [SUR_REASON_W-1:0] reason_of;
    input order;
    input double;
    input kill_global;
    input kill_session;
    input kill_account;
    input session_empty;
    input account_empty;
    input repeated;
    begin
      if (!order) reason_of = SUR_RSN_NONE;
      else if (double) reason_of = SUR_RSN_ECC;
      else if (kill_global) reason_of = SUR_RSN_KILL_GLOBAL;
      else if (kill_session) reason_of = SUR_RSN_KILL_SESSION;
      else if (kill_account) reason_of = SUR_RSN_KILL_ACCOUNT;
      else if (session_empty) reason_of = SUR_RSN_THROTTLE_SESS;
      else if (account_empty) reason_of = SUR_RSN_THROTTLE_ACCT;
      else if (repeated) reason_of = SUR_RSN_REPEAT;
      else reason_of = SUR_RSN_NONE;
    end
  endfunction

  integer                               i;

  // P0 decode
  wire                                  order_p0;
  wire                                  clear_p0;
  wire    [       SUR_ACCT_FIELD_W-1:0] account_field_p0;
  wire                                  account_ok_p0;
  wire                                  market_p0;
  wire    [                  KEY_W-1:0] key_p0;

  // refill counter
  reg                                   running_q;
  reg     [                     CW-1:0] count_q;
  reg     [             SUR_TIME_W-1:0] time_q;
  reg     [             SUR_TIME_W-1:0] next_q;
  wire    [             SUR_TIME_W-1:0] interval;
  wire    [             SUR_TIME_W-1:0] overdue;
  wire                                  init_rise;
  wire                                  refill;

  // pipeline
  reg     [                  REC_W-1:0] rec_q                 [  1:SUR_P_COMMIT];
  reg     [              CHECK_STAGE:4] kill_account_q;

  // session buckets
  reg     [          BUCKET_PART_W-1:0] session_q             [0:SUR_SESSIONS-1];

  // table ports
  wire                                  table_rd_en;
  wire                                  table_rd_valid;
  wire    [               SUR_BK_W-1:0] table_rd_data;
  wire                                  unused_rd_single;
  wire                                  table_rd_double;
  wire                                  table_wr_en;
  wire    [                     AW-1:0] table_wr_addr;
  wire    [               SUR_BK_W-1:0] table_wr_data;
  wire                                  table_err_valid;
  wire    [                     AW-1:0] table_err_addr;
  wire                                  table_err_double;
  wire    [                CHECK_W-1:0] unused_err_syndrome;
  wire                                  table_scrub_lap;
  wire                                  table_err_scrub;
  wire                                  unused_scrub_valid;
  wire    [                     AW-1:0] unused_scrub_addr;
  wire                                  unused_scrub_single;
  wire                                  unused_scrub_double;
  wire    [                CHECK_W-1:0] unused_scrub_syndrome;

  // writes after the read, for the P8 merge
  reg                                   hist_valid_q          [     0:HISTORY-1];
  reg     [                     AW-1:0] hist_account_q        [     0:HISTORY-1];
  reg     [               SUR_BK_W-1:0] hist_word_q           [     0:HISTORY-1];

  // a BUCKET clear one or two ahead of the operation at P8 and at P9
  reg                                   clear_ahead8_q;
  reg                                   clear_ahead9_q;

  // P7 checks against the write at P11 one cycle later
  wire    [                     CW-1:0] count7;
  wire    [                  KEY_W-1:0] key7;
  wire    [             SUR_TIME_W-1:0] time7;
  reg     [                       CW:0] write_taken_level8_q;
  reg     [                       CW:0] write_base_level8_q;
  reg                                   write_taken_repeat8_q;
  reg                                   write_base_repeat8_q;
  reg     [                       CW:0] written_session8_q;

  // P8
  wire    [                  REC_W-1:0] rec8;
  wire    [                     CW-1:0] count8;
  wire    [                  KEY_W-1:0] key8;
  wire    [             SUR_TIME_W-1:0] time8;
  wire    [          SUR_SESSION_W-1:0] session8;
  reg     [               SUR_BK_W-1:0] merged8;
  reg                                   forwarded8;
  reg     [                       CW:0] merged_level8;
  reg                                   merged_repeat8;
  wire    [                       CW:0] read_level8;
  wire                                  read_repeat8;
  wire    [                       CW:0] hist_level8           [     0:HISTORY-1];
  wire                                  hist_repeat8          [     0:HISTORY-1];
  wire    [                       CW:0] base_level8;
  wire                                  base_repeat8;
  wire    [                       CW:0] taken_level8;
  wire                                  taken_repeat8;
  wire                                  session_write8;
  wire    [                       CW:0] stored_session8;
  wire    [                       CW:0] own_session8;
  wire    [                       CW:0] chain_session8;

  // P9
  reg     [               SUR_BK_W-1:0] merged9_q;
  reg                                   double9_q;
  reg                                   session_match9_q;
  reg                                   account_match9_q;
  reg     [                       CW:0] merged_level9_q;
  reg                                   merged_repeat9_q;
  reg     [                       CW:0] base_level9_q;
  reg                                   base_repeat9_q;
  reg     [                       CW:0] taken_level9_q;
  reg                                   taken_repeat9_q;
  reg     [                       CW:0] own_session9_q;
  reg     [                       CW:0] chain_session9_q;
  reg                                   session_on9_q;
  reg                                   account_on9_q;
  wire    [                  REC_W-1:0] rec9;
  wire                                  order9;
  wire                                  session_ahead9;
  wire                                  account_ahead9;
  wire    [          BUCKET_PART_W-1:0] taken_bucket11;
  wire    [                     CW-1:0] session_deficit9;
  wire    [          BUCKET_PART_W-1:0] account_bucket9;
  wire    [                PRINT_W-1:0] account_print9;
  wire    [                     CW-1:0] account_deficit9;
  wire                                  double9;
  wire    [TAKE_CASES*SUR_REASON_W-1:0] reason_case9;
  wire    [             TAKE_CASES-1:0] fail_case9;
  wire    [                        2:0] take_case9;
  wire    [           SUR_REASON_W-1:0] reason9;
  wire                                  fail9;

  // P10
  reg                                   fail10_q;
  reg     [           SUR_REASON_W-1:0] reason10_q;
  reg                                   double10_q;
  reg                                   session_on10_q;
  reg                                   account_on10_q;
  reg     [                     CW-1:0] session_deficit10_q;
  reg     [                     CW-1:0] account_deficit10_q;
  reg     [               SUR_BK_W-1:0] base10_q;

  // P11
  reg                                   session_ready11_q;
  reg                                   account_ready11_q;
  reg                                   print_ready11_q;
  reg     [                     CW-1:0] session_deficit11_q;
  reg     [                     CW-1:0] account_deficit11_q;
  reg     [               SUR_BK_W-1:0] base11_q;
  wire    [          SUR_SESSION_W-1:0] session11;
  wire    [                     CW-1:0] count11;
  wire    [                PRINT_W-1:0] print11;
  wire                                  session_take11;
  wire                                  account_take11;
  wire                                  print_take11;
  wire                                  clear11;

  // report queue and scrub pass
  wire    [               SUR_ER_W-1:0] ecc_entry;
  wire    [               SUR_ER_W-1:0] ecc_out;
  wire                                  ecc_hold;
  wire                                  ecc_stall;
  wire                                  table_stall;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                  ecc_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                                   scrub_lap_q;

  // P0 decode
  assign order_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign clear_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_BUCKET);
  assign account_field_p0 = clear_p0 ? ctl_addr_p0[SUR_ACCT_FIELD_W-1:0] : op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign account_ok_p0 = {1'b0, account_field_p0} < ACCOUNT_LIMIT;
  assign market_p0 = op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET;
  assign key_p0 = {
    market_p0 ? {SUR_PRICE_W{1'b0}} : op_desc_p0[SUR_D_PRICE+:SUR_PRICE_W],
    op_desc_p0[SUR_D_QTY+:SUR_QTY_W],
    op_desc_p0[SUR_D_SIDE+:8] == SUR_SIDE_SELL,
    op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_W]
  };

  // Refill counter. The time_ns port carries a large input delay, so we
  // register it first and the refill runs one cycle behind it. Setting N in a
  // cycle leaves no refill due in it, since time_q - N is then minus the
  // interval.
  assign interval = {{(SUR_TIME_W - CW) {1'b0}}, csr_thr_interval};
  assign overdue = time_q - next_q;
  assign init_rise = evt_init_done & ~running_q;
  assign refill = running_q & (csr_thr_interval != {CW{1'b0}}) & ~overdue[SUR_TIME_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= {SUR_TIME_W{1'b0}};
    end else begin
      time_q <= time_ns;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= {CW{1'b0}};
      next_q    <= {SUR_TIME_W{1'b0}};
    end else begin
      running_q <= evt_init_done;
      if (init_rise) begin
        count_q <= {CW{1'b0}};
        next_q  <= time_q + interval;
      end else if (csr_thr_interval_we) begin
        next_q <= time_q + interval;
      end else if (refill) begin
        count_q <= count_q + 1'b1;
        next_q  <= next_q + interval;
      end
    end
  end

  // stage records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= {REC_W{1'b0}};
      kill_account_q <= {(CHECK_STAGE - 3) {1'b0}};
    end else begin
      rec_q[1] <= {
        key_p0,
        op_time_p0,
        count_q,
        account_field_p0[AW-1:0],
        op_session_p0,
        clear_p0,
        csr_session_kill[op_session_p0],
        csr_global_kill,
        account_ok_p0,
        order_p0
      };
      for (i = 2; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= rec_q[i-1];
      kill_account_q <= {kill_account_q[CHECK_STAGE-1:4], map_account_kill_p3};
    end
  end

  // BUCKET table
  assign table_rd_en = rec_q[READ_STAGE][R_ORDER] & rec_q[READ_STAGE][R_ACCOUNT_OK];

  sur_tbl #(
      .DEPTH      (ACCOUNTS),
      .DATA_W     (SUR_BK_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (table_rd_en),
      .rd_addr          (rec_q[READ_STAGE][R_ACCOUNT+:AW]),
      .rd_valid         (table_rd_valid),
      .rd_data          (table_rd_data),
      .rd_single        (unused_rd_single),
      .rd_double        (table_rd_double),
      .wr_en            (table_wr_en),
      .wr_addr          (table_wr_addr),
      .wr_data          (table_wr_data),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (ecc_hold),
      .scrub_lap        (table_scrub_lap),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .err_valid        (table_err_valid),
      .err_addr         (table_err_addr),
      .err_double       (table_err_double),
      .err_syndrome     (unused_err_syndrome),
      .err_scrub        (table_err_scrub),
      .stall_req        (table_stall),
      .init_done        (thr_init_done)
  );

  // A clear at P9 or P10 when we are at P8 comes after every write the merge
  // sees, so we take the reset word instead of the merged one. The merged
  // word is replaced at P8, but the bucket level and repeat flag only at P9,
  // after their registers, to keep the clear off the repeat-window and
  // bucket-level paths into P9.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_ahead8_q <= 1'b0;
      clear_ahead9_q <= 1'b0;
    end else begin
      clear_ahead8_q <= (rec_q[DATA_STAGE-1][R_ACCOUNT+:AW] == rec_q[DATA_STAGE][R_ACCOUNT+:AW])
                      & rec_q[DATA_STAGE][R_CLEAR] & rec_q[DATA_STAGE][R_ACCOUNT_OK]
                      | (rec_q[DATA_STAGE-1][R_ACCOUNT+:AW] == rec_q[DATA_STAGE+1][R_ACCOUNT+:AW])
                      & rec_q[DATA_STAGE+1][R_CLEAR] & rec_q[DATA_STAGE+1][R_ACCOUNT_OK];
      clear_ahead9_q <= clear_ahead8_q;
    end
  end

  // P7. The order at P10 writes at P11 while we merge at P8. We check its
  // words here, because the merge picks them with the final reason, which
  // arrives late, and the subtracts must not follow that pick.
  assign count7 = rec_q[DATA_STAGE-1][R_COUNT+:CW];
  assign key7   = rec_q[DATA_STAGE-1][R_KEY+:KEY_W];
  assign time7  = rec_q[DATA_STAGE-1][R_TIME+:SUR_TIME_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_taken_level8_q  <= {(CW + 1) {1'b0}};
      write_base_level8_q   <= {(CW + 1) {1'b0}};
      write_taken_repeat8_q <= 1'b0;
      write_base_repeat8_q  <= 1'b0;
      written_session8_q    <= {(CW + 1) {1'b0}};
    end else begin
      write_taken_level8_q <= level_of({rec_q[10][R_COUNT+:CW], account_deficit10_q + 1'b1}, count7, csr_thr_acct);
      write_base_level8_q <= level_of(base10_q[BUCKET_PART_W-1:0], count7, csr_thr_acct);
      write_taken_repeat8_q <= repeats(
          {rec_q[10][R_TIME+:SUR_TIME_W], rec_q[10][R_KEY+:KEY_W]}, key7, time7, csr_repeat_ns
      );
      write_base_repeat8_q <= repeats(base10_q[SUR_BK_W-1:BUCKET_PART_W], key7, time7, csr_repeat_ns);
      written_session8_q <= level_of({rec_q[10][R_COUNT+:CW], session_deficit10_q + 1'b1}, count7, csr_thr_sess);
    end
  end
  // P8 merge, newest write last
  assign rec8     = rec_q[DATA_STAGE];
  assign count8   = rec8[R_COUNT+:CW];
  assign key8     = rec8[R_KEY+:KEY_W];
  assign time8    = rec8[R_TIME+:SUR_TIME_W];
  assign session8 = rec8[R_SESSION+:SUR_SESSION_W];

  always @* begin
    merged8    = table_rd_data;
    forwarded8 = 1'b0;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_valid_q[i] && hist_account_q[i] == rec8[R_ACCOUNT+:AW]) begin
        merged8    = hist_word_q[i];
        forwarded8 = 1'b1;
      end
    end
    if (table_wr_en && table_wr_addr == rec8[R_ACCOUNT+:AW]) begin
      merged8    = table_wr_data;
      forwarded8 = 1'b1;
    end
    if (clear_ahead8_q) begin
      merged8    = {SUR_BK_W{1'b0}};
      forwarded8 = 1'b1;
    end
  end

  // P8 bucket levels and fingerprint matches. We check every word the merge
  // can pick and pick among the results with the same selects, so that P9
  // only chooses among registered flags. The depths and REPEAT_NS are read a
  // cycle earlier than at P9, which the register write rules allow.
  assign read_level8  = level_of(table_rd_data[BUCKET_PART_W-1:0], count8, csr_thr_acct);
  assign read_repeat8 = repeats(table_rd_data[SUR_BK_W-1:BUCKET_PART_W], key8, time8, csr_repeat_ns);

  genvar h;
  generate
    for (h = 0; h < HISTORY; h = h + 1) begin : gen_hist_check
      assign hist_level8[h]  = level_of(hist_word_q[h][BUCKET_PART_W-1:0], count8, csr_thr_acct);
      assign hist_repeat8[h] = repeats(hist_word_q[h][SUR_BK_W-1:BUCKET_PART_W], key8, time8, csr_repeat_ns);
    end
  endgenerate


  always @* begin
    merged_level8  = read_level8;
    merged_repeat8 = read_repeat8;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_valid_q[i] && hist_account_q[i] == rec8[R_ACCOUNT+:AW]) begin
        merged_level8  = hist_level8[i];
        merged_repeat8 = hist_repeat8[i];
      end
    end
    if (table_wr_en && table_wr_addr == rec8[R_ACCOUNT+:AW]) begin
      merged_level8  = account_take11 ? write_taken_level8_q : write_base_level8_q;
      merged_repeat8 = print_take11 ? write_taken_repeat8_q : write_base_repeat8_q;
    end
  end

  // The order two ahead is at P10 now: its base and the bucket it would take
  assign base_level8 = level_of(base10_q[BUCKET_PART_W-1:0], count8, csr_thr_acct);
  assign base_repeat8 = repeats(base10_q[SUR_BK_W-1:BUCKET_PART_W], key8, time8, csr_repeat_ns);
  assign taken_level8 = level_of({rec_q[10][R_COUNT+:CW], account_deficit10_q + 1'b1}, count8, csr_thr_acct);
  assign taken_repeat8 = repeats({rec_q[10][R_TIME+:SUR_TIME_W], rec_q[10][R_KEY+:KEY_W]}, key8, time8, csr_repeat_ns);

  // Session buckets. The order at P11 can still write our session this cycle.
  assign session_write8 = session_take11 & (session11 == session8);
  assign stored_session8 = level_of(session_q[session8], count8, csr_thr_sess);
  assign own_session8 = session_write8 ? written_session8_q : stored_session8;
  assign chain_session8 = level_of({rec_q[10][R_COUNT+:CW], session_deficit10_q + 1'b1}, count8, csr_thr_sess);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged9_q        <= {SUR_BK_W{1'b0}};
      double9_q        <= 1'b0;
      session_match9_q <= 1'b0;
      account_match9_q <= 1'b0;
      merged_level9_q  <= {(CW + 1) {1'b0}};
      merged_repeat9_q <= 1'b0;
      base_level9_q    <= {(CW + 1) {1'b0}};
      base_repeat9_q   <= 1'b0;
      taken_level9_q   <= {(CW + 1) {1'b0}};
      taken_repeat9_q  <= 1'b0;
      own_session9_q   <= {(CW + 1) {1'b0}};
      chain_session9_q <= {(CW + 1) {1'b0}};
      session_on9_q    <= 1'b0;
      account_on9_q    <= 1'b0;
    end else begin
      merged9_q <= merged8;
      double9_q <= rec8[R_ORDER] & rec8[R_ACCOUNT_OK] & table_rd_valid & table_rd_double & ~forwarded8;
      session_match9_q <= rec_q[10][R_ORDER] & (rec_q[10][R_SESSION+:SUR_SESSION_W] == rec8[R_SESSION+:SUR_SESSION_W]);
      account_match9_q <= rec_q[10][R_ORDER] & rec_q[10][R_ACCOUNT_OK]
                        & (rec_q[10][R_ACCOUNT+:AW] == rec8[R_ACCOUNT+:AW]) & ~clear_ahead8_q;
      merged_level9_q <= merged_level8;
      merged_repeat9_q <= merged_repeat8;
      base_level9_q <= base_level8;
      base_repeat9_q <= base_repeat8;
      taken_level9_q <= taken_level8;
      taken_repeat9_q <= taken_repeat8;
      own_session9_q <= own_session8;
      chain_session9_q <= chain_session8;
      session_on9_q <= csr_thr_sess != {CW{1'b0}};
      account_on9_q <= csr_thr_acct != {CW{1'b0}};
    end
  end

  // P9. The order two ahead is at P11 and its final reason is known, so we
  // evaluate the state with and without its write and pick at the end.
  assign rec9 = rec_q[CHECK_STAGE];
  assign order9 = rec9[R_ORDER];

  assign session_ahead9 = session_match9_q & session_take11;
  assign account_ahead9 = account_match9_q & table_wr_en;
  assign taken_bucket11 = {count11, account_deficit11_q + 1'b1};

  assign session_deficit9 = session_ahead9 ? chain_session9_q[CW-1:0] : own_session9_q[CW-1:0];

  // The word as the order two ahead leaves it: its new bucket or fingerprint
  // where it takes them, its own base elsewhere, or our merged read when it
  // does not write this account.
  assign account_deficit9 = !account_ahead9 ? (clear_ahead9_q ? {CW{1'b0}} : merged_level9_q[CW-1:0])
                          : account_take11 ? taken_level9_q[CW-1:0]
                          : base_level9_q[CW-1:0];
  assign account_bucket9 = !account_ahead9 ? merged9_q[BUCKET_PART_W-1:0]
                         : account_take11 ? taken_bucket11
                         : base11_q[BUCKET_PART_W-1:0];
  assign account_print9 = !account_ahead9 ? merged9_q[SUR_BK_W-1:BUCKET_PART_W]
                        : print_take11 ? print11
                        : base11_q[SUR_BK_W-1:BUCKET_PART_W];
  assign double9 = double9_q & ~account_ahead9;

  // One reason for each outcome {session, account, fingerprint} of the order
  // two ahead, picked by its takes. The final-reason compare then sits in
  // front of a mux only.
  genvar v;
  generate
    for (v = 0; v < TAKE_CASES; v = v + 1) begin : gen_case
      wire session_ahead = session_match9_q & (((v / 4) % 2) == 1);
      wire account_ahead = account_match9_q & ((v % 4) != 0);
      wire session_token = session_ahead ? chain_session9_q[CW] : own_session9_q[CW];
      wire              account_token = !account_ahead ? merged_level9_q[CW] | clear_ahead9_q
                                      : (((v / 2) % 2) == 1) ? taken_level9_q[CW] : base_level9_q[CW];
      wire repeated = !account_ahead ? merged_repeat9_q & ~clear_ahead9_q
                    : ((v % 2) == 1) ? taken_repeat9_q : base_repeat9_q;
      wire [SUR_REASON_W-1:0] reason;

      assign reason = reason_of(
          order9,
          double9_q & ~account_ahead,
          rec9[R_KILL_GLOBAL],
          rec9[R_KILL_SESSION],
          kill_account_q[CHECK_STAGE],
          session_on9_q & ~session_token,
          rec9[R_ACCOUNT_OK] & account_on9_q & ~account_token,
          rec9[R_ACCOUNT_OK] & repeated
      );
      assign reason_case9[v*SUR_REASON_W+:SUR_REASON_W] = reason;
      assign fail_case9[v] = reason != SUR_RSN_NONE;
    end
  endgenerate

  assign take_case9 = {session_take11, account_take11, print_take11};
  assign reason9    = reason_case9[take_case9*SUR_REASON_W+:SUR_REASON_W];
  assign fail9      = fail_case9[take_case9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail10_q            <= 1'b0;
      reason10_q          <= SUR_RSN_NONE;
      double10_q          <= 1'b0;
      session_on10_q      <= 1'b0;
      account_on10_q      <= 1'b0;
      session_deficit10_q <= {CW{1'b0}};
      account_deficit10_q <= {CW{1'b0}};
      base10_q            <= {SUR_BK_W{1'b0}};
    end else begin
      fail10_q            <= fail9;
      reason10_q          <= reason9;
      double10_q          <= order9 & double9;
      session_on10_q      <= session_on9_q;
      account_on10_q      <= account_on9_q;
      session_deficit10_q <= session_deficit9;
      account_deficit10_q <= account_deficit9;
      base10_q            <= rec9[R_CLEAR] ? {SUR_BK_W{1'b0}} : {account_print9, account_bucket9};
    end
  end

  assign thr_fail_p10   = fail10_q;
  assign thr_reason_p10 = reason10_q;
  assign thr_dbe_p10    = double10_q;

  // P11 carries the deficits of P10, and the tokens are taken by the final
  // reason. An order with no token failed at or below THROTTLE_ACCT, so it
  // takes none.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_ready11_q   <= 1'b0;
      account_ready11_q   <= 1'b0;
      print_ready11_q     <= 1'b0;
      session_deficit11_q <= {CW{1'b0}};
      account_deficit11_q <= {CW{1'b0}};
      base11_q            <= {SUR_BK_W{1'b0}};
    end else begin
      session_ready11_q   <= rec_q[10][R_ORDER] & session_on10_q;
      account_ready11_q   <= rec_q[10][R_ORDER] & rec_q[10][R_ACCOUNT_OK] & account_on10_q;
      print_ready11_q     <= rec_q[10][R_ORDER] & rec_q[10][R_ACCOUNT_OK];
      session_deficit11_q <= session_deficit10_q;
      account_deficit11_q <= account_deficit10_q;
      base11_q            <= base10_q;
    end
  end

  assign session11 = rec_q[SUR_P_COMMIT][R_SESSION+:SUR_SESSION_W];
  assign count11 = rec_q[SUR_P_COMMIT][R_COUNT+:CW];
  assign print11 = {rec_q[SUR_P_COMMIT][R_TIME+:SUR_TIME_W], rec_q[SUR_P_COMMIT][R_KEY+:KEY_W]};

  // The table's enables come from these flags and one compare on the final
  // reason, which keeps the bank enables a few gates from registers.
  assign session_take11 = session_ready11_q
                        & ((vdt_reason_p11 == SUR_RSN_NONE) | (vdt_reason_p11 > SUR_RSN_THROTTLE_SESS));
  assign account_take11 = account_ready11_q
                        & ((vdt_reason_p11 == SUR_RSN_NONE) | (vdt_reason_p11 > SUR_RSN_THROTTLE_ACCT));
  assign print_take11 = print_ready11_q & vdt_commit_p11;

  assign clear11 = rec_q[SUR_P_COMMIT][R_CLEAR] & rec_q[SUR_P_COMMIT][R_ACCOUNT_OK];
  assign table_wr_en = account_take11 | print_take11 | clear11;
  assign table_wr_addr = rec_q[SUR_P_COMMIT][R_ACCOUNT+:AW];
  assign table_wr_data = {
    print_take11 ? print11 : base11_q[SUR_BK_W-1:BUCKET_PART_W],
    account_take11 ? taken_bucket11 : base11_q[BUCKET_PART_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SUR_SESSIONS; i = i + 1) session_q[i] <= {BUCKET_PART_W{1'b0}};
    end else if (session_take11) begin
      session_q[session11] <= {count11, session_deficit11_q + 1'b1};
    end
  end

  // P11 write history for the P8 merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HISTORY; i = i + 1) begin
        hist_valid_q[i]   <= 1'b0;
        hist_account_q[i] <= {AW{1'b0}};
        hist_word_q[i]    <= {SUR_BK_W{1'b0}};
      end
    end else begin
      hist_valid_q[0]   <= table_wr_en;
      hist_account_q[0] <= table_wr_addr;
      hist_word_q[0]    <= table_wr_data;
      for (i = 1; i < HISTORY; i = i + 1) begin
        hist_valid_q[i]   <= hist_valid_q[i-1];
        hist_account_q[i] <= hist_account_q[i-1];
        hist_word_q[i]    <= hist_word_q[i-1];
      end
    end
  end

  // BUCKET clear result
  assign thr_ctl_done   = rec_q[SUR_P_COMMIT][R_CLEAR];
  assign thr_ctl_status = {~rec_q[SUR_P_COMMIT][R_ACCOUNT_OK], 3'b000};

  // ECC reports. Only orders read the table, and each reads its own account.
  assign ecc_entry      = {{(16 - AW) {1'b0}}, table_err_addr, SUR_TID_BUCKET, table_err_double};

  sur_ecc_q #(
      .SOURCES    (1),
      .SCRUBS     (1),
      .DEPTH      (ECC_DEPTH),
      .STALL_LEVEL(ECC_STALL_LEVEL),
      .SCRUB_LEVEL(ECC_SCRUB_LEVEL)
  ) u_ecc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (table_err_valid & ~table_err_scrub),
      .push_data (ecc_entry),
      .scrub_push(table_err_valid & table_err_scrub),
      .scrub_data(ecc_entry),
      .scrub_hold(ecc_hold),
      .out_valid (thr_ecc_valid),
      .out_data  (ecc_out),
      .stall     (ecc_stall),
      .lost      (ecc_lost)
  );

  assign thr_ecc_double = ecc_out[SUR_ER_DOUBLE];
  assign thr_ecc_table  = ecc_out[SUR_ER_TABLE+:SUR_TID_W];
  assign thr_ecc_addr   = ecc_out[SUR_ER_ADDR+:16];
  assign thr_stall      = table_stall | ecc_stall;

  // With one table a pass is one walk of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_lap_q <= 1'b0;
    end else begin
      scrub_lap_q <= table_scrub_lap;
    end
  end

  assign thr_scrub_lap = scrub_lap_q;

endmodule
