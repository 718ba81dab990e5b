// Account mapper: account, limit and group records, account locks
//
// An order reads its account record at P0 and, for a new or replace with a
// known account, the limit and group records it names at P2. The lock word of
// the account is read at P6 and written at P11, and every lock write still in
// flight is merged into the operations behind it so that they see the locks in
// launch order. Control operations on the account table run at P0, on the limit
// and group tables at P2, and on the lock bits through the same P6 to P11 path.
// An execution report takes its account from sur_wot at P4 and locks it when a
// word it uses has a double-bit error.
module sur_map #(
    parameter ACCOUNTS = 16384,
    parameter GROUPS   = 4096,
    parameter LIMITS   = 4096
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_desc_p0,
  ctl_valid_p0,
  ctl_table_p0,
  ctl_write_p0,
  ctl_addr_p0,
  ctl_data_p0,
  wot_ev_valid_p4,
  wot_ev_account_p4,
  ari_dbe_p10,
  wot_used_p10,
  wot_dbe_p10,
  exp_dbe_p10,
  wsh_dbe_p10,
  thr_dbe_p10,
  vdt_commit_p11,
  csr_scrub_en,
  map_group_p2,
  map_group_known_p2,
  map_account_kill_p3,
  map_group_p5,
  map_policy_p5,
  map_limits_p5,
  map_long_sale_p5,
  map_fail_p10,
  map_reason_p10,
  map_dbe_p10,
  map_stall,
  map_scrub_lap,
  map_init_done,
  map_ctl_done,
  map_ctl_rdata,
  map_ctl_status,
  map_ecc_valid,
  map_ecc_double,
  map_ecc_table,
  map_ecc_addr
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  input ctl_valid_p0;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input ctl_write_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  input wot_ev_valid_p4;
  input [SUR_ACCT_FIELD_W-1:0] wot_ev_account_p4;
  input ari_dbe_p10;
  input wot_used_p10;
  input wot_dbe_p10;
  input exp_dbe_p10;
  input wsh_dbe_p10;
  input thr_dbe_p10;
  input vdt_commit_p11;
  input csr_scrub_en;
  output [SUR_GROUP_W-1:0] map_group_p2;
  output map_group_known_p2;
  output map_account_kill_p3;
  output [SUR_GROUP_W-1:0] map_group_p5;
  output [SUR_POLICY_W-1:0] map_policy_p5;
  output [SUR_LIM_W-1:0] map_limits_p5;
  output map_long_sale_p5;
  output map_fail_p10;
  output [SUR_REASON_W-1:0] map_reason_p10;
  output map_dbe_p10;
  output map_stall;
  output map_scrub_lap;
  output map_init_done;
  output map_ctl_done;
  output [SUR_CTL_DATA_W-1:0] map_ctl_rdata;
  output [3:0] map_ctl_status;
  output map_ecc_valid;
  output map_ecc_double;
  output [SUR_TID_W-1:0] map_ecc_table;
  output [15:0] map_ecc_addr;

  localparam KEY_W = SUR_CTL_ADDR_W;
  localparam ACC_AW = (ACCOUNTS > 1) ? $clog2(ACCOUNTS) : 1;
  localparam LIM_AW = (LIMITS > 1) ? $clog2(LIMITS) : 1;
  localparam GRP_AW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam [KEY_W:0] ACCOUNT_END = ACCOUNTS[KEY_W:0];
  localparam [KEY_W:0] LIMIT_END = LIMITS[KEY_W:0];
  localparam [KEY_W:0] GROUP_END = GROUPS[KEY_W:0];

  // Lock bits: 64 accounts per word, at least the 16 words a sur_tbl needs.
  localparam LOCK_BITS = 64;
  localparam LOCK_BIT_W = 6;
  localparam LOCK_USED = (ACCOUNTS + LOCK_BITS - 1) / LOCK_BITS;
  localparam LOCK_WORDS = (LOCK_USED < 16) ? 16 : LOCK_USED;
  localparam LOCK_AW = $clog2(LOCK_WORDS);
  localparam LOCK_READ_STAGE = SUR_P_RD_LATE;
  localparam LOCK_DATA_STAGE = SUR_P_RD_LATE + SUR_TBL_RD_LAT;

  // lock word view carried down the pipe
  localparam VIEW_SINGLE = LOCK_BITS;
  localparam VIEW_DOUBLE = LOCK_BITS + 1;
  localparam VIEW_HAVE = LOCK_BITS + 2;
  localparam VIEW_W = LOCK_BITS + 3;

  // ECC report queue: account, limit, group and lock findings of operations,
  // and the scrub findings of the same four tables
  localparam REPORT_SOURCES = 4;
  localparam REPORT_SCRUBS = 4;
  localparam REPORT_STALL = 4;
  localparam REPORT_SCRUB_LEVEL = 2;
  localparam REPORT_NEED = REPORT_STALL + REPORT_SOURCES * (SUR_TBL_LATE + 1) + REPORT_SCRUB_LEVEL + 2 * REPORT_SCRUBS;
  localparam REPORT_DEPTH = 1 << $clog2(REPORT_NEED);
  localparam SCRUB_TABLES = 4;

  // launch decode
  wire order_p0;
  wire event_p0;
  wire new_or_replace_p0;
  wire lock_clear_p0;
  wire lock_read_p0;
  wire ctl_account_p0;
  wire ctl_limit_p0;
  wire ctl_group_p0;
  wire [KEY_W-1:0] key_p0;
  wire key_known_p0;
  wire ctl_in_range_p0;
  wire account_access_p0;

  // per-stage flags, bit n for the operation at Pn
  reg [10:1] order_at;
  reg [10:1] event_at;
  reg [10:1] new_or_replace_at;
  reg [10:1] lock_clear_at;
  reg [10:1] lock_read_at;
  reg [10:1] key_known_at;
  reg [2:1] ctl_account_at;
  reg [4:1] ctl_limit_at;
  reg [4:1] ctl_group_at;
  reg [4:1] ctl_write_at;
  reg [4:1] ctl_in_range_at;
  reg [KEY_W-1:0] key_at[1:10];
  wire [KEY_W-1:0] key_p5_next;
  wire key_known_p5_next;
  reg [SUR_LIM_W-1:0] ctl_data_p1;
  reg [SUR_LIM_W-1:0] ctl_data_p2;

  // account record
  wire [SUR_ACC_W-1:0] account_record_p2;
  wire account_single_p2;
  wire account_double_p2;
  wire account_init_done;
  wire account_valid_p2;
  wire account_clean_p2;

  // limit and group records
  wire limit_access_p2;
  wire group_access_p2;
  wire [LIM_AW-1:0] limit_addr_p2;
  wire [GRP_AW-1:0] group_addr_p2;
  wire [SUR_LIM_W-1:0] limit_record_p4;
  wire limit_single_p4;
  wire limit_double_p4;
  wire limit_init_done;
  wire [SUR_GRP_W-1:0] group_record_p4;
  wire group_single_p4;
  wire group_double_p4;
  wire group_init_done;
  reg [KEY_W-1:0] limit_addr_at[3:4];
  reg [KEY_W-1:0] group_addr_at[3:4];
  reg [SUR_GROUP_W-1:0] group_index_at[3:4];

  // check flags
  reg [9:3] ecc_at;
  reg [9:3] unknown_at;
  reg kill_account_p3;

  // P5 outputs
  reg [SUR_GROUP_W-1:0] group_p5;
  reg [SUR_POLICY_W-1:0] policy_p5;
  reg [SUR_LIM_W-1:0] limits_p5;
  reg [5:3] long_sale_at;

  // lock path
  wire [10:1] lock_use_at;
  wire [10:9] lock_counts_at;
  wire [LOCK_AW-1:0] lock_word_at[6:10];
  wire [LOCK_BIT_W-1:0] lock_bit_at[9:10];
  wire lock_write_en;
  reg lock_write_always_q;
  reg lock_write_commit_q;
  reg [LOCK_AW-1:0] lock_write_addr_q;
  reg [LOCK_BITS-1:0] lock_write_data_q;
  wire [LOCK_BITS-1:0] lock_rd_data;
  wire unused_lock_rd_valid;
  wire lock_rd_single;
  wire lock_rd_double;
  wire lock_stall;
  wire lock_init_done;
  wire [VIEW_W-1:0] view_p6;
  wire [VIEW_W-1:0] view_p7;
  wire [VIEW_W-1:0] view_p8;
  wire [VIEW_W-1:0] view_p9;
  wire [VIEW_W-1:0] view_p10;
  reg [VIEW_W-1:0] view_at7;
  reg [VIEW_W-1:0] view_at8;
  reg [VIEW_W-1:0] view_at9;
  reg [VIEW_W-1:0] view_at10;
  reg locked_at10;
  reg lock_report_q;
  reg lock_report_double_q;
  reg [LOCK_AW-1:0] lock_report_addr_q;

  // P9 decision inputs
  wire dbe_any_p10;
  wire event_lock_p10;
  wire ahead_sets;
  wire ahead_writes;
  wire ahead_same_word;
  wire ahead_same_bit;
  wire ahead_double;
  wire [LOCK_BITS-1:0] lock_word_p9;
  wire base_bit_p9;
  wire predicted_bit_p9;
  wire locked_p9;
  wire lock_double_p9;
  wire ecc_p9;
  reg [SUR_REASON_W-1:0] reason_p9;

  reg map_fail_q;
  reg [SUR_REASON_W-1:0] map_reason_q;
  reg map_dbe_q;

  // P10 lock write
  wire [LOCK_BITS-1:0] lock_mask_p10;
  wire [LOCK_BITS-1:0] lock_word_p10;
  wire lock_double_p10;
  wire lock_single_p10;
  wire [LOCK_BITS-1:0] lock_new_word_p10;

  // control results
  reg ctl_done_q;
  reg [SUR_LIM_W-1:0] ctl_rdata_q;
  reg [3:0] ctl_status_q;

  // ECC reports
  wire [REPORT_SOURCES-1:0] report_push;
  wire [REPORT_SOURCES*SUR_ER_W-1:0] report_data;
  wire [REPORT_SCRUBS-1:0] scrub_push;
  wire [REPORT_SCRUBS*SUR_ER_W-1:0] scrub_data;
  wire scrub_hold;
  wire report_valid;
  wire [SUR_ER_W-1:0] report_out;
  wire report_stall;
  wire unused_report_lost;

  // scrub walk of the four tables
  wire account_scrub_lap;
  wire account_scrub_err_valid;
  wire [ACC_AW-1:0] account_scrub_err_addr;
  wire account_scrub_err_double;
  wire limit_scrub_lap;
  wire limit_scrub_err_valid;
  wire [LIM_AW-1:0] limit_scrub_err_addr;
  wire limit_scrub_err_double;
  wire group_scrub_lap;
  wire group_scrub_err_valid;
  wire [GRP_AW-1:0] group_scrub_err_addr;
  wire group_scrub_err_double;
  wire lock_scrub_lap;
  wire lock_err_valid;
  wire [LOCK_AW-1:0] lock_err_addr;
  wire lock_err_double;
  wire lock_err_scrub;
  wire [SCRUB_TABLES-1:0] scrub_laps;
  wire unused_all_seen;
  wire [2:0] unused_record_scrub_ready;
  wire [2:0] record_scrub_single;
  wire [2:0] record_scrub_double;
  wire unused_scrub_valid;
  wire unused_scrub_ready;
  wire [LOCK_AW-1:0] unused_scrub_addr;
  wire unused_scrub_single;
  wire unused_scrub_double;
  wire [7:0] unused_scrub_syndrome;
  wire [7:0] unused_err_syndrome;
  wire [SUR_DESC_KEEP_W-SUR_ACCT_FIELD_W-1:0] unused_desc;
  wire [SUR_CTL_DATA_W-SUR_LIM_W-1:0] unused_ctl_data;
  wire unused_commit;

  // A write issued at P11 supersedes what the read returned, and the read data
  // is taken only at the stage it arrives.
  function [VIEW_W-1:0] lock_view;
    input hit;
    input merge;
    input [VIEW_W-1:0] held;
    input [LOCK_BITS-1:0] write_word;
    input [LOCK_BITS-1:0] read_word;
    input read_single;
    input read_double;
    begin
      if (hit) lock_view = {1'b1, 1'b0, 1'b0, write_word};
      else if (held[VIEW_HAVE] || !merge) lock_view = held;
      else lock_view = {1'b1, read_double, read_single, read_word};
    end
  endfunction

  // launch decode
  assign order_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_CANCEL)
                                 | (op_kind_p0 == SUR_OP_REPLACE));
  assign event_p0 = op_valid_p0 & (op_kind_p0 >= SUR_OP_EV_ACK) & (op_kind_p0 <= SUR_OP_EV_REPL_RESTORE);
  assign new_or_replace_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign lock_clear_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_LOCK_CLEAR);
  assign lock_read_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_CTL_LOCK_READ);
  assign ctl_account_p0 = ctl_valid_p0 & (ctl_table_p0 == SUR_TID_ACCOUNT);
  assign ctl_limit_p0 = ctl_valid_p0 & (ctl_table_p0 == SUR_TID_LIMIT);
  assign ctl_group_p0 = ctl_valid_p0 & (ctl_table_p0 == SUR_TID_GROUP);

  assign key_p0 = order_p0 ? op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W] : ctl_addr_p0;
  assign key_known_p0 = ({1'b0, key_p0} < ACCOUNT_END);
  assign ctl_in_range_p0 = (ctl_account_p0 & ({1'b0, ctl_addr_p0} < ACCOUNT_END))
                         | (ctl_limit_p0 & ({1'b0, ctl_addr_p0} < LIMIT_END))
                         | (ctl_group_p0 & ({1'b0, ctl_addr_p0} < GROUP_END));
  assign account_access_p0 = (order_p0 | ctl_account_p0) & key_known_p0;

  assign unused_desc = {op_desc_p0[SUR_DESC_KEEP_W-1:SUR_D_ACCOUNT+SUR_ACCT_FIELD_W], op_desc_p0[SUR_D_ACCOUNT-1:0]};
  assign unused_ctl_data = ctl_data_p0[SUR_CTL_DATA_W-1:SUR_LIM_W];
  assign unused_commit = vdt_commit_p11;

  // stage flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_at          <= 10'd0;
      event_at          <= 10'd0;
      new_or_replace_at <= 10'd0;
      lock_clear_at     <= 10'd0;
      lock_read_at      <= 10'd0;
      key_known_at      <= 10'd0;
      ctl_account_at    <= 2'd0;
      ctl_limit_at      <= 4'd0;
      ctl_group_at      <= 4'd0;
      ctl_write_at      <= 4'd0;
      ctl_in_range_at   <= 4'd0;
    end else begin
      order_at          <= {order_at[9:1], order_p0};
      event_at          <= {event_at[9:1], event_p0};
      new_or_replace_at <= {new_or_replace_at[9:1], new_or_replace_p0};
      lock_clear_at     <= {lock_clear_at[9:1], lock_clear_p0};
      lock_read_at      <= {lock_read_at[9:1], lock_read_p0};
      key_known_at      <= {key_known_at[9:5], key_known_p5_next, key_known_at[3:1], key_known_p0};
      ctl_account_at    <= {ctl_account_at[1], ctl_account_p0};
      ctl_limit_at      <= {ctl_limit_at[3:1], ctl_limit_p0};
      ctl_group_at      <= {ctl_group_at[3:1], ctl_group_p0};
      ctl_write_at      <= {ctl_write_at[3:1], ctl_write_p0};
      ctl_in_range_at   <= {ctl_in_range_at[3:1], ctl_in_range_p0};
    end
  end

  // An event's key up to P4 is whatever the side channel carried, and from P5
  // on the account of its order record.
  assign key_p5_next = event_at[4] ? wot_ev_account_p4 : key_at[4];
  assign key_known_p5_next = event_at[4] ? (wot_ev_valid_p4 & ({1'b0, wot_ev_account_p4} < ACCOUNT_END))
                                         : key_known_at[4];

  integer stage;

  always @(posedge clk) begin
    key_at[1] <= key_p0;
    for (stage = 2; stage <= 4; stage = stage + 1) key_at[stage] <= key_at[stage-1];
    key_at[5] <= key_p5_next;
    for (stage = 6; stage <= 10; stage = stage + 1) key_at[stage] <= key_at[stage-1];
    ctl_data_p1 <= ctl_data_p0[SUR_LIM_W-1:0];
    ctl_data_p2 <= ctl_data_p1;
  end

  // account table, P0
  sur_rec_ram #(
      .DEPTH (ACCOUNTS),
      .DATA_W(SUR_ACC_W)
  ) u_account (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (account_access_p0),
      .we               (ctl_account_p0 & ctl_write_p0),
      .addr             (key_p0[ACC_AW-1:0]),
      .wdata            (ctl_data_p0[SUR_ACC_W-1:0]),
      .rd_data          (account_record_p2),
      .rd_single        (account_single_p2),
      .rd_double        (account_double_p2),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_join       (1'b1),
      .scrub_ready      (unused_record_scrub_ready[0]),
      .scrub_part_single(record_scrub_single[0]),
      .scrub_part_double(record_scrub_double[0]),
      .scrub_word_single(record_scrub_single[0]),
      .scrub_word_double(record_scrub_double[0]),
      .scrub_lap        (account_scrub_lap),
      .scrub_err_valid  (account_scrub_err_valid),
      .scrub_err_addr   (account_scrub_err_addr),
      .scrub_err_double (account_scrub_err_double),
      .init_done        (account_init_done)
  );

  assign account_valid_p2 = account_record_p2[SUR_ACC_VALID];
  assign account_clean_p2 = key_known_at[2] & ~account_double_p2;

  // Limit and group tables, P2. The record names them even when its valid
  // flag is clear, so a new or replace uses them whenever it was read whole.
  assign limit_access_p2  = (new_or_replace_at[2] & account_clean_p2) | (ctl_limit_at[2] & ctl_in_range_at[2]);
  assign group_access_p2  = (new_or_replace_at[2] & account_clean_p2) | (ctl_group_at[2] & ctl_in_range_at[2]);
  assign limit_addr_p2    = ctl_limit_at[2] ? key_at[2][LIM_AW-1:0] : account_record_p2[SUR_ACC_LIMIT+:LIM_AW];
  assign group_addr_p2    = ctl_group_at[2] ? key_at[2][GRP_AW-1:0] : account_record_p2[SUR_ACC_GROUP+:GRP_AW];

  sur_rec_ram #(
      .DEPTH (LIMITS),
      .DATA_W(SUR_LIM_W)
  ) u_limit (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (limit_access_p2),
      .we               (ctl_limit_at[2] & ctl_write_at[2]),
      .addr             (limit_addr_p2),
      .wdata            (ctl_data_p2),
      .rd_data          (limit_record_p4),
      .rd_single        (limit_single_p4),
      .rd_double        (limit_double_p4),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_join       (1'b1),
      .scrub_ready      (unused_record_scrub_ready[1]),
      .scrub_part_single(record_scrub_single[1]),
      .scrub_part_double(record_scrub_double[1]),
      .scrub_word_single(record_scrub_single[1]),
      .scrub_word_double(record_scrub_double[1]),
      .scrub_lap        (limit_scrub_lap),
      .scrub_err_valid  (limit_scrub_err_valid),
      .scrub_err_addr   (limit_scrub_err_addr),
      .scrub_err_double (limit_scrub_err_double),
      .init_done        (limit_init_done)
  );

  sur_rec_ram #(
      .DEPTH (GROUPS),
      .DATA_W(SUR_GRP_W)
  ) u_group (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (group_access_p2),
      .we               (ctl_group_at[2] & ctl_write_at[2]),
      .addr             (group_addr_p2),
      .wdata            (ctl_data_p2[SUR_GRP_W-1:0]),
      .rd_data          (group_record_p4),
      .rd_single        (group_single_p4),
      .rd_double        (group_double_p4),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_join       (1'b1),
      .scrub_ready      (unused_record_scrub_ready[2]),
      .scrub_part_single(record_scrub_single[2]),
      .scrub_part_double(record_scrub_double[2]),
      .scrub_word_single(record_scrub_single[2]),
      .scrub_word_double(record_scrub_double[2]),
      .scrub_lap        (group_scrub_lap),
      .scrub_err_valid  (group_scrub_err_valid),
      .scrub_err_addr   (group_scrub_err_addr),
      .scrub_err_double (group_scrub_err_double),
      .init_done        (group_init_done)
  );

  always @(posedge clk) begin
    limit_addr_at[3]  <= {{(KEY_W - LIM_AW) {1'b0}}, limit_addr_p2};
    limit_addr_at[4]  <= limit_addr_at[3];
    group_addr_at[3]  <= {{(KEY_W - GRP_AW) {1'b0}}, group_addr_p2};
    group_addr_at[4]  <= group_addr_at[3];
    group_index_at[3] <= account_record_p2[SUR_ACC_GROUP+:SUR_GROUP_W];
    group_index_at[4] <= group_index_at[3];
  end

  // check flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_at          <= 7'd0;
      unknown_at      <= 7'd0;
      kill_account_p3 <= 1'b0;
    end else begin
      ecc_at[3]       <= order_at[2] & account_double_p2;
      unknown_at[3]   <= order_at[2] & ~(key_known_at[2] & account_valid_p2);
      kill_account_p3 <= new_or_replace_at[2] & account_record_p2[SUR_ACC_KILL];
      ecc_at[4]       <= ecc_at[3];
      unknown_at[4]   <= unknown_at[3];
      ecc_at[5]       <= ecc_at[4] | (order_at[4] & (limit_double_p4 | group_double_p4));
      unknown_at[9:5] <= unknown_at[8:4];
      ecc_at[9:6]     <= ecc_at[8:5];
    end
  end

  // account fields for the wash and throttle units
  assign map_group_p2        = account_record_p2[SUR_ACC_GROUP+:SUR_GROUP_W];
  assign map_group_known_p2  = order_at[2] & account_clean_p2;
  assign map_account_kill_p3 = kill_account_p3;

  // records for the exposure and wash units at P5
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_p5  <= {SUR_GROUP_W{1'b0}};
      policy_p5 <= {SUR_POLICY_W{1'b0}};
    end else begin
      group_p5  <= group_index_at[4];
      policy_p5 <= group_record_p4[SUR_GRP_POLICY+:SUR_POLICY_W];
    end
  end

  // long-sale flag from the order's own account read, beside the limits
  always @(posedge clk) begin
    limits_p5    <= limit_record_p4;
    long_sale_at <= {long_sale_at[4:3], account_record_p2[SUR_ACC_LONG_SALE]};
  end

  // lock path
  genvar lock_stage;

  generate
    for (lock_stage = 6; lock_stage <= 10; lock_stage = lock_stage + 1) begin : lock_key
      assign lock_word_at[lock_stage] = key_at[lock_stage][LOCK_AW+LOCK_BIT_W-1:LOCK_BIT_W];
    end
  endgenerate

  assign lock_bit_at[9]  = key_at[9][LOCK_BIT_W-1:0];
  assign lock_bit_at[10] = key_at[10][LOCK_BIT_W-1:0];
  // A cancel or an event reads its lock word only to be able to lock the
  // account. It does not use the word, so an error there neither rejects it
  // nor is reported.
  assign lock_use_at     = (order_at | event_at | lock_clear_at | lock_read_at) & key_known_at;
  assign lock_counts_at  = lock_use_at[10:9] & ~(order_at[10:9] & ~new_or_replace_at[10:9]) & ~event_at[10:9];
  // A lock clear is a control slot operation, and those always commit, so the
  // write enable is taken from registers alone and vdt_commit_p11 stays out of
  // the write lookup and bank grant of the lock table. The bound checker holds
  // the unit to that promise.
  assign lock_write_en   = lock_write_always_q | lock_write_commit_q;

  sur_tbl #(
      .DEPTH      (LOCK_WORDS),
      .DATA_W     (LOCK_BITS),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (lock_use_at[LOCK_READ_STAGE]),
      .rd_addr          (lock_word_at[LOCK_READ_STAGE]),
      .rd_valid         (unused_lock_rd_valid),
      .rd_data          (lock_rd_data),
      .rd_single        (lock_rd_single),
      .rd_double        (lock_rd_double),
      .wr_en            (lock_write_en),
      .wr_addr          (lock_write_addr_q),
      .wr_data          (lock_write_data_q),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (lock_scrub_lap),
      .scrub_ready      (unused_scrub_ready),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .err_valid        (lock_err_valid),
      .err_addr         (lock_err_addr),
      .err_double       (lock_err_double),
      .err_syndrome     (unused_err_syndrome),
      .err_scrub        (lock_err_scrub),
      .stall_req        (lock_stall),
      .init_done        (lock_init_done)
  );

  // Every stage from the read to P10 watches the write at P11, because the
  // read does not see a write issued in its own cycle or later.
  function lock_hit;
    input use_lock;
    input [LOCK_AW-1:0] word;
    input write_en;
    input [LOCK_AW-1:0] write_addr;
    begin
      lock_hit = use_lock & write_en & (write_addr == word);
    end
  endfunction

  assign view_p6 = lock_view(
      lock_hit(
          lock_use_at[6], lock_word_at[6], lock_write_en, lock_write_addr_q
      ),
      LOCK_DATA_STAGE == 6,
      {VIEW_W{1'b0}},
      lock_write_data_q,
      lock_rd_data,
      lock_rd_single,
      lock_rd_double
  );
  assign view_p7 = lock_view(
      lock_hit(
          lock_use_at[7], lock_word_at[7], lock_write_en, lock_write_addr_q
      ),
      LOCK_DATA_STAGE == 7,
      view_at7,
      lock_write_data_q,
      lock_rd_data,
      lock_rd_single,
      lock_rd_double
  );
  assign view_p8 = lock_view(
      lock_hit(
          lock_use_at[8], lock_word_at[8], lock_write_en, lock_write_addr_q
      ),
      LOCK_DATA_STAGE == 8,
      view_at8,
      lock_write_data_q,
      lock_rd_data,
      lock_rd_single,
      lock_rd_double
  );
  assign view_p9 = lock_view(
      lock_hit(
          lock_use_at[9], lock_word_at[9], lock_write_en, lock_write_addr_q
      ),
      LOCK_DATA_STAGE == 9,
      view_at9,
      lock_write_data_q,
      lock_rd_data,
      lock_rd_single,
      lock_rd_double
  );
  assign view_p10 = lock_view(
      lock_hit(
          lock_use_at[10], lock_word_at[10], lock_write_en, lock_write_addr_q
      ),
      LOCK_DATA_STAGE == 10,
      view_at10,
      lock_write_data_q,
      lock_rd_data,
      lock_rd_single,
      lock_rd_double
  );

  always @(posedge clk) begin
    view_at7  <= view_p6;
    view_at8  <= view_p7;
    view_at9  <= view_p8;
    view_at10 <= view_p9;
  end

  // The operation one ahead writes its lock word in the next cycle, after our
  // reason is registered. We apply that write here already: an order writes
  // on a double-bit error, known from the P10 flags, an event on one in a word
  // it uses whether it commits or not, and a lock clear always commits because
  // control slot operations always do.
  assign dbe_any_p10 = map_dbe_q | ari_dbe_p10 | wot_dbe_p10 | exp_dbe_p10 | wsh_dbe_p10 | thr_dbe_p10;
  assign event_lock_p10 = event_at[10] & wot_used_p10 & (wot_dbe_p10 | exp_dbe_p10 | wsh_dbe_p10);
  assign ahead_sets = order_at[10] | event_at[10];
  assign ahead_writes = lock_use_at[10] & ((order_at[10] & dbe_any_p10) | event_lock_p10 | lock_clear_at[10]);
  assign ahead_same_word = ahead_writes & lock_use_at[9] & (lock_word_at[10] == lock_word_at[9]);
  assign ahead_same_bit = (lock_bit_at[10] == lock_bit_at[9]);
  assign ahead_double = view_p10[VIEW_DOUBLE];
  assign lock_word_p9 = view_p9[LOCK_BITS-1:0];
  assign base_bit_p9 = lock_word_p9[lock_bit_at[9]];
  assign predicted_bit_p9 = ahead_sets ? (ahead_double | ahead_same_bit | base_bit_p9)
                                         : (~ahead_same_bit & (ahead_double | base_bit_p9));
  assign locked_p9 = ahead_same_word ? predicted_bit_p9 : base_bit_p9;
  assign lock_double_p9 = lock_counts_at[9] & view_p9[VIEW_DOUBLE] & ~ahead_same_word;

  // reason
  assign ecc_p9 = ecc_at[9] | lock_double_p9;

  always @* begin
    reason_p9 = SUR_RSN_NONE;
    if (order_at[9]) begin
      if (ecc_p9) reason_p9 = SUR_RSN_ECC;
      else if (unknown_at[9]) reason_p9 = SUR_RSN_ACCOUNT_UNKNOWN;
      else if (new_or_replace_at[9]) begin
        if (lock_use_at[9] & locked_p9) reason_p9 = SUR_RSN_ACCOUNT_LOCKED;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_fail_q   <= 1'b0;
      map_reason_q <= SUR_RSN_NONE;
      map_dbe_q    <= 1'b0;
      locked_at10  <= 1'b0;
    end else begin
      map_fail_q   <= (reason_p9 != SUR_RSN_NONE);
      map_reason_q <= reason_p9;
      map_dbe_q    <= order_at[9] & ecc_p9;
      locked_at10  <= locked_p9 | lock_double_p9;
    end
  end

  // lock write at P11
  assign lock_mask_p10 = {{(LOCK_BITS - 1) {1'b0}}, 1'b1} << lock_bit_at[10];
  assign lock_word_p10 = view_p10[LOCK_BITS-1:0];
  assign lock_double_p10 = view_p10[VIEW_DOUBLE];
  assign lock_single_p10 = view_p10[VIEW_SINGLE];
  assign lock_new_word_p10 = ahead_sets
                           ? (lock_double_p10 ? {LOCK_BITS{1'b1}} : (lock_word_p10 | lock_mask_p10))
                           : (lock_double_p10 ? ~lock_mask_p10 : (lock_word_p10 & ~lock_mask_p10));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_write_always_q <= 1'b0;
      lock_write_commit_q <= 1'b0;
    end else begin
      lock_write_always_q <= lock_use_at[10] & ((order_at[10] & dbe_any_p10) | event_lock_p10);
      lock_write_commit_q <= lock_use_at[10] & lock_clear_at[10];
    end
  end

  always @(posedge clk) begin
    lock_write_addr_q <= lock_word_at[10];
    lock_write_data_q <= lock_new_word_p10;
  end

  // Lock errors are reported as the operation sees its word, after every
  // write ahead of it, so a word rewritten in flight reports nothing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_report_q        <= 1'b0;
      lock_report_double_q <= 1'b0;
      lock_report_addr_q   <= {LOCK_AW{1'b0}};
    end else begin
      lock_report_q        <= lock_counts_at[10] & (lock_single_p10 | lock_double_p10);
      lock_report_double_q <= lock_double_p10;
      lock_report_addr_q   <= lock_word_at[10];
    end
  end

  // control results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_done_q   <= 1'b0;
      ctl_rdata_q  <= {SUR_LIM_W{1'b0}};
      ctl_status_q <= 4'd0;
    end else begin
      ctl_done_q <= ctl_account_at[2] | ctl_limit_at[4] | ctl_group_at[4] | lock_clear_at[10] | lock_read_at[10];
      if (ctl_account_at[2]) begin
        ctl_rdata_q <= (ctl_write_at[2] | ~ctl_in_range_at[2])
                     ? {SUR_LIM_W{1'b0}}
                     : {{(SUR_LIM_W - SUR_ACC_W){1'b0}}, account_record_p2};
        ctl_status_q <= {~ctl_in_range_at[2], 1'b0, account_single_p2, account_double_p2};
      end else if (ctl_limit_at[4]) begin
        ctl_rdata_q  <= (ctl_write_at[4] | ~ctl_in_range_at[4]) ? {SUR_LIM_W{1'b0}} : limit_record_p4;
        ctl_status_q <= {~ctl_in_range_at[4], 1'b0, limit_single_p4, limit_double_p4};
      end else if (ctl_group_at[4]) begin
        ctl_rdata_q <= (ctl_write_at[4] | ~ctl_in_range_at[4])
                     ? {SUR_LIM_W{1'b0}}
                     : {{(SUR_LIM_W - SUR_GRP_W){1'b0}}, group_record_p4};
        ctl_status_q <= {~ctl_in_range_at[4], 1'b0, group_single_p4, group_double_p4};
      end else begin
        ctl_rdata_q <= {{(SUR_LIM_W - 1) {1'b0}}, lock_read_at[10] & key_known_at[10] & locked_at10};
        ctl_status_q <= {
          ~key_known_at[10], 1'b0, key_known_at[10] & lock_single_p10, key_known_at[10] & lock_double_p10
        };
      end
    end
  end

  // ECC reports. The lock table reports its operation reads on its own
  // port too, but an operation counts its lock word only as it sees it after
  // the writes ahead, so only the scrub findings of that port are taken.
  assign report_push = {
    lock_report_q,
    group_single_p4 | group_double_p4,
    limit_single_p4 | limit_double_p4,
    account_single_p2 | account_double_p2
  };
  assign report_data = {
    {{(16 - LOCK_AW) {1'b0}}, lock_report_addr_q, SUR_TID_LOCK, lock_report_double_q},
    {group_addr_at[4], SUR_TID_GROUP, group_double_p4},
    {limit_addr_at[4], SUR_TID_LIMIT, limit_double_p4},
    {key_at[2], SUR_TID_ACCOUNT, account_double_p2}
  };

  assign scrub_push = {
    lock_err_valid & lock_err_scrub, group_scrub_err_valid, limit_scrub_err_valid, account_scrub_err_valid
  };
  assign scrub_data = {
    {{(16 - LOCK_AW) {1'b0}}, lock_err_addr, SUR_TID_LOCK, lock_err_double},
    {{(16 - GRP_AW) {1'b0}}, group_scrub_err_addr, SUR_TID_GROUP, group_scrub_err_double},
    {{(16 - LIM_AW) {1'b0}}, limit_scrub_err_addr, SUR_TID_LIMIT, limit_scrub_err_double},
    {{(16 - ACC_AW) {1'b0}}, account_scrub_err_addr, SUR_TID_ACCOUNT, account_scrub_err_double}
  };

  sur_ecc_q #(
      .SOURCES    (REPORT_SOURCES),
      .SCRUBS     (REPORT_SCRUBS),
      .DEPTH      (REPORT_DEPTH),
      .STALL_LEVEL(REPORT_STALL),
      .SCRUB_LEVEL(REPORT_SCRUB_LEVEL)
  ) u_reports (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (report_push),
      .push_data (report_data),
      .scrub_push(scrub_push),
      .scrub_data(scrub_data),
      .scrub_hold(scrub_hold),
      .out_valid (report_valid),
      .out_data  (report_out),
      .stall     (report_stall),
      .lost      (unused_report_lost)
  );

  // scrub lap once every table has ended a walk
  assign scrub_laps = {lock_scrub_lap, group_scrub_lap, limit_scrub_lap, account_scrub_lap};

  sur_lap_join #(
      .WIDTH(SCRUB_TABLES)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  (scrub_laps),
      .all_seen(unused_all_seen),
      .lap_out (map_scrub_lap)
  );

  // outputs
  assign map_group_p5     = group_p5;
  assign map_policy_p5    = policy_p5;
  assign map_limits_p5    = limits_p5;
  assign map_long_sale_p5 = long_sale_at[5];
  assign map_fail_p10     = map_fail_q;
  assign map_reason_p10   = map_reason_q;
  assign map_dbe_p10      = map_dbe_q;
  assign map_stall        = lock_stall | report_stall;
  assign map_init_done    = account_init_done & limit_init_done & group_init_done & lock_init_done;
  assign map_ctl_done     = ctl_done_q;
  assign map_ctl_rdata    = {{(SUR_CTL_DATA_W - SUR_LIM_W) {1'b0}}, ctl_rdata_q};
  assign map_ctl_status   = ctl_status_q;
  assign map_ecc_valid    = report_valid;
  assign map_ecc_double   = report_out[SUR_ER_DOUBLE];
  assign map_ecc_table    = report_out[SUR_ER_TABLE+:SUR_TID_W];
  assign map_ecc_addr     = report_out[SUR_ER_ADDR+:16];

`ifndef SYNTHESIS
  // Read-back of an account's lock bit for testbenches, on a quiet table
  task peek_lock;
    input integer account;
    output locked;
    reg [LOCK_BITS-1:0] word;
    begin
      u_lock.peek_data(account >> LOCK_BIT_W, word);
      locked = word[account%LOCK_BITS];
    end
  endtask
`endif

endmodule
