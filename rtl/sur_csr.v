// Control and status registers
//
// Software reaches the registers through the AXI4-Lite slave in sur_csr_axil.
// This module decodes the accesses and keeps the plain registers. Table
// commands live in sur_csr_cmd, ECC reports and their notices in sur_csr_ecc,
// and the verdict and alarm counters in sur_csr_count.
module sur_csr (
  clk,
  rst_n,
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
  irq,
  evt_init_done,
  evt_stamp,
  evt_ctl_ack,
  ing_seq_expect,
  vdt_count_valid,
  vdt_count_reason,
  vdt_ntc_drop,
  vdt_alarm_valid,
  vdt_alarm_code,
  map_ctl_done,
  map_ctl_rdata,
  map_ctl_status,
  ari_ctl_done,
  ari_ctl_rdata,
  ari_ctl_status,
  wot_ctl_done,
  wot_ctl_rdata,
  wot_ctl_status,
  exp_ctl_done,
  exp_ctl_rdata,
  exp_ctl_status,
  wsh_ctl_done,
  wsh_ctl_rdata,
  wsh_ctl_status,
  thr_ctl_done,
  thr_ctl_status,
  map_ecc_valid,
  map_ecc_double,
  map_ecc_table,
  map_ecc_addr,
  ari_ecc_valid,
  ari_ecc_double,
  ari_ecc_table,
  ari_ecc_addr,
  wot_ecc_valid,
  wot_ecc_double,
  wot_ecc_table,
  wot_ecc_addr,
  exp_ecc_valid,
  exp_ecc_double,
  exp_ecc_table,
  exp_ecc_addr,
  wsh_ecc_valid,
  wsh_ecc_double,
  wsh_ecc_table,
  wsh_ecc_addr,
  thr_ecc_valid,
  thr_ecc_double,
  thr_ecc_table,
  thr_ecc_addr,
  map_scrub_lap,
  ari_scrub_lap,
  wot_scrub_lap,
  exp_scrub_lap,
  wsh_scrub_lap,
  thr_scrub_lap,
  csr_global_kill,
  csr_session_kill,
  csr_stale_ns,
  csr_repeat_ns,
  csr_scrub_en,
  csr_thr_interval,
  csr_thr_interval_we,
  csr_thr_sess,
  csr_thr_acct,
  csr_seq_we,
  csr_seq_session,
  csr_seq_value,
  csr_ctl_req,
  csr_ctl_kind,
  csr_ctl_table,
  csr_ctl_write,
  csr_ctl_addr,
  csr_ctl_data,
  csr_ntc_valid,
  csr_ntc_data
);

  `include "sur_defs.vh"
  `include "sur_regs.vh"

  input clk;
  input rst_n;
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
  input evt_init_done;
  input [SUR_STAMP_W-1:0] evt_stamp;
  input evt_ctl_ack;
  input [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;
  input vdt_count_valid;
  input [SUR_REASON_W-1:0] vdt_count_reason;
  input vdt_ntc_drop;
  input vdt_alarm_valid;
  input [SUR_REASON_W-1:0] vdt_alarm_code;
  input map_ctl_done;
  input [SUR_CTL_DATA_W-1:0] map_ctl_rdata;
  input [3:0] map_ctl_status;
  input ari_ctl_done;
  input [SUR_CTL_DATA_W-1:0] ari_ctl_rdata;
  input [3:0] ari_ctl_status;
  input wot_ctl_done;
  input [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  input [3:0] wot_ctl_status;
  input exp_ctl_done;
  input [SUR_CTL_DATA_W-1:0] exp_ctl_rdata;
  input [3:0] exp_ctl_status;
  input wsh_ctl_done;
  input [SUR_CTL_DATA_W-1:0] wsh_ctl_rdata;
  input [3:0] wsh_ctl_status;
  input thr_ctl_done;
  input [3:0] thr_ctl_status;
  input map_ecc_valid;
  input map_ecc_double;
  input [SUR_TID_W-1:0] map_ecc_table;
  input [15:0] map_ecc_addr;
  input ari_ecc_valid;
  input ari_ecc_double;
  input [SUR_TID_W-1:0] ari_ecc_table;
  input [15:0] ari_ecc_addr;
  input wot_ecc_valid;
  input wot_ecc_double;
  input [SUR_TID_W-1:0] wot_ecc_table;
  input [15:0] wot_ecc_addr;
  input exp_ecc_valid;
  input exp_ecc_double;
  input [SUR_TID_W-1:0] exp_ecc_table;
  input [15:0] exp_ecc_addr;
  input wsh_ecc_valid;
  input wsh_ecc_double;
  input [SUR_TID_W-1:0] wsh_ecc_table;
  input [15:0] wsh_ecc_addr;
  input thr_ecc_valid;
  input thr_ecc_double;
  input [SUR_TID_W-1:0] thr_ecc_table;
  input [15:0] thr_ecc_addr;
  input map_scrub_lap;
  input ari_scrub_lap;
  input wot_scrub_lap;
  input exp_scrub_lap;
  input wsh_scrub_lap;
  input thr_scrub_lap;
  output csr_global_kill;
  output [SUR_SESSIONS-1:0] csr_session_kill;
  output [SUR_TIME_W-1:0] csr_stale_ns;
  output [SUR_TIME_W-1:0] csr_repeat_ns;
  output csr_scrub_en;
  output [31:0] csr_thr_interval;
  output csr_thr_interval_we;
  output [31:0] csr_thr_sess;
  output [31:0] csr_thr_acct;
  output csr_seq_we;
  output [SUR_SESSION_W-1:0] csr_seq_session;
  output [SUR_SEQ_W-1:0] csr_seq_value;
  output csr_ctl_req;
  output [SUR_OP_W-1:0] csr_ctl_kind;
  output [SUR_TID_W-1:0] csr_ctl_table;
  output csr_ctl_write;
  output [SUR_CTL_ADDR_W-1:0] csr_ctl_addr;
  output [SUR_CTL_DATA_W-1:0] csr_ctl_data;
  output csr_ntc_valid;
  output [127:0] csr_ntc_data;

  localparam [63:0] STALE_NS_RESET = 64'd1_000_000_000;
  localparam IRQ_W = 4;
  localparam SCRUB_UNITS = 6;
  localparam [31:0] COUNT_MAX = 32'hFFFF_FFFF;

  // Word addresses. Arrays are matched on the bits above their index.
  localparam [13:0] W_ID = SUR_REG_ID[15:2];
  localparam [13:0] W_VERSION = SUR_REG_VERSION[15:2];
  localparam [13:0] W_CTRL = SUR_REG_CTRL[15:2];
  localparam [13:0] W_STATUS = SUR_REG_STATUS[15:2];
  localparam [13:0] W_SESSION_KILL = SUR_REG_SESSION_KILL[15:2];
  localparam [13:0] W_IRQ_STATUS = SUR_REG_IRQ_STATUS[15:2];
  localparam [13:0] W_IRQ_ENABLE = SUR_REG_IRQ_ENABLE[15:2];
  localparam [13:0] W_STALE_NS_LO = SUR_REG_STALE_NS_LO[15:2];
  localparam [13:0] W_STALE_NS_HI = SUR_REG_STALE_NS_HI[15:2];
  localparam [13:0] W_REPEAT_NS_LO = SUR_REG_REPEAT_NS_LO[15:2];
  localparam [13:0] W_REPEAT_NS_HI = SUR_REG_REPEAT_NS_HI[15:2];
  localparam [13:0] W_THR_INTERVAL = SUR_REG_THR_INTERVAL[15:2];
  localparam [13:0] W_THR_SESS = SUR_REG_THR_SESS[15:2];
  localparam [13:0] W_THR_ACCT = SUR_REG_THR_ACCT[15:2];
  localparam [13:0] W_ERR_INFO = SUR_REG_ERR_INFO[15:2];
  localparam [13:0] W_ERR_ADDR = SUR_REG_ERR_ADDR[15:2];
  localparam [13:0] W_ECC_SINGLES = SUR_REG_ECC_SINGLES[15:2];
  localparam [13:0] W_ECC_DOUBLES = SUR_REG_ECC_DOUBLES[15:2];
  localparam [13:0] W_NOTICE_DROPS = SUR_REG_NOTICE_DROPS[15:2];
  localparam [13:0] W_SCRUB_PASSES = SUR_REG_SCRUB_PASSES[15:2];
  localparam [13:0] W_STAMP = SUR_REG_STAMP[15:2];
  localparam [13:0] W_TBL_CMD = SUR_REG_TBL_CMD[15:2];
  localparam [13:0] W_TBL_ADDR = SUR_REG_TBL_ADDR[15:2];
  localparam [13:0] W_TBL_STATUS = SUR_REG_TBL_STATUS[15:2];
  localparam [9:0] B_SEQ_EXPECT = SUR_REG_SEQ_EXPECT[15:6];
  localparam [9:0] B_TBL_DATA = SUR_REG_TBL_DATA[15:6];
  localparam [5:0] B_REASON_COUNT = SUR_REG_REASON_COUNT[15:10];

  // REASON_COUNT codes below 0x40 are verdicts in the counter RAMs, the
  // eight event alarms are registers, and 0x48 and 0x49 are the ECC counters.
  localparam [1:0] R_VERDICTS = 2'd0;
  localparam [4:0] R_ALARMS = SUR_RSN_EV_GARBAGE[7:3];

  // ---------------------------------------------------------------------------
  // AXI4-Lite slave

  wire wr_req;
  wire [15:0] wr_addr;
  wire [31:0] wr_data;
  wire [3:0] wr_strb;
  wire wr_done;
  wire wr_error;
  wire rd_start;
  wire [15:0] rd_addr;
  wire rd_done;
  wire [31:0] rd_data;
  wire rd_error;

  sur_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_req        (wr_req),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_done       (wr_done),
      .wr_error      (wr_error),
      .rd_start      (rd_start),
      .rd_addr       (rd_addr),
      .rd_done       (rd_done),
      .rd_data       (rd_data),
      .rd_error      (rd_error)
  );

  // ---------------------------------------------------------------------------
  // Register state

  reg ctrl_kill;
  reg ctrl_scrub;
  reg [SUR_SESSIONS-1:0] session_kill;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg irq_q;
  reg [63:0] stale_ns;
  reg [63:0] repeat_ns;
  reg [31:0] thr_interval;
  reg thr_interval_we;
  reg [31:0] thr_sess;
  reg [31:0] thr_acct;
  reg seq_we;
  reg [SUR_SESSION_W-1:0] seq_session;
  reg [SUR_SEQ_W-1:0] seq_value;

  wire [SUR_TID_W-1:0] tbl_table;
  wire tbl_write;
  wire [15:0] tbl_addr;
  wire [SUR_CTL_DATA_W-1:0] tbl_data;
  wire [15:0] tbl_addr_reg;
  wire [SUR_CTL_DATA_W-1:0] tbl_data_reg;
  wire tbl_busy;
  wire tbl_req;
  wire tbl_double;
  wire tbl_single;
  wire tbl_not_found;
  wire tbl_bad;

  // ---------------------------------------------------------------------------
  // Write decode

  wire [13:0] wr_word;
  wire [13:0] rd_word;
  wire [3:0] unused_byte_bits;
  wire wr_full;
  wire wr_seq;
  wire wr_tdata;
  wire wr_reason;
  wire [SUR_REASON_W-1:0] wr_code;
  wire wr_verdict;
  wire wr_mapped;
  wire wr_busy_cmd;
  wire wr_busy_data;
  wire wr_apply;

  // Address bits [1:0] are ignored.
  assign wr_word          = wr_addr[15:2];
  assign rd_word          = rd_addr[15:2];
  assign unused_byte_bits = {wr_addr[1:0], rd_addr[1:0]};
  assign wr_full          = (wr_strb == 4'hF);
  assign wr_seq           = (wr_addr[15:6] == B_SEQ_EXPECT);
  assign wr_tdata         = (wr_addr[15:6] == B_TBL_DATA);
  assign wr_reason        = (wr_addr[15:10] == B_REASON_COUNT);
  assign wr_code          = wr_addr[2+:SUR_REASON_W];
  assign wr_verdict       = wr_reason && (wr_code[7:6] == R_VERDICTS);

  function mapped;
    input [13:0] word;
    begin
      case (word)
        W_ID, W_VERSION, W_CTRL, W_STATUS, W_SESSION_KILL, W_IRQ_STATUS, W_IRQ_ENABLE,
        W_STALE_NS_LO, W_STALE_NS_HI, W_REPEAT_NS_LO, W_REPEAT_NS_HI,
        W_THR_INTERVAL, W_THR_SESS, W_THR_ACCT,
        W_ERR_INFO, W_ERR_ADDR, W_ECC_SINGLES, W_ECC_DOUBLES, W_NOTICE_DROPS, W_SCRUB_PASSES, W_STAMP,
        W_TBL_CMD, W_TBL_ADDR, W_TBL_STATUS:
        mapped = 1'b1;
        default: mapped = (word[13:4] == B_SEQ_EXPECT) || (word[13:4] == B_TBL_DATA) || (word[13:8] == B_REASON_COUNT);
      endcase
    end
  endfunction

  assign wr_mapped    = mapped(wr_word);

  // A busy command refuses another TBL_CMD, and a busy read refuses TBL_DATA,
  // which its result will load.
  assign wr_busy_cmd  = wr_full && wr_word == W_TBL_CMD && tbl_busy;
  assign wr_busy_data = wr_full && wr_tdata && tbl_busy && !tbl_write;
  assign wr_done      = wr_req;
  assign wr_error     = !wr_mapped || wr_busy_cmd || wr_busy_data;
  assign wr_apply     = wr_done && wr_full && wr_mapped && !wr_busy_cmd && !wr_busy_data;

  wire wr_ctrl = wr_apply && wr_word == W_CTRL;
  wire wr_session_kill = wr_apply && wr_word == W_SESSION_KILL;
  wire wr_irq_status = wr_apply && wr_word == W_IRQ_STATUS;
  wire wr_irq_enable = wr_apply && wr_word == W_IRQ_ENABLE;
  wire wr_err_info = wr_apply && wr_word == W_ERR_INFO;
  wire wr_singles = wr_apply && (wr_word == W_ECC_SINGLES || (wr_reason && wr_code == SUR_RSN_ECC_SINGLE));
  wire wr_doubles = wr_apply && (wr_word == W_ECC_DOUBLES || (wr_reason && wr_code == SUR_RSN_ECC_DOUBLE));
  wire wr_drops = wr_apply && wr_word == W_NOTICE_DROPS;
  wire wr_passes = wr_apply && wr_word == W_SCRUB_PASSES;
  wire wr_tbl_cmd = wr_apply && wr_word == W_TBL_CMD;
  wire wr_tbl_addr = wr_apply && wr_word == W_TBL_ADDR;
  wire wr_tbl_data = wr_apply && wr_tdata;
  wire wr_seq_expect = wr_apply && wr_seq;
  wire wr_count_clear = wr_apply && wr_verdict;
  wire wr_alarm_clear = wr_apply && wr_reason && (wr_code[7:3] == R_ALARMS);

  // ---------------------------------------------------------------------------
  // Control, limits and interrupts

  wire saw_single;
  wire saw_double;
  wire saw_drop;
  wire saw_alarm;
  wire [IRQ_W-1:0] irq_set;

  // event alarms, counted even when the notice queue dropped the beat
  assign saw_alarm = vdt_alarm_valid && (vdt_alarm_code >= SUR_RSN_EV_GARBAGE) &&
                     (vdt_alarm_code <= SUR_RSN_EV_OVERFILL);

  assign irq_set[SUR_IRQ_ECC_DOUBLE] = saw_double;
  assign irq_set[SUR_IRQ_ALARM] = saw_alarm;
  assign irq_set[SUR_IRQ_ECC_SINGLE] = saw_single;
  assign irq_set[SUR_IRQ_NOTICE_DROP] = saw_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_kill       <= 1'b0;
      ctrl_scrub      <= 1'b0;
      session_kill    <= {SUR_SESSIONS{1'b0}};
      irq_status      <= {IRQ_W{1'b0}};
      irq_enable      <= {IRQ_W{1'b0}};
      irq_q           <= 1'b0;
      stale_ns        <= STALE_NS_RESET;
      repeat_ns       <= 64'd0;
      thr_interval    <= 32'd0;
      thr_interval_we <= 1'b0;
      thr_sess        <= 32'd0;
      thr_acct        <= 32'd0;
      seq_we          <= 1'b0;
      seq_session     <= {SUR_SESSION_W{1'b0}};
      seq_value       <= {SUR_SEQ_W{1'b0}};
    end else begin
      if (wr_ctrl) begin
        ctrl_kill  <= wr_data[SUR_CTRL_GLOBAL_KILL];
        ctrl_scrub <= wr_data[SUR_CTRL_SCRUB_EN];
      end
      if (wr_session_kill) session_kill <= wr_data[SUR_SESSIONS-1:0];

      // A cause in the cycle of its clear stays set.
      irq_status <= (wr_irq_status ? irq_status & ~wr_data[IRQ_W-1:0] : irq_status) | irq_set;
      if (wr_irq_enable) irq_enable <= wr_data[IRQ_W-1:0];
      irq_q <= |(irq_status & irq_enable);

      if (wr_apply && wr_word == W_STALE_NS_LO) stale_ns[31:0] <= wr_data;
      if (wr_apply && wr_word == W_STALE_NS_HI) stale_ns[63:32] <= wr_data;
      if (wr_apply && wr_word == W_REPEAT_NS_LO) repeat_ns[31:0] <= wr_data;
      if (wr_apply && wr_word == W_REPEAT_NS_HI) repeat_ns[63:32] <= wr_data;
      if (wr_apply && wr_word == W_THR_INTERVAL) thr_interval <= wr_data;
      thr_interval_we <= wr_apply && wr_word == W_THR_INTERVAL;
      if (wr_apply && wr_word == W_THR_SESS) thr_sess <= wr_data;
      if (wr_apply && wr_word == W_THR_ACCT) thr_acct <= wr_data;

      seq_we <= wr_seq_expect;
      if (wr_seq_expect) begin
        seq_session <= wr_addr[2+:SUR_SESSION_W];
        seq_value   <= wr_data;
      end
    end
  end

  assign irq                 = irq_q;
  assign csr_global_kill     = ctrl_kill;
  assign csr_session_kill    = session_kill;
  assign csr_stale_ns        = stale_ns;
  assign csr_repeat_ns       = repeat_ns;
  assign csr_thr_interval    = thr_interval;
  assign csr_thr_interval_we = thr_interval_we;
  assign csr_thr_sess        = thr_sess;
  assign csr_thr_acct        = thr_acct;
  assign csr_seq_we          = seq_we;
  assign csr_seq_session     = seq_session;
  assign csr_seq_value       = seq_value;
  assign csr_scrub_en        = ctrl_scrub;

  // ---------------------------------------------------------------------------
  // Scrub passes

  // A pass ends once every unit has lapped since the previous one, and a
  // clear in the cycle of a pass leaves that pass.
  reg [31:0] scrub_passes;

  wire pass_end;
  wire unused_pass_pulse;

  sur_lap_join #(
      .WIDTH(SCRUB_UNITS)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  ({thr_scrub_lap, wsh_scrub_lap, exp_scrub_lap, wot_scrub_lap, ari_scrub_lap, map_scrub_lap}),
      .all_seen(pass_end),
      .lap_out (unused_pass_pulse)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_passes <= 32'd0;
    end else begin
      if (wr_passes) scrub_passes <= {31'd0, pass_end};
      else if (pass_end && scrub_passes != COUNT_MAX) scrub_passes <= scrub_passes + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table commands

  sur_csr_cmd u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_start       (wr_tbl_cmd),
      .cmd_word        (wr_data),
      .addr_write      (wr_tbl_addr),
      .data_write      (wr_tbl_data),
      .data_index      (wr_addr[5:2]),
      .write_data      (wr_data),
      .evt_ctl_ack     (evt_ctl_ack),
      .map_ctl_done    (map_ctl_done),
      .map_ctl_rdata   (map_ctl_rdata),
      .map_ctl_status  (map_ctl_status),
      .ari_ctl_done    (ari_ctl_done),
      .ari_ctl_rdata   (ari_ctl_rdata),
      .ari_ctl_status  (ari_ctl_status),
      .wot_ctl_done    (wot_ctl_done),
      .wot_ctl_rdata   (wot_ctl_rdata),
      .wot_ctl_status  (wot_ctl_status),
      .exp_ctl_done    (exp_ctl_done),
      .exp_ctl_rdata   (exp_ctl_rdata),
      .exp_ctl_status  (exp_ctl_status),
      .wsh_ctl_done    (wsh_ctl_done),
      .wsh_ctl_rdata   (wsh_ctl_rdata),
      .wsh_ctl_status  (wsh_ctl_status),
      .thr_ctl_done    (thr_ctl_done),
      .thr_ctl_status  (thr_ctl_status),
      .busy            (tbl_busy),
      .request         (tbl_req),
      .kind            (csr_ctl_kind),
      .table_id        (tbl_table),
      .write           (tbl_write),
      .address         (tbl_addr),
      .data            (tbl_data),
      .register_addr   (tbl_addr_reg),
      .register_data   (tbl_data_reg),
      .status_double   (tbl_double),
      .status_single   (tbl_single),
      .status_not_found(tbl_not_found),
      .status_bad      (tbl_bad)
  );

  assign csr_ctl_req   = tbl_req;
  assign csr_ctl_table = tbl_table;
  assign csr_ctl_write = tbl_write;
  assign csr_ctl_addr  = tbl_addr;
  assign csr_ctl_data  = tbl_data;

  // ---------------------------------------------------------------------------
  // ECC reports

  wire err_valid;
  wire err_double;
  wire [SUR_TID_W-1:0] err_table;
  wire [15:0] err_addr;
  wire [31:0] ecc_singles;
  wire [31:0] ecc_doubles;
  wire [31:0] notice_drops;

  sur_csr_ecc u_ecc (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     ({thr_ecc_valid, wsh_ecc_valid, exp_ecc_valid, wot_ecc_valid, ari_ecc_valid, map_ecc_valid}),
      .in_double    ({thr_ecc_double, wsh_ecc_double, exp_ecc_double, wot_ecc_double, ari_ecc_double, map_ecc_double}),
      .in_table     ({thr_ecc_table, wsh_ecc_table, exp_ecc_table, wot_ecc_table, ari_ecc_table, map_ecc_table}),
      .in_addr      ({thr_ecc_addr, wsh_ecc_addr, exp_ecc_addr, wot_ecc_addr, ari_ecc_addr, map_ecc_addr}),
      .in_drop      (vdt_ntc_drop),
      .stamp        (evt_stamp),
      .clear_info   (wr_err_info),
      .clear_singles(wr_singles),
      .clear_doubles(wr_doubles),
      .clear_drops  (wr_drops),
      .err_valid    (err_valid),
      .err_double   (err_double),
      .err_table    (err_table),
      .err_addr     (err_addr),
      .singles      (ecc_singles),
      .doubles      (ecc_doubles),
      .drops        (notice_drops),
      .saw_single   (saw_single),
      .saw_double   (saw_double),
      .saw_drop     (saw_drop),
      .ntc_valid    (csr_ntc_valid),
      .ntc_data     (csr_ntc_data)
  );

  // ---------------------------------------------------------------------------
  // Reason counters

  wire rd_reason;
  wire [SUR_REASON_W-1:0] rd_code;
  wire rd_verdict;
  wire [31:0] count_value;
  wire [31:0] alarm_value;

  assign rd_reason  = (rd_addr[15:10] == B_REASON_COUNT);
  assign rd_code    = rd_addr[2+:SUR_REASON_W];
  assign rd_verdict = rd_reason && (rd_code[7:6] == R_VERDICTS);

  sur_csr_count u_count (
      .clk              (clk),
      .rst_n            (rst_n),
      .count_valid      (vdt_count_valid),
      .count_reason     (vdt_count_reason),
      .clear            (wr_count_clear),
      .clear_index      (wr_code[5:0]),
      .read_index       (rd_code[5:0]),
      .read_value       (count_value),
      .alarm_valid      (vdt_alarm_valid),
      .alarm_code       (vdt_alarm_code),
      .alarm_clear      (wr_alarm_clear),
      .alarm_clear_index(wr_code[2:0]),
      .alarm_read_index (rd_code[2:0]),
      .alarm_value      (alarm_value)
  );

  // ---------------------------------------------------------------------------
  // Read data

  reg [31:0] plain_data;

  always @* begin
    plain_data = 32'd0;
    case (rd_word)
      W_ID:           plain_data = SUR_ID_VALUE;
      W_VERSION:      plain_data = SUR_VERSION_VALUE;
      W_CTRL: begin
        plain_data[SUR_CTRL_GLOBAL_KILL] = ctrl_kill;
        plain_data[SUR_CTRL_SCRUB_EN]    = ctrl_scrub;
      end
      W_STATUS: begin
        plain_data[SUR_STATUS_INIT_DONE] = evt_init_done;
        plain_data[SUR_STATUS_TBL_BUSY]  = tbl_busy;
      end
      W_SESSION_KILL: plain_data[SUR_SESSIONS-1:0] = session_kill;
      W_IRQ_STATUS:   plain_data[IRQ_W-1:0] = irq_status;
      W_IRQ_ENABLE:   plain_data[IRQ_W-1:0] = irq_enable;
      W_STALE_NS_LO:  plain_data = stale_ns[31:0];
      W_STALE_NS_HI:  plain_data = stale_ns[63:32];
      W_REPEAT_NS_LO: plain_data = repeat_ns[31:0];
      W_REPEAT_NS_HI: plain_data = repeat_ns[63:32];
      W_THR_INTERVAL: plain_data = thr_interval;
      W_THR_SESS:     plain_data = thr_sess;
      W_THR_ACCT:     plain_data = thr_acct;
      W_ERR_INFO:     plain_data[7:0] = {err_table, 2'b00, err_double, err_valid};
      W_ERR_ADDR:     plain_data[15:0] = err_addr;
      W_ECC_SINGLES:  plain_data = ecc_singles;
      W_ECC_DOUBLES:  plain_data = ecc_doubles;
      W_NOTICE_DROPS: plain_data = notice_drops;
      W_SCRUB_PASSES: plain_data = scrub_passes;
      W_STAMP:        plain_data = evt_stamp;
      W_TBL_CMD: begin
        plain_data[SUR_TBL_CMD_TABLE+:SUR_TID_W] = tbl_table;
        plain_data[SUR_TBL_CMD_WRITE]            = tbl_write;
      end
      W_TBL_ADDR:     plain_data[15:0] = tbl_addr_reg;
      W_TBL_STATUS: begin
        plain_data[SUR_TBL_ST_BUSY]      = tbl_busy;
        plain_data[SUR_TBL_ST_DOUBLE]    = tbl_double;
        plain_data[SUR_TBL_ST_SINGLE]    = tbl_single;
        plain_data[SUR_TBL_ST_NOT_FOUND] = tbl_not_found;
        plain_data[SUR_TBL_ST_BAD_CMD]   = tbl_bad;
      end
      default: begin
        if (rd_addr[15:6] == B_SEQ_EXPECT) plain_data = ing_seq_expect[SUR_SEQ_W*rd_addr[5:2]+:SUR_SEQ_W];
        else if (rd_addr[15:6] == B_TBL_DATA) plain_data = tbl_data_reg[32*rd_addr[5:2]+:32];
        else if (rd_reason && rd_code[7:3] == R_ALARMS) plain_data = alarm_value;
        else if (rd_reason && rd_code == SUR_RSN_ECC_SINGLE) plain_data = ecc_singles;
        else if (rd_reason && rd_code == SUR_RSN_ECC_DOUBLE) plain_data = ecc_doubles;
      end
    endcase
  end

  assign rd_done  = rd_start;
  assign rd_data  = rd_verdict ? count_value : plain_data;
  assign rd_error = !mapped(rd_word);

endmodule
