// Throttles, repeated orders and kill switches
//
// sur_thr decides the kill, throttle and repeat reasons of every new order and
// replace. The refill counter and the session buckets are flops, and each
// account keeps its bucket and the fingerprint of its last accepted order in
// one BUCKET word of a sur_tbl, read at P5 and written at P11. sur_thr_merge
// works out the deficits and fingerprint ages at P8, sur_thr_check compares
// them and picks by the final reason of the order two ahead at P9, and this
// module takes the tokens and writes at P11. A BUCKET clear writes the word's
// reset value at P11, and the orders up to two behind it take that value in
// place of their read. Buckets whose mark is far past 2^31 refills old are
// rewritten as full before the refill counter can wrap onto their mark, the
// session buckets in the cycle they become old and the account buckets by a
// walk of the table that runs with the scrub on or off.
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
  localparam CW = SUR_BUCKET_W;
  localparam AGE_W = 3 * SUR_TIME_W / 2 + 1;

  // halves of the refill counter's sums, with the interval and R in the low one
  localparam HALF = SUR_TIME_W / 2;
  localparam SUM_W = HALF + 1;
  localparam QUARTER = HALF / 2;

  // An operation sees a full bucket once its mark is 2^31 refills old. We
  // rewrite a bucket from 3 x 2^30 on, far enough past that for every
  // operation in flight, and 2^30 refills before the counter wraps onto it.
  localparam [CW-1:0] OLD_AGE = {2'b11, {(CW - 2) {1'b0}}};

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
  integer                        i;

  // P0 decode
  wire                           order_p0;
  wire                           clear_p0;
  wire    [SUR_ACCT_FIELD_W-1:0] account_field_p0;
  wire                           account_ok_p0;
  wire                           market_p0;
  wire    [           KEY_W-1:0] key_p0;

  // refill counter
  reg                            running_q;
  reg     [              CW-1:0] count_q;
  reg     [      SUR_TIME_W-1:0] time_q;
  reg     [      SUR_TIME_W-1:0] next_q;
  wire    [           SUM_W-1:0] interval;
  wire    [           SUM_W-1:0] load_low;
  wire    [           SUM_W-1:0] step_low;
  // The increments of the high halves and of R wrap, so their top bits are
  // never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           SUM_W-1:0] time_high_next;
  wire    [           SUM_W-1:0] next_high_next;
  wire    [           SUM_W-1:0] count_step;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [      SUR_TIME_W-1:0] load_next;
  wire    [      SUR_TIME_W-1:0] step_next;
  wire    [           SUM_W-1:0] gap_low;
  wire    [           SUM_W-1:0] gap_high;
  wire    [           SUM_W-1:0] gap_high_borrow;
  wire                           early;
  wire                           init_rise;
  wire                           refill;

  // pipeline
  reg     [           REC_W-1:0] rec_q                 [  1:SUR_P_COMMIT];
  reg     [       CHECK_STAGE:4] kill_account_q;

  // session buckets
  reg     [   BUCKET_PART_W-1:0] session_q             [0:SUR_SESSIONS-1];
  reg     [   BUCKET_PART_W-1:0] session_snapshot8_q;

  // table ports
  wire                           table_rd_en;
  wire                           table_rd_valid;
  wire    [        SUR_BK_W-1:0] table_rd_data;
  wire                           unused_rd_single;
  wire                           table_rd_double;
  wire                           table_wr_en;
  wire    [              AW-1:0] table_wr_addr;
  wire    [        SUR_BK_W-1:0] table_wr_data;
  wire                           table_err_valid;
  wire    [              AW-1:0] table_err_addr;
  wire                           table_err_double;
  wire    [         CHECK_W-1:0] unused_err_syndrome;
  wire                           table_scrub_lap;
  wire                           table_err_scrub;
  wire                           unused_scrub_valid;
  wire                           unused_scrub_ready;
  wire                           scrub_part_single;
  wire                           scrub_part_double;
  wire    [              AW-1:0] unused_scrub_addr;
  wire                           unused_scrub_single;
  wire                           unused_scrub_double;
  wire    [         CHECK_W-1:0] unused_scrub_syndrome;

  // writes after the read, for the P8 merge
  reg     [         HISTORY-1:0] hist_valid_q;
  reg     [      HISTORY*AW-1:0] hist_account_q;
  reg     [HISTORY*SUR_BK_W-1:0] hist_word_q;

  // a BUCKET clear one or two ahead of the operation at P8 and at P9
  reg                            clear_ahead8_q;
  reg                            clear_ahead9_q;

  // P8 to P9
  wire    [        SUR_BK_W-1:0] merged9;
  wire                           double9;
  wire                           session_match9;
  wire                           account_match9;
  wire    [              CW-1:0] merged_deficit9;
  wire                           merged_key9;
  wire    [           AGE_W-1:0] merged_age9;
  wire    [              CW-1:0] base_deficit9;
  wire                           base_key9;
  wire    [           AGE_W-1:0] base_age9;
  wire    [              CW-1:0] taken_deficit9;
  wire                           taken_key9;
  wire    [           AGE_W-1:0] taken_age9;
  wire    [              CW-1:0] own_deficit9;
  wire    [              CW-1:0] chain_deficit9;
  wire    [              CW-1:0] session_depth9;
  wire    [              CW-1:0] account_depth9;
  wire    [      SUR_TIME_W-1:0] window9;

  // P10
  wire                           session_on10;
  wire                           account_on10;
  wire    [              CW-1:0] session_deficit10;
  wire    [              CW-1:0] account_deficit10;
  wire    [        SUR_BK_W-1:0] base10;

  // P11
  reg                            session_ready11_q;
  reg                            account_ready11_q;
  reg                            print_ready11_q;
  reg     [              CW-1:0] session_deficit11_q;
  reg     [              CW-1:0] account_deficit11_q;
  reg     [        SUR_BK_W-1:0] base11_q;
  wire    [   SUR_SESSION_W-1:0] session11;
  wire    [              CW-1:0] count11;
  wire    [         PRINT_W-1:0] print11;
  wire    [   BUCKET_PART_W-1:0] taken_bucket11;
  wire    [   BUCKET_PART_W-1:0] session_bucket11;
  wire                           session_take11;
  wire                           account_take11;
  wire                           print_take11;
  wire                           clear11;

  // old buckets
  reg     [    SUR_SESSIONS-1:0] session_old;
  wire    [        SUR_BK_W-1:0] walk_data;
  wire                           walk_old;
  wire    [        SUR_BK_W-1:0] walk_rewrite_data;
  reg     [              CW-1:0] age_count_q;

  // report queue and scrub pass
  wire    [        SUR_ER_W-1:0] ecc_entry;
  wire    [        SUR_ER_W-1:0] ecc_out;
  wire                           ecc_hold;
  wire                           ecc_stall;
  wire                           table_stall;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           ecc_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                            scrub_lap_q;

  // A bucket with a deficit whose mark is at least 3 x 2^30 refills old
  function old_bucket;
    input [BUCKET_PART_W-1:0] bucket;
    input [CW-1:0] count;
    reg [CW-1:0] age;
    begin
      age        = count - bucket[SUR_BK_MARK+:CW];
      old_bucket = (bucket[SUR_BK_DEFICIT+:CW] != {CW{1'b0}}) & (age >= OLD_AGE);
    end
  endfunction

  // Kogge-Stone sum of two words and a carry. Synthesis builds a `+` of the
  // load and one of the step as one carry chain whose operands the strobes
  // pick, and a choice between x and x + 1 as a carry into x. It does not read
  // sums back from gates, so the counter writes its sums out.
  function [SUM_W-1:0] prefix_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input carry_in;
    reg [SUM_W-1:0] half;
    reg [SUM_W-1:0] g;
    reg [SUM_W-1:0] p;
    integer span;
    integer index;
    begin
      half = a ^ b;
      g    = a & b;
      g[0] = g[0] | (half[0] & carry_in);
      p    = half;
      for (span = 1; span < SUM_W; span = span * 2) begin
        // downwards, so that g and p below index still hold the last level
        for (index = SUM_W - 1; index >= span; index = index - 1) begin
          g[index] = g[index] | (p[index] & g[index-span]);
          p[index] = p[index] & p[index-span];
        end
      end
      prefix_sum = half ^ {g[SUM_W-2:0], carry_in};
    end
  endfunction

  // The same sum with the upper part built for both carries, so that the late
  // interval runs through a quarter word and a select.
  function [SUM_W-1:0] select_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    // The parts are summed at full width, so the top bits stay zero.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SUM_W-1:0] low;
    reg [SUM_W-1:0] upper;
    reg [SUM_W-1:0] upper_carry;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      low =
          prefix_sum({{(SUM_W - QUARTER) {1'b0}}, a[QUARTER-1:0]}, {{(SUM_W - QUARTER) {1'b0}}, b[QUARTER-1:0]}, 1'b0);
      upper = prefix_sum({{QUARTER{1'b0}}, a[SUM_W-1:QUARTER]}, {{QUARTER{1'b0}}, b[SUM_W-1:QUARTER]}, 1'b0);
      upper_carry = prefix_sum({{QUARTER{1'b0}}, a[SUM_W-1:QUARTER]}, {{QUARTER{1'b0}}, b[SUM_W-1:QUARTER]}, 1'b1);
      select_sum = {low[QUARTER] ? upper_carry[SUM_W-QUARTER-1:0] : upper[SUM_W-QUARTER-1:0], low[QUARTER-1:0]};
    end
  endfunction

  // P0 decode
  assign order_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign clear_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_BUCKET);
  assign account_field_p0 = clear_p0 ? ctl_addr_p0[SUR_ACCT_FIELD_W-1:0] : op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W];
  assign account_ok_p0 = {1'b0, account_field_p0} < ACCOUNT_LIMIT;
  assign market_p0 = op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET;
  // Orders reach us only with side 1 to 3, so the low bits are the side code.
  assign key_p0 = {
    market_p0 ? {SUR_PRICE_W{1'b0}} : op_desc_p0[SUR_D_PRICE+:SUR_PRICE_W],
    op_desc_p0[SUR_D_QTY+:SUR_QTY_W],
    op_desc_p0[SUR_D_SIDE+:SUR_BK_SIDE_W],
    op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_W]
  };

  // Refill counter. The time_ns port carries a large input delay, so we
  // register it first and the refill runs one cycle behind it. Setting N in a
  // cycle leaves no refill due in it, since time_q - N is then minus the
  // interval.
  //
  // No carry runs across more than a half word in one cycle. The interval is
  // added to the low halves, and their carries pick the high half or its
  // increment, both from registers. The compare takes the borrow of the low
  // halves to pick between the two high differences. The strobes and the
  // refill only pick among the results.
  assign interval = {{(SUM_W - CW) {1'b0}}, csr_thr_interval};
  assign load_low = select_sum({1'b0, time_q[HALF-1:0]}, interval);
  assign step_low = select_sum({1'b0, next_q[HALF-1:0]}, interval);
  assign time_high_next = prefix_sum({1'b0, time_q[SUR_TIME_W-1:HALF]}, {SUM_W{1'b0}}, 1'b1);
  assign next_high_next = prefix_sum({1'b0, next_q[SUR_TIME_W-1:HALF]}, {SUM_W{1'b0}}, 1'b1);
  assign load_next = {load_low[HALF] ? time_high_next[HALF-1:0] : time_q[SUR_TIME_W-1:HALF], load_low[HALF-1:0]};
  assign step_next = {step_low[HALF] ? next_high_next[HALF-1:0] : next_q[SUR_TIME_W-1:HALF], step_low[HALF-1:0]};

  // time_q - N below zero, N not reached
  assign gap_low = prefix_sum({1'b0, time_q[HALF-1:0]}, {1'b0, ~next_q[HALF-1:0]}, 1'b1);
  assign gap_high = prefix_sum({1'b0, time_q[SUR_TIME_W-1:HALF]}, {1'b0, ~next_q[SUR_TIME_W-1:HALF]}, 1'b1);
  assign gap_high_borrow = prefix_sum({1'b0, time_q[SUR_TIME_W-1:HALF]}, {1'b0, ~next_q[SUR_TIME_W-1:HALF]}, 1'b0);
  assign early = gap_low[HALF] ? gap_high[HALF-1] : gap_high_borrow[HALF-1];

  assign count_step = prefix_sum({{(SUM_W - CW) {1'b0}}, count_q}, {SUM_W{1'b0}}, 1'b1);
  assign init_rise = evt_init_done & ~running_q;
  assign refill = running_q & (csr_thr_interval != {CW{1'b0}}) & ~early;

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
        next_q  <= load_next;
      end else if (csr_thr_interval_we) begin
        next_q <= load_next;
      end else if (refill) begin
        count_q <= count_step[CW-1:0];
        next_q  <= step_next;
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
      .scrub_ready      (unused_scrub_ready),
      .scrub_join       (1'b1),
      .scrub_part_single(scrub_part_single),
      .scrub_part_double(scrub_part_double),
      .scrub_word_single(scrub_part_single),
      .scrub_word_double(scrub_part_double),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .walk_en          (1'b1),
      .walk_data        (walk_data),
      .rewrite          (walk_old),
      .rewrite_data     (walk_rewrite_data),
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
  // word is replaced at P8, but the deficit and fingerprint only at P9, after
  // their registers, to keep the clear off the paths into P9.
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

  // Session bucket of the order at P7 as it stands after this cycle's write,
  // so that P8 starts from a register and not from the 16-way read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_snapshot8_q <= {BUCKET_PART_W{1'b0}};
    end else if (session_take11 && session11 == rec_q[DATA_STAGE-1][R_SESSION+:SUR_SESSION_W]) begin
      session_snapshot8_q <= session_bucket11;
    end else begin
      session_snapshot8_q <= session_q[rec_q[DATA_STAGE-1][R_SESSION+:SUR_SESSION_W]];
    end
  end

  // P7 and P8
  sur_thr_merge #(
      .ACCOUNTS(ACCOUNTS)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_thr_sess     (csr_thr_sess),
      .csr_thr_acct     (csr_thr_acct),
      .csr_repeat_ns    (csr_repeat_ns),
      .account7         (rec_q[DATA_STAGE-1][R_ACCOUNT+:AW]),
      .session7         (rec_q[DATA_STAGE-1][R_SESSION+:SUR_SESSION_W]),
      .count6           (rec_q[DATA_STAGE-2][R_COUNT+:CW]),
      .count7           (rec_q[DATA_STAGE-1][R_COUNT+:CW]),
      .key7             (rec_q[DATA_STAGE-1][R_KEY+:KEY_W]),
      .time7            (rec_q[DATA_STAGE-1][R_TIME+:SUR_TIME_W]),
      .order8           (rec_q[DATA_STAGE][R_ORDER]),
      .account_ok8      (rec_q[DATA_STAGE][R_ACCOUNT_OK]),
      .account8         (rec_q[DATA_STAGE][R_ACCOUNT+:AW]),
      .session8         (rec_q[DATA_STAGE][R_SESSION+:SUR_SESSION_W]),
      .count8           (rec_q[DATA_STAGE][R_COUNT+:CW]),
      .key8             (rec_q[DATA_STAGE][R_KEY+:KEY_W]),
      .time8            (rec_q[DATA_STAGE][R_TIME+:SUR_TIME_W]),
      .order10          (rec_q[SUR_P_DECIDE][R_ORDER]),
      .account_ok10     (rec_q[SUR_P_DECIDE][R_ACCOUNT_OK]),
      .account10        (rec_q[SUR_P_DECIDE][R_ACCOUNT+:AW]),
      .session10        (rec_q[SUR_P_DECIDE][R_SESSION+:SUR_SESSION_W]),
      .count10          (rec_q[SUR_P_DECIDE][R_COUNT+:CW]),
      .time10           (rec_q[SUR_P_DECIDE][R_TIME+:SUR_TIME_W]),
      .key10            (rec_q[SUR_P_DECIDE][R_KEY+:KEY_W]),
      .clear_ahead8     (clear_ahead8_q),
      .table_rd_valid   (table_rd_valid),
      .table_rd_data    (table_rd_data),
      .table_rd_double  (table_rd_double),
      .table_wr_en      (table_wr_en),
      .table_wr_addr    (table_wr_addr),
      .table_wr_data    (table_wr_data),
      .hist_valid       (hist_valid_q),
      .hist_account     (hist_account_q),
      .hist_word        (hist_word_q),
      .session_snapshot8(session_snapshot8_q),
      .session_take11   (session_take11),
      .account_take11   (account_take11),
      .print_take11     (print_take11),
      .print11          (print11),
      .base11           (base11_q),
      .base10           (base10),
      .account_deficit10(account_deficit10),
      .session_deficit10(session_deficit10),
      .merged9          (merged9),
      .double9          (double9),
      .session_match9   (session_match9),
      .account_match9   (account_match9),
      .merged_deficit9  (merged_deficit9),
      .merged_key9      (merged_key9),
      .merged_age9      (merged_age9),
      .base_deficit9    (base_deficit9),
      .base_key9        (base_key9),
      .base_age9        (base_age9),
      .taken_deficit9   (taken_deficit9),
      .taken_key9       (taken_key9),
      .taken_age9       (taken_age9),
      .own_deficit9     (own_deficit9),
      .chain_deficit9   (chain_deficit9),
      .session_depth9   (session_depth9),
      .account_depth9   (account_depth9),
      .window9          (window9)
  );

  // P9 and P10
  sur_thr_check u_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .order9           (rec_q[CHECK_STAGE][R_ORDER]),
      .account_ok9      (rec_q[CHECK_STAGE][R_ACCOUNT_OK]),
      .clear9           (rec_q[CHECK_STAGE][R_CLEAR]),
      .kill_global9     (rec_q[CHECK_STAGE][R_KILL_GLOBAL]),
      .kill_session9    (rec_q[CHECK_STAGE][R_KILL_SESSION]),
      .kill_account9    (kill_account_q[CHECK_STAGE]),
      .merged9          (merged9),
      .double9          (double9),
      .session_match9   (session_match9),
      .account_match9   (account_match9),
      .merged_deficit9  (merged_deficit9),
      .merged_key9      (merged_key9),
      .merged_age9      (merged_age9),
      .base_deficit9    (base_deficit9),
      .base_key9        (base_key9),
      .base_age9        (base_age9),
      .taken_deficit9   (taken_deficit9),
      .taken_key9       (taken_key9),
      .taken_age9       (taken_age9),
      .own_deficit9     (own_deficit9),
      .chain_deficit9   (chain_deficit9),
      .session_depth9   (session_depth9),
      .account_depth9   (account_depth9),
      .window9          (window9),
      .clear_ahead9     (clear_ahead9_q),
      .session_take11   (session_take11),
      .account_take11   (account_take11),
      .print_take11     (print_take11),
      .table_wr_en      (table_wr_en),
      .taken_bucket11   (taken_bucket11),
      .print11          (print11),
      .base11           (base11_q),
      .thr_fail_p10     (thr_fail_p10),
      .thr_reason_p10   (thr_reason_p10),
      .thr_dbe_p10      (thr_dbe_p10),
      .session_on10     (session_on10),
      .account_on10     (account_on10),
      .session_deficit10(session_deficit10),
      .account_deficit10(account_deficit10),
      .base10           (base10)
  );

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
      session_ready11_q   <= rec_q[10][R_ORDER] & session_on10;
      account_ready11_q   <= rec_q[10][R_ORDER] & rec_q[10][R_ACCOUNT_OK] & account_on10;
      print_ready11_q     <= rec_q[10][R_ORDER] & rec_q[10][R_ACCOUNT_OK];
      session_deficit11_q <= session_deficit10;
      account_deficit11_q <= account_deficit10;
      base11_q            <= base10;
    end
  end

  assign session11 = rec_q[SUR_P_COMMIT][R_SESSION+:SUR_SESSION_W];
  assign count11 = rec_q[SUR_P_COMMIT][R_COUNT+:CW];
  assign print11 = {rec_q[SUR_P_COMMIT][R_TIME+:SUR_TIME_W], rec_q[SUR_P_COMMIT][R_KEY+:KEY_W]};
  assign taken_bucket11 = {count11, account_deficit11_q + 1'b1};
  assign session_bucket11 = {count11, session_deficit11_q + 1'b1};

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

  // The old-bucket checks take R a cycle late from a copy, which keeps their
  // seventeen subtracts off the increment path of the refill counter. One
  // refill less is still far from both 2^31 and the wrap.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_count_q <= {CW{1'b0}};
    end else begin
      age_count_q <= count_q;
    end
  end

  // Session buckets. An old bucket is rewritten full in the cycle it is
  // found, unless a token is taken from it in that cycle.
  always @* begin
    for (i = 0; i < SUR_SESSIONS; i = i + 1) session_old[i] = old_bucket(session_q[i], age_count_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SUR_SESSIONS; i = i + 1) session_q[i] <= {BUCKET_PART_W{1'b0}};
    end else begin
      for (i = 0; i < SUR_SESSIONS; i = i + 1) begin
        if (session_take11 && session11 == i[SUR_SESSION_W-1:0]) begin
          session_q[i] <= session_bucket11;
        end else if (session_old[i]) begin
          session_q[i] <= {age_count_q, {CW{1'b0}}};
        end
      end
    end
  end

  // Account buckets. Both walks of the table show each word they read in its
  // decode cycle, and an old bucket goes back full with its fingerprint. The
  // table drops the rewrite if any write to the account follows the read.
  assign walk_old          = old_bucket(walk_data[BUCKET_PART_W-1:0], age_count_q);
  assign walk_rewrite_data = {walk_data[SUR_BK_W-1:BUCKET_PART_W], age_count_q, {CW{1'b0}}};

  // P11 write history for the P8 merge, newest in the low entry
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q   <= {HISTORY{1'b0}};
      hist_account_q <= {(HISTORY * AW) {1'b0}};
      hist_word_q    <= {(HISTORY * SUR_BK_W) {1'b0}};
    end else begin
      hist_valid_q   <= {hist_valid_q[HISTORY-2:0], table_wr_en};
      hist_account_q <= {hist_account_q[(HISTORY-1)*AW-1:0], table_wr_addr};
      hist_word_q    <= {hist_word_q[(HISTORY-1)*SUR_BK_W-1:0], table_wr_data};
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
