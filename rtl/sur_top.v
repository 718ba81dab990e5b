// Surin-PTR pre-trade risk gate top level
module sur_top #(
    parameter ACCOUNTS   = 16384,
    parameter GROUPS     = 4096,
    parameter LIMITS     = 4096,
    parameter SYMBOLS    = 16384,
    parameter ORDERS     = 32768,
    parameter INDEX_SETS = 8192,
    parameter POS_SETS   = 16384,
    parameter WASH_SETS  = 4096
) (
  clk,
  rst_n,
  time_ns,
  s_ord_tvalid,
  s_ord_tready,
  s_ord_tdata,
  s_ord_tlast,
  s_ord_tuser,
  s_evt_tvalid,
  s_evt_tready,
  s_evt_tdata,
  s_evt_tlast,
  s_evt_tuser,
  m_egr_tvalid,
  m_egr_tready,
  m_egr_tdata,
  m_egr_tlast,
  m_egr_tdest,
  m_egr_tuser,
  m_rej_tvalid,
  m_rej_tready,
  m_rej_tdata,
  m_rej_tlast,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_awaddr,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_bresp,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_araddr,
  s_axil_rvalid,
  s_axil_rready,
  s_axil_rdata,
  s_axil_rresp,
  irq
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input [63:0] time_ns;

  // order ingress
  input s_ord_tvalid;
  output s_ord_tready;
  input [255:0] s_ord_tdata;
  input s_ord_tlast;
  input [4:0] s_ord_tuser;

  // drop-copy and reference-price events
  input s_evt_tvalid;
  output s_evt_tready;
  input [255:0] s_evt_tdata;
  input s_evt_tlast;
  input [0:0] s_evt_tuser;

  // egress to the exchange side
  output m_egr_tvalid;
  input m_egr_tready;
  output [255:0] m_egr_tdata;
  output m_egr_tlast;
  output [3:0] m_egr_tdest;
  output [31:0] m_egr_tuser;

  // rejects, alarms and notices
  output m_rej_tvalid;
  input m_rej_tready;
  output [127:0] m_rej_tdata;
  output m_rej_tlast;

  // control
  input s_axil_awvalid;
  output s_axil_awready;
  input [15:0] s_axil_awaddr;
  input s_axil_wvalid;
  output s_axil_wready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  output s_axil_bvalid;
  input s_axil_bready;
  output [1:0] s_axil_bresp;
  input s_axil_arvalid;
  output s_axil_arready;
  input [15:0] s_axil_araddr;
  output s_axil_rvalid;
  input s_axil_rready;
  output [31:0] s_axil_rdata;
  output [1:0] s_axil_rresp;

  output irq;

  wire rst_n_sync;

  // launch bus
  wire op_valid_p0;
  wire [SUR_OP_W-1:0] op_kind_p0;
  wire [SUR_REASON_W-1:0] op_reason_p0;
  wire [SUR_SESSION_W-1:0] op_session_p0;
  wire [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  wire [SUR_SETS_W-1:0] op_sets_p0;
  wire [SUR_TIME_W-1:0] op_time_p0;
  wire [SUR_STAMP_W-1:0] op_stamp_p0;
  wire ctl_valid_p0;
  wire [SUR_TID_W-1:0] ctl_table_p0;
  wire ctl_write_p0;
  wire [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  wire [SUR_CTL_DATA_W-1:0] ctl_data_p0;

  // ingress to launch
  wire ing_valid_c2;
  wire [SUR_OP_W-1:0] ing_kind_c2;
  wire [SUR_REASON_W-1:0] ing_reason_c2;
  wire [SUR_SESSION_W-1:0] ing_session_c2;
  wire [SUR_DESC_KEEP_W-1:0] ing_desc_c2;
  wire [SUR_SETS_W-1:0] ing_sets_c2;
  wire ing_busy;
  wire [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;
  wire evt_order_hold;
  wire evt_init_done;
  wire [SUR_STAMP_W-1:0] evt_stamp;
  wire evt_ctl_ack;

  // unit results
  wire [SUR_GROUP_W-1:0] map_group_p2;
  wire map_group_known_p2;
  wire map_account_kill_p3;
  wire [SUR_GROUP_W-1:0] map_group_p5;
  wire [SUR_POLICY_W-1:0] map_policy_p5;
  wire [SUR_LIM_W-1:0] map_limits_p5;
  wire map_long_sale_p5;
  wire map_fail_p10;
  wire [SUR_REASON_W-1:0] map_reason_p10;
  wire map_dbe_p10;
  wire map_stall;
  wire map_init_done;
  wire [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  wire [SUR_PRICE_W-1:0] ari_price_p9;
  wire ari_fail_p10;
  wire [SUR_REASON_W-1:0] ari_reason_p10;
  wire ari_dbe_p10;
  wire ari_init_done;
  wire ari_stall;
  wire [SUR_TOKEN_W-1:0] wot_token_p11;
  wire [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  wire wot_fail_p10;
  wire [SUR_REASON_W-1:0] wot_reason_p10;
  wire [31:0] wot_detail_p10;
  wire wot_used_p10;
  wire wot_dbe_p10;
  wire wot_close_p10;
  wire wot_unmark_p10;
  wire wot_ev_valid_p4;
  wire [SUR_ACCT_FIELD_W-1:0] wot_ev_account_p4;
  wire [SUR_SYM_FIELD_W-1:0] wot_ev_symbol_p4;
  wire wot_ev_sell_p4;
  wire wot_ev_short_p4;
  wire [SUR_NOTIONAL_W-1:0] wot_ev_amount_p9;
  wire [1:0] wot_ev_close_p9;
  wire [2*SUR_QTY_W-1:0] wot_ev_leaves_p9;
  wire [2*SUR_NOTIONAL_W-1:0] wot_ev_reserved_p9;
  wire wot_stall;
  wire wot_init_done;
  wire exp_fail_p10;
  wire [SUR_REASON_W-1:0] exp_reason_p10;
  wire exp_dbe_p10;
  wire exp_stall;
  wire exp_init_done;
  wire wsh_fail_p10;
  wire [SUR_REASON_W-1:0] wsh_reason_p10;
  wire wsh_dbe_p10;
  wire wsh_cancel_p10;
  wire [SUR_WASH_SLOTS-1:0] wsh_cancel_mask_p11;
  wire [SUR_WASH_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  wire wsh_stall;
  wire wsh_init_done;
  wire thr_fail_p10;
  wire [SUR_REASON_W-1:0] thr_reason_p10;
  wire thr_dbe_p10;
  wire thr_stall;
  wire thr_init_done;
  wire vdt_commit_p11;
  wire vdt_mark_p11;
  wire [SUR_REASON_W-1:0] vdt_reason_p11;
  wire vdt_credit_ok;
  wire vdt_count_valid;
  wire vdt_ntc_drop;
  wire [SUR_REASON_W-1:0] vdt_count_reason;
  wire vdt_alarm_valid;
  wire [SUR_REASON_W-1:0] vdt_alarm_code;

  // control results and ECC reports
  wire map_ctl_done;
  wire [SUR_CTL_DATA_W-1:0] map_ctl_rdata;
  wire [3:0] map_ctl_status;
  wire ari_ctl_done;
  wire [SUR_CTL_DATA_W-1:0] ari_ctl_rdata;
  wire [3:0] ari_ctl_status;
  wire wot_ctl_done;
  wire [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  wire [3:0] wot_ctl_status;
  wire exp_ctl_done;
  wire [SUR_CTL_DATA_W-1:0] exp_ctl_rdata;
  wire [3:0] exp_ctl_status;
  wire wsh_ctl_done;
  wire [SUR_CTL_DATA_W-1:0] wsh_ctl_rdata;
  wire [3:0] wsh_ctl_status;
  wire map_ecc_valid;
  wire map_ecc_double;
  wire [SUR_TID_W-1:0] map_ecc_table;
  wire [15:0] map_ecc_addr;
  wire ari_ecc_valid;
  wire ari_ecc_double;
  wire [SUR_TID_W-1:0] ari_ecc_table;
  wire [15:0] ari_ecc_addr;
  wire wot_ecc_valid;
  wire wot_ecc_double;
  wire [SUR_TID_W-1:0] wot_ecc_table;
  wire [15:0] wot_ecc_addr;
  wire exp_ecc_valid;
  wire exp_ecc_double;
  wire [SUR_TID_W-1:0] exp_ecc_table;
  wire [15:0] exp_ecc_addr;
  wire wsh_ecc_valid;
  wire wsh_ecc_double;
  wire [SUR_TID_W-1:0] wsh_ecc_table;
  wire [15:0] wsh_ecc_addr;
  wire thr_ecc_valid;
  wire thr_ecc_double;
  wire [SUR_TID_W-1:0] thr_ecc_table;
  wire [15:0] thr_ecc_addr;

  // control registers
  wire csr_global_kill;
  wire [SUR_SESSIONS-1:0] csr_session_kill;
  wire [SUR_TIME_W-1:0] csr_stale_ns;
  wire [SUR_TIME_W-1:0] csr_repeat_ns;
  wire [31:0] csr_thr_interval;
  wire csr_thr_interval_we;
  wire [31:0] csr_thr_sess;
  wire [31:0] csr_thr_acct;
  wire csr_seq_we;
  wire [SUR_SESSION_W-1:0] csr_seq_session;
  wire [SUR_SEQ_W-1:0] csr_seq_value;
  wire csr_ctl_req;
  wire [SUR_OP_W-1:0] csr_ctl_kind;
  wire [SUR_TID_W-1:0] csr_ctl_table;
  wire csr_ctl_write;
  wire [SUR_CTL_ADDR_W-1:0] csr_ctl_addr;
  wire [SUR_CTL_DATA_W-1:0] csr_ctl_data;
  wire csr_ntc_valid;
  wire [127:0] csr_ntc_data;
  wire csr_scrub_en;

  // scrub laps and the bucket command
  wire map_scrub_lap;
  wire ari_scrub_lap;
  wire wot_scrub_lap;
  wire exp_scrub_lap;
  wire wsh_scrub_lap;
  wire thr_scrub_lap;
  wire thr_ctl_done;
  wire [3:0] thr_ctl_status;

  wire tbl_stall = ari_stall | map_stall | wot_stall | exp_stall | wsh_stall | thr_stall;
  wire tbl_init_done = map_init_done & ari_init_done & wot_init_done & exp_init_done & wsh_init_done & thr_init_done;

  sur_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(rst_n_sync)
  );

  sur_ing u_ing (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .s_ord_tvalid   (s_ord_tvalid),
      .s_ord_tready   (s_ord_tready),
      .s_ord_tdata    (s_ord_tdata),
      .s_ord_tlast    (s_ord_tlast),
      .s_ord_tuser    (s_ord_tuser),
      .evt_order_hold (evt_order_hold),
      .vdt_credit_ok  (vdt_credit_ok),
      .csr_seq_we     (csr_seq_we),
      .csr_seq_session(csr_seq_session),
      .csr_seq_value  (csr_seq_value),
      .ing_valid_c2   (ing_valid_c2),
      .ing_kind_c2    (ing_kind_c2),
      .ing_reason_c2  (ing_reason_c2),
      .ing_session_c2 (ing_session_c2),
      .ing_desc_c2    (ing_desc_c2),
      .ing_sets_c2    (ing_sets_c2),
      .ing_busy       (ing_busy),
      .ing_seq_expect (ing_seq_expect)
  );

  sur_evt #(
      .SYMBOLS(SYMBOLS)
  ) u_evt (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .time_ns       (time_ns),
      .s_evt_tvalid  (s_evt_tvalid),
      .s_evt_tready  (s_evt_tready),
      .s_evt_tdata   (s_evt_tdata),
      .s_evt_tlast   (s_evt_tlast),
      .s_evt_tuser   (s_evt_tuser),
      .ing_valid_c2  (ing_valid_c2),
      .ing_kind_c2   (ing_kind_c2),
      .ing_reason_c2 (ing_reason_c2),
      .ing_session_c2(ing_session_c2),
      .ing_desc_c2   (ing_desc_c2),
      .ing_sets_c2   (ing_sets_c2),
      .ing_busy      (ing_busy),
      .csr_ctl_req   (csr_ctl_req),
      .csr_ctl_kind  (csr_ctl_kind),
      .csr_ctl_table (csr_ctl_table),
      .csr_ctl_write (csr_ctl_write),
      .csr_ctl_addr  (csr_ctl_addr),
      .csr_ctl_data  (csr_ctl_data),
      .tbl_stall     (tbl_stall),
      .tbl_init_done (tbl_init_done),
      .op_valid_p0   (op_valid_p0),
      .op_kind_p0    (op_kind_p0),
      .op_reason_p0  (op_reason_p0),
      .op_session_p0 (op_session_p0),
      .op_desc_p0    (op_desc_p0),
      .op_sets_p0    (op_sets_p0),
      .op_time_p0    (op_time_p0),
      .op_stamp_p0   (op_stamp_p0),
      .ctl_valid_p0  (ctl_valid_p0),
      .ctl_table_p0  (ctl_table_p0),
      .ctl_write_p0  (ctl_write_p0),
      .ctl_addr_p0   (ctl_addr_p0),
      .ctl_data_p0   (ctl_data_p0),
      .evt_ctl_ack   (evt_ctl_ack),
      .evt_order_hold(evt_order_hold),
      .evt_init_done (evt_init_done),
      .evt_stamp     (evt_stamp)
  );

  sur_map #(
      .ACCOUNTS(ACCOUNTS),
      .GROUPS  (GROUPS),
      .LIMITS  (LIMITS)
  ) u_map (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .op_valid_p0        (op_valid_p0),
      .op_kind_p0         (op_kind_p0),
      .op_desc_p0         (op_desc_p0),
      .ctl_valid_p0       (ctl_valid_p0),
      .ctl_table_p0       (ctl_table_p0),
      .ctl_write_p0       (ctl_write_p0),
      .ctl_addr_p0        (ctl_addr_p0),
      .ctl_data_p0        (ctl_data_p0),
      .wot_ev_valid_p4    (wot_ev_valid_p4),
      .wot_ev_account_p4  (wot_ev_account_p4),
      .ari_dbe_p10        (ari_dbe_p10),
      .wot_used_p10       (wot_used_p10),
      .wot_dbe_p10        (wot_dbe_p10),
      .exp_dbe_p10        (exp_dbe_p10),
      .wsh_dbe_p10        (wsh_dbe_p10),
      .thr_dbe_p10        (thr_dbe_p10),
      .vdt_commit_p11     (vdt_commit_p11),
      .map_group_p2       (map_group_p2),
      .map_group_known_p2 (map_group_known_p2),
      .map_account_kill_p3(map_account_kill_p3),
      .map_group_p5       (map_group_p5),
      .map_policy_p5      (map_policy_p5),
      .map_limits_p5      (map_limits_p5),
      .map_long_sale_p5   (map_long_sale_p5),
      .map_fail_p10       (map_fail_p10),
      .map_reason_p10     (map_reason_p10),
      .map_dbe_p10        (map_dbe_p10),
      .map_stall          (map_stall),
      .map_init_done      (map_init_done),
      .map_ctl_done       (map_ctl_done),
      .map_ctl_rdata      (map_ctl_rdata),
      .map_ctl_status     (map_ctl_status),
      .map_ecc_valid      (map_ecc_valid),
      .map_ecc_double     (map_ecc_double),
      .map_ecc_table      (map_ecc_table),
      .map_ecc_addr       (map_ecc_addr),
      .csr_scrub_en       (csr_scrub_en),
      .map_scrub_lap      (map_scrub_lap)
  );

  sur_arith #(
      .SYMBOLS(SYMBOLS)
  ) u_arith (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .op_valid_p0    (op_valid_p0),
      .op_kind_p0     (op_kind_p0),
      .op_desc_p0     (op_desc_p0),
      .op_time_p0     (op_time_p0),
      .ctl_valid_p0   (ctl_valid_p0),
      .ctl_table_p0   (ctl_table_p0),
      .ctl_write_p0   (ctl_write_p0),
      .ctl_addr_p0    (ctl_addr_p0),
      .ctl_data_p0    (ctl_data_p0),
      .csr_stale_ns   (csr_stale_ns),
      .map_limits_p5  (map_limits_p5),
      .ari_notional_p9(ari_notional_p9),
      .ari_price_p9   (ari_price_p9),
      .ari_fail_p10   (ari_fail_p10),
      .ari_reason_p10 (ari_reason_p10),
      .ari_dbe_p10    (ari_dbe_p10),
      .ari_init_done  (ari_init_done),
      .ari_stall      (ari_stall),
      .ari_ctl_done   (ari_ctl_done),
      .ari_ctl_rdata  (ari_ctl_rdata),
      .ari_ctl_status (ari_ctl_status),
      .ari_ecc_valid  (ari_ecc_valid),
      .ari_ecc_double (ari_ecc_double),
      .ari_ecc_table  (ari_ecc_table),
      .ari_ecc_addr   (ari_ecc_addr),
      .csr_scrub_en   (csr_scrub_en),
      .ari_scrub_lap  (ari_scrub_lap)
  );

  sur_wot #(
      .ORDERS    (ORDERS),
      .INDEX_SETS(INDEX_SETS)
  ) u_wot (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .op_valid_p0       (op_valid_p0),
      .op_kind_p0        (op_kind_p0),
      .op_session_p0     (op_session_p0),
      .op_desc_p0        (op_desc_p0),
      .op_sets_p0        (op_sets_p0),
      .ctl_table_p0      (ctl_table_p0),
      .ctl_addr_p0       (ctl_addr_p0),
      .ctl_data_p0       (ctl_data_p0),
      .ari_notional_p9   (ari_notional_p9),
      .ari_price_p9      (ari_price_p9),
      .vdt_commit_p11    (vdt_commit_p11),
      .wot_token_p11     (wot_token_p11),
      .wot_orig_token_p11(wot_orig_token_p11),
      .wot_ev_valid_p4   (wot_ev_valid_p4),
      .wot_ev_account_p4 (wot_ev_account_p4),
      .wot_ev_symbol_p4  (wot_ev_symbol_p4),
      .wot_ev_sell_p4    (wot_ev_sell_p4),
      .wot_ev_short_p4   (wot_ev_short_p4),
      .wot_ev_amount_p9  (wot_ev_amount_p9),
      .wot_ev_close_p9   (wot_ev_close_p9),
      .wot_ev_leaves_p9  (wot_ev_leaves_p9),
      .wot_ev_reserved_p9(wot_ev_reserved_p9),
      .wot_fail_p10      (wot_fail_p10),
      .wot_reason_p10    (wot_reason_p10),
      .wot_detail_p10    (wot_detail_p10),
      .wot_used_p10      (wot_used_p10),
      .wot_dbe_p10       (wot_dbe_p10),
      .wot_close_p10     (wot_close_p10),
      .wot_unmark_p10    (wot_unmark_p10),
      .wot_stall         (wot_stall),
      .wot_init_done     (wot_init_done),
      .wot_ctl_done      (wot_ctl_done),
      .wot_ctl_rdata     (wot_ctl_rdata),
      .wot_ctl_status    (wot_ctl_status),
      .wot_ecc_valid     (wot_ecc_valid),
      .wot_ecc_double    (wot_ecc_double),
      .wot_ecc_table     (wot_ecc_table),
      .wot_ecc_addr      (wot_ecc_addr),
      .csr_scrub_en      (csr_scrub_en),
      .wot_scrub_lap     (wot_scrub_lap)
  );

  sur_exp #(
      .ACCOUNTS(ACCOUNTS),
      .SYMBOLS (SYMBOLS),
      .POS_SETS(POS_SETS)
  ) u_exp (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .op_valid_p0       (op_valid_p0),
      .op_kind_p0        (op_kind_p0),
      .op_desc_p0        (op_desc_p0),
      .ctl_addr_p0       (ctl_addr_p0),
      .ctl_data_p0       (ctl_data_p0),
      .map_group_p5      (map_group_p5),
      .map_limits_p5     (map_limits_p5),
      .map_long_sale_p5  (map_long_sale_p5),
      .ari_notional_p9   (ari_notional_p9),
      .wot_ev_valid_p4   (wot_ev_valid_p4),
      .wot_ev_account_p4 (wot_ev_account_p4),
      .wot_ev_symbol_p4  (wot_ev_symbol_p4),
      .wot_ev_sell_p4    (wot_ev_sell_p4),
      .wot_ev_short_p4   (wot_ev_short_p4),
      .wot_ev_close_p9   (wot_ev_close_p9),
      .wot_ev_leaves_p9  (wot_ev_leaves_p9),
      .wot_ev_reserved_p9(wot_ev_reserved_p9),
      .wot_ev_amount_p9  (wot_ev_amount_p9),
      .vdt_commit_p11    (vdt_commit_p11),
      .exp_fail_p10      (exp_fail_p10),
      .exp_reason_p10    (exp_reason_p10),
      .exp_dbe_p10       (exp_dbe_p10),
      .exp_stall         (exp_stall),
      .exp_init_done     (exp_init_done),
      .exp_ctl_done      (exp_ctl_done),
      .exp_ctl_rdata     (exp_ctl_rdata),
      .exp_ctl_status    (exp_ctl_status),
      .exp_ecc_valid     (exp_ecc_valid),
      .exp_ecc_double    (exp_ecc_double),
      .exp_ecc_table     (exp_ecc_table),
      .exp_ecc_addr      (exp_ecc_addr),
      .csr_scrub_en      (csr_scrub_en),
      .exp_scrub_lap     (exp_scrub_lap)
  );

  sur_wsh #(
      .SYMBOLS  (SYMBOLS),
      .ORDERS   (ORDERS),
      .WASH_SETS(WASH_SETS)
  ) u_wsh (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .op_valid_p0         (op_valid_p0),
      .op_kind_p0          (op_kind_p0),
      .op_session_p0       (op_session_p0),
      .op_desc_p0          (op_desc_p0),
      .ctl_table_p0        (ctl_table_p0),
      .ctl_addr_p0         (ctl_addr_p0),
      .ctl_data_p0         (ctl_data_p0),
      .map_group_p2        (map_group_p2),
      .map_group_known_p2  (map_group_known_p2),
      .map_policy_p5       (map_policy_p5),
      .wot_token_p11       (wot_token_p11),
      .wot_close_p10       (wot_close_p10),
      .wot_unmark_p10      (wot_unmark_p10),
      .vdt_commit_p11      (vdt_commit_p11),
      .vdt_mark_p11        (vdt_mark_p11),
      .wsh_fail_p10        (wsh_fail_p10),
      .wsh_reason_p10      (wsh_reason_p10),
      .wsh_dbe_p10         (wsh_dbe_p10),
      .wsh_cancel_p10      (wsh_cancel_p10),
      .wsh_cancel_mask_p11 (wsh_cancel_mask_p11),
      .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
      .wsh_stall           (wsh_stall),
      .wsh_init_done       (wsh_init_done),
      .wsh_ctl_done        (wsh_ctl_done),
      .wsh_ctl_rdata       (wsh_ctl_rdata),
      .wsh_ctl_status      (wsh_ctl_status),
      .wsh_ecc_valid       (wsh_ecc_valid),
      .wsh_ecc_double      (wsh_ecc_double),
      .wsh_ecc_table       (wsh_ecc_table),
      .wsh_ecc_addr        (wsh_ecc_addr),
      .csr_scrub_en        (csr_scrub_en),
      .wsh_scrub_lap       (wsh_scrub_lap)
  );

  sur_thr #(
      .ACCOUNTS(ACCOUNTS)
  ) u_thr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .op_valid_p0        (op_valid_p0),
      .op_kind_p0         (op_kind_p0),
      .op_session_p0      (op_session_p0),
      .op_desc_p0         (op_desc_p0),
      .op_time_p0         (op_time_p0),
      .ctl_table_p0       (ctl_table_p0),
      .ctl_addr_p0        (ctl_addr_p0),
      .time_ns            (time_ns),
      .evt_init_done      (evt_init_done),
      .csr_global_kill    (csr_global_kill),
      .csr_session_kill   (csr_session_kill),
      .csr_thr_interval   (csr_thr_interval),
      .csr_thr_interval_we(csr_thr_interval_we),
      .csr_thr_sess       (csr_thr_sess),
      .csr_thr_acct       (csr_thr_acct),
      .csr_repeat_ns      (csr_repeat_ns),
      .map_account_kill_p3(map_account_kill_p3),
      .vdt_commit_p11     (vdt_commit_p11),
      .vdt_reason_p11     (vdt_reason_p11),
      .thr_fail_p10       (thr_fail_p10),
      .thr_reason_p10     (thr_reason_p10),
      .thr_dbe_p10        (thr_dbe_p10),
      .thr_stall          (thr_stall),
      .thr_init_done      (thr_init_done),
      .thr_ecc_valid      (thr_ecc_valid),
      .thr_ecc_double     (thr_ecc_double),
      .thr_ecc_table      (thr_ecc_table),
      .thr_ecc_addr       (thr_ecc_addr),
      .csr_scrub_en       (csr_scrub_en),
      .thr_scrub_lap      (thr_scrub_lap),
      .thr_ctl_done       (thr_ctl_done),
      .thr_ctl_status     (thr_ctl_status)
  );

  sur_vdt u_vdt (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .op_valid_p0         (op_valid_p0),
      .op_kind_p0          (op_kind_p0),
      .op_reason_p0        (op_reason_p0),
      .op_session_p0       (op_session_p0),
      .op_desc_p0          (op_desc_p0),
      .op_stamp_p0         (op_stamp_p0),
      .ing_valid_c2        (ing_valid_c2),
      .ing_busy            (ing_busy),
      .map_fail_p10        (map_fail_p10),
      .map_reason_p10      (map_reason_p10),
      .ari_fail_p10        (ari_fail_p10),
      .ari_reason_p10      (ari_reason_p10),
      .wot_fail_p10        (wot_fail_p10),
      .wot_reason_p10      (wot_reason_p10),
      .wot_detail_p10      (wot_detail_p10),
      .wot_used_p10        (wot_used_p10),
      .exp_fail_p10        (exp_fail_p10),
      .exp_reason_p10      (exp_reason_p10),
      .exp_dbe_p10         (exp_dbe_p10),
      .wsh_fail_p10        (wsh_fail_p10),
      .wsh_reason_p10      (wsh_reason_p10),
      .wsh_dbe_p10         (wsh_dbe_p10),
      .wsh_cancel_p10      (wsh_cancel_p10),
      .thr_fail_p10        (thr_fail_p10),
      .thr_reason_p10      (thr_reason_p10),
      .wot_token_p11       (wot_token_p11),
      .wot_orig_token_p11  (wot_orig_token_p11),
      .wsh_cancel_mask_p11 (wsh_cancel_mask_p11),
      .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
      .csr_ntc_valid       (csr_ntc_valid),
      .csr_ntc_data        (csr_ntc_data),
      .vdt_commit_p11      (vdt_commit_p11),
      .vdt_mark_p11        (vdt_mark_p11),
      .vdt_reason_p11      (vdt_reason_p11),
      .vdt_credit_ok       (vdt_credit_ok),
      .vdt_count_valid     (vdt_count_valid),
      .vdt_count_reason    (vdt_count_reason),
      .vdt_ntc_drop        (vdt_ntc_drop),
      .vdt_alarm_valid     (vdt_alarm_valid),
      .vdt_alarm_code      (vdt_alarm_code),
      .m_egr_tvalid        (m_egr_tvalid),
      .m_egr_tready        (m_egr_tready),
      .m_egr_tdata         (m_egr_tdata),
      .m_egr_tlast         (m_egr_tlast),
      .m_egr_tdest         (m_egr_tdest),
      .m_egr_tuser         (m_egr_tuser),
      .m_rej_tvalid        (m_rej_tvalid),
      .m_rej_tready        (m_rej_tready),
      .m_rej_tdata         (m_rej_tdata),
      .m_rej_tlast         (m_rej_tlast)
  );

  sur_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .evt_init_done      (evt_init_done),
      .evt_stamp          (evt_stamp),
      .evt_ctl_ack        (evt_ctl_ack),
      .ing_seq_expect     (ing_seq_expect),
      .vdt_count_valid    (vdt_count_valid),
      .vdt_count_reason   (vdt_count_reason),
      .vdt_ntc_drop       (vdt_ntc_drop),
      .vdt_alarm_valid    (vdt_alarm_valid),
      .vdt_alarm_code     (vdt_alarm_code),
      .map_ctl_done       (map_ctl_done),
      .map_ctl_rdata      (map_ctl_rdata),
      .map_ctl_status     (map_ctl_status),
      .ari_ctl_done       (ari_ctl_done),
      .ari_ctl_rdata      (ari_ctl_rdata),
      .ari_ctl_status     (ari_ctl_status),
      .wot_ctl_done       (wot_ctl_done),
      .wot_ctl_rdata      (wot_ctl_rdata),
      .wot_ctl_status     (wot_ctl_status),
      .exp_ctl_done       (exp_ctl_done),
      .exp_ctl_rdata      (exp_ctl_rdata),
      .exp_ctl_status     (exp_ctl_status),
      .wsh_ctl_done       (wsh_ctl_done),
      .wsh_ctl_rdata      (wsh_ctl_rdata),
      .wsh_ctl_status     (wsh_ctl_status),
      .thr_ctl_done       (thr_ctl_done),
      .thr_ctl_status     (thr_ctl_status),
      .map_scrub_lap      (map_scrub_lap),
      .ari_scrub_lap      (ari_scrub_lap),
      .wot_scrub_lap      (wot_scrub_lap),
      .exp_scrub_lap      (exp_scrub_lap),
      .wsh_scrub_lap      (wsh_scrub_lap),
      .thr_scrub_lap      (thr_scrub_lap),
      .map_ecc_valid      (map_ecc_valid),
      .map_ecc_double     (map_ecc_double),
      .map_ecc_table      (map_ecc_table),
      .map_ecc_addr       (map_ecc_addr),
      .ari_ecc_valid      (ari_ecc_valid),
      .ari_ecc_double     (ari_ecc_double),
      .ari_ecc_table      (ari_ecc_table),
      .ari_ecc_addr       (ari_ecc_addr),
      .wot_ecc_valid      (wot_ecc_valid),
      .wot_ecc_double     (wot_ecc_double),
      .wot_ecc_table      (wot_ecc_table),
      .wot_ecc_addr       (wot_ecc_addr),
      .exp_ecc_valid      (exp_ecc_valid),
      .exp_ecc_double     (exp_ecc_double),
      .exp_ecc_table      (exp_ecc_table),
      .exp_ecc_addr       (exp_ecc_addr),
      .wsh_ecc_valid      (wsh_ecc_valid),
      .wsh_ecc_double     (wsh_ecc_double),
      .wsh_ecc_table      (wsh_ecc_table),
      .wsh_ecc_addr       (wsh_ecc_addr),
      .thr_ecc_valid      (thr_ecc_valid),
      .thr_ecc_double     (thr_ecc_double),
      .thr_ecc_table      (thr_ecc_table),
      .thr_ecc_addr       (thr_ecc_addr),
      .csr_global_kill    (csr_global_kill),
      .csr_session_kill   (csr_session_kill),
      .csr_stale_ns       (csr_stale_ns),
      .csr_repeat_ns      (csr_repeat_ns),
      .csr_thr_interval   (csr_thr_interval),
      .csr_thr_interval_we(csr_thr_interval_we),
      .csr_thr_sess       (csr_thr_sess),
      .csr_thr_acct       (csr_thr_acct),
      .csr_seq_we         (csr_seq_we),
      .csr_seq_session    (csr_seq_session),
      .csr_seq_value      (csr_seq_value),
      .csr_ctl_req        (csr_ctl_req),
      .csr_ctl_kind       (csr_ctl_kind),
      .csr_ctl_table      (csr_ctl_table),
      .csr_ctl_write      (csr_ctl_write),
      .csr_ctl_addr       (csr_ctl_addr),
      .csr_ctl_data       (csr_ctl_data),
      .csr_ntc_valid      (csr_ntc_valid),
      .csr_ntc_data       (csr_ntc_data),
      .csr_scrub_en       (csr_scrub_en)
  );

endmodule
