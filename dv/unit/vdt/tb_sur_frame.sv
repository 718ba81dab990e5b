// Slot pipeline frame test: ingress, arbiter and verdict units around stub table units
module tb_sur_frame;

`include "sur_defs.vh"

  import "DPI-C" function int unsigned sur_crc32_bytes(input bit [511:0] data, input int len);

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int INIT_CYCLES = 40;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic [63:0]                       time_ns;
  logic                              s_ord_tvalid;
  logic                              s_ord_tready;
  logic [255:0]                      s_ord_tdata;
  logic                              s_ord_tlast;
  logic [4:0]                        s_ord_tuser;
  logic                              s_evt_tvalid;
  logic                              s_evt_tready;
  logic [255:0]                      s_evt_tdata;
  logic                              s_evt_tlast;
  logic [0:0]                        s_evt_tuser;
  logic                              m_egr_tvalid;
  logic                              m_egr_tready;
  logic [255:0]                      m_egr_tdata;
  logic                              m_egr_tlast;
  logic [3:0]                        m_egr_tdest;
  logic [31:0]                       m_egr_tuser;
  logic                              m_rej_tvalid;
  logic                              m_rej_tready;
  logic [127:0]                      m_rej_tdata;
  logic                              m_rej_tlast;

  logic                              op_valid_p0;
  logic [SUR_OP_W-1:0]               op_kind_p0;
  logic [SUR_REASON_W-1:0]           op_reason_p0;
  logic [SUR_SESSION_W-1:0]          op_session_p0;
  logic [SUR_DESC_KEEP_W-1:0]        op_desc_p0;
  logic [SUR_SETS_W-1:0]             op_sets_p0;
  logic [SUR_TIME_W-1:0]             op_time_p0;
  logic [SUR_STAMP_W-1:0]            op_stamp_p0;
  logic                              ctl_valid_p0;
  logic [SUR_TID_W-1:0]              ctl_table_p0;
  logic                              ctl_write_p0;
  logic [SUR_CTL_ADDR_W-1:0]         ctl_addr_p0;
  logic [SUR_CTL_DATA_W-1:0]         ctl_data_p0;
  logic                              ing_valid_c2;
  logic [SUR_OP_W-1:0]               ing_kind_c2;
  logic [SUR_REASON_W-1:0]           ing_reason_c2;
  logic [SUR_SESSION_W-1:0]          ing_session_c2;
  logic [SUR_DESC_KEEP_W-1:0]        ing_desc_c2;
  logic [SUR_SETS_W-1:0]             ing_sets_c2;
  logic                              ing_busy;
  logic [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;
  logic                              evt_order_hold;
  logic                              evt_init_done;
  logic [SUR_STAMP_W-1:0]            evt_stamp;
  logic                              evt_ctl_ack;
  logic                              vdt_commit_p11;
  logic                              vdt_mark_p11;
  logic [SUR_REASON_W-1:0]           vdt_reason_p11;
  logic                              vdt_credit_ok;
  logic                              vdt_count_valid;
  logic [SUR_REASON_W-1:0]           vdt_count_reason;
  logic                              vdt_ntc_drop;
  logic                              vdt_alarm_valid;
  logic [SUR_REASON_W-1:0]           vdt_alarm_code;

  // stub units and software
  logic                              tbl_stall;
  logic                              tbl_init_done;
  logic                              map_fail_p10;
  logic [SUR_REASON_W-1:0]           map_reason_p10;
  logic                              ari_fail_p10;
  logic [SUR_REASON_W-1:0]           ari_reason_p10;
  logic                              wot_fail_p10;
  logic [SUR_REASON_W-1:0]           wot_reason_p10;
  logic [31:0]                       wot_detail_p10;
  logic                              wot_used_p10;
  logic                              exp_dbe_p10;
  logic                              wsh_dbe_p10;
  logic                              exp_fail_p10;
  logic [SUR_REASON_W-1:0]           exp_reason_p10;
  logic                              wsh_fail_p10;
  logic [SUR_REASON_W-1:0]           wsh_reason_p10;
  logic                              wsh_cancel_p10;
  logic                              thr_fail_p10;
  logic [SUR_REASON_W-1:0]           thr_reason_p10;
  logic [SUR_TOKEN_W-1:0]            wot_token_p11;
  logic [SUR_TOKEN_W-1:0]            wot_orig_token_p11;
  logic [SUR_WASH_SLOTS-1:0]         wsh_cancel_mask_p11;
  logic [SUR_WASH_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  logic                              csr_ctl_req;
  logic [SUR_OP_W-1:0]               csr_ctl_kind;
  logic [SUR_TID_W-1:0]              csr_ctl_table;
  logic                              csr_ctl_write;
  logic [SUR_CTL_ADDR_W-1:0]         csr_ctl_addr;
  logic [SUR_CTL_DATA_W-1:0]         csr_ctl_data;
  logic                              csr_ntc_valid;
  logic [127:0]                      csr_ntc_data;

  sur_ing u_ing (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_ord_tvalid   (s_ord_tvalid),
    .s_ord_tready   (s_ord_tready),
    .s_ord_tdata    (s_ord_tdata),
    .s_ord_tlast    (s_ord_tlast),
    .s_ord_tuser    (s_ord_tuser),
    .evt_order_hold (evt_order_hold),
    .vdt_credit_ok  (vdt_credit_ok),
    .csr_seq_we     (1'b0),
    .csr_seq_session(4'd0),
    .csr_seq_value  (32'd0),
    .ing_valid_c2   (ing_valid_c2),
    .ing_kind_c2    (ing_kind_c2),
    .ing_reason_c2  (ing_reason_c2),
    .ing_session_c2 (ing_session_c2),
    .ing_desc_c2    (ing_desc_c2),
    .ing_sets_c2    (ing_sets_c2),
    .ing_busy       (ing_busy),
    .ing_seq_expect (ing_seq_expect)
  );

  sur_evt u_evt (
    .clk            (clk),
    .rst_n          (rst_n),
    .time_ns        (time_ns),
    .s_evt_tvalid   (s_evt_tvalid),
    .s_evt_tready   (s_evt_tready),
    .s_evt_tdata    (s_evt_tdata),
    .s_evt_tlast    (s_evt_tlast),
    .s_evt_tuser    (s_evt_tuser),
    .ing_valid_c2   (ing_valid_c2),
    .ing_kind_c2    (ing_kind_c2),
    .ing_reason_c2  (ing_reason_c2),
    .ing_session_c2 (ing_session_c2),
    .ing_desc_c2    (ing_desc_c2),
    .ing_sets_c2    (ing_sets_c2),
    .ing_busy       (ing_busy),
    .csr_ctl_req    (csr_ctl_req),
    .csr_ctl_kind   (csr_ctl_kind),
    .csr_ctl_table  (csr_ctl_table),
    .csr_ctl_write  (csr_ctl_write),
    .csr_ctl_addr   (csr_ctl_addr),
    .csr_ctl_data   (csr_ctl_data),
    .tbl_stall      (tbl_stall),
    .tbl_init_done  (tbl_init_done),
    .op_valid_p0    (op_valid_p0),
    .op_kind_p0     (op_kind_p0),
    .op_reason_p0   (op_reason_p0),
    .op_session_p0  (op_session_p0),
    .op_desc_p0     (op_desc_p0),
    .op_sets_p0     (op_sets_p0),
    .op_time_p0     (op_time_p0),
    .op_stamp_p0    (op_stamp_p0),
    .ctl_valid_p0   (ctl_valid_p0),
    .ctl_table_p0   (ctl_table_p0),
    .ctl_write_p0   (ctl_write_p0),
    .ctl_addr_p0    (ctl_addr_p0),
    .ctl_data_p0    (ctl_data_p0),
    .evt_ctl_ack    (evt_ctl_ack),
    .evt_order_hold (evt_order_hold),
    .evt_init_done  (evt_init_done),
    .evt_stamp      (evt_stamp)
  );

  sur_vdt u_vdt (
    .clk                (clk),
    .rst_n              (rst_n),
    .op_valid_p0        (op_valid_p0),
    .op_kind_p0         (op_kind_p0),
    .op_reason_p0       (op_reason_p0),
    .op_session_p0      (op_session_p0),
    .op_desc_p0         (op_desc_p0),
    .op_stamp_p0        (op_stamp_p0),
    .ing_valid_c2       (ing_valid_c2),
    .ing_busy           (ing_busy),
    .map_fail_p10       (map_fail_p10),
    .map_reason_p10     (map_reason_p10),
    .ari_fail_p10       (ari_fail_p10),
    .ari_reason_p10     (ari_reason_p10),
    .wot_fail_p10       (wot_fail_p10),
    .wot_reason_p10     (wot_reason_p10),
    .wot_detail_p10     (wot_detail_p10),
    .wot_used_p10       (wot_used_p10),
    .exp_fail_p10       (exp_fail_p10),
    .exp_reason_p10     (exp_reason_p10),
    .exp_dbe_p10        (exp_dbe_p10),
    .wsh_fail_p10       (wsh_fail_p10),
    .wsh_reason_p10     (wsh_reason_p10),
    .wsh_dbe_p10        (wsh_dbe_p10),
    .wsh_cancel_p10     (wsh_cancel_p10),
    .thr_fail_p10       (thr_fail_p10),
    .thr_reason_p10     (thr_reason_p10),
    .wot_token_p11      (wot_token_p11),
    .wot_orig_token_p11 (wot_orig_token_p11),
    .wsh_cancel_mask_p11 (wsh_cancel_mask_p11),
    .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
    .csr_ntc_valid      (csr_ntc_valid),
    .csr_ntc_data       (csr_ntc_data),
    .vdt_commit_p11     (vdt_commit_p11),
    .vdt_mark_p11       (vdt_mark_p11),
    .vdt_reason_p11     (vdt_reason_p11),
    .vdt_credit_ok      (vdt_credit_ok),
    .vdt_count_valid    (vdt_count_valid),
    .vdt_count_reason   (vdt_count_reason),
    .vdt_ntc_drop       (vdt_ntc_drop),
    .vdt_alarm_valid    (vdt_alarm_valid),
    .vdt_alarm_code     (vdt_alarm_code),
    .m_egr_tvalid       (m_egr_tvalid),
    .m_egr_tready       (m_egr_tready),
    .m_egr_tdata        (m_egr_tdata),
    .m_egr_tlast        (m_egr_tlast),
    .m_egr_tdest        (m_egr_tdest),
    .m_egr_tuser        (m_egr_tuser),
    .m_rej_tvalid       (m_rej_tvalid),
    .m_rej_tready       (m_rej_tready),
    .m_rej_tdata        (m_rej_tdata),
    .m_rej_tlast        (m_rej_tlast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int unsigned now;
  int unsigned errors;
  bit          tbl_stall_seen;
  bit          evt_order_hold_next;

  localparam int ERROR_LIMIT = 100;

  // a broken design can fail on every beat, so the run stops early
  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  `include "sur_hash_ref.svh"

  // knobs of the current phase
  int unsigned gap_percent;
  int unsigned bad_percent;
  int unsigned truncated_percent;
  int unsigned egr_stall_percent;
  int unsigned rej_stall_percent;
  int unsigned stall_percent;
  int unsigned ctl_percent;
  int unsigned notice_percent;
  int unsigned fail_percent;
  int unsigned cancel_percent;
  int unsigned cancel_slots;
  int unsigned cancel_mix;
  bit          entries_only;
  bit          strict;
  bit          ready_watch;
  int unsigned ready_drops;
  int unsigned credit_drops;
  int unsigned full_rate_events;

  // ---------------------------------------------------------------------------
  // Ingress source
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [255:0] data;
    logic         last;
    logic [4:0]   user;
  } beat_t;

  typedef struct {
    logic [SUR_OP_W-1:0] kind;
    logic [255:0]        beat;
    bit                  last_half;
  } event_op_t;

  event_op_t   events_expected[$];
  bit          events_on;
  int unsigned event_percent;
  bit          event_taken;
  int unsigned events_launched;
  int unsigned event_beats_in;
  int unsigned event_beats_out;
  int unsigned backlog_peak;
  int unsigned shared_slots;

  beat_t       stimulus[$];
  logic [31:0] planned_seq[SUR_SESSIONS];
  int unsigned to_generate;
  int unsigned packets_sent;
  bit          accepted;

  task automatic queue_packet();
    bit [511:0] desc;
    int         session;
    int         lot;
    int         tick;
    int         order_type;
    beat_t      beat;

    session = $urandom_range(0, SUR_SESSIONS - 1);
    for (int index = 0; index < 16; index++)
      desc[32*index +: 32] = $urandom;
    lot        = $urandom_range(0, 3);
    tick       = $urandom_range(0, 4);
    order_type = $urandom_range(1, 2);
    desc[SUR_D_MSG +: 8]       = entries_only ? ($urandom_range(0, 1) ? 8'd1 : 8'd3) : 8'($urandom_range(1, 3));
    desc[SUR_D_SIDE +: 8]      = 8'($urandom_range(1, 3));
    desc[SUR_D_ORD_TYPE +: 8]  = 8'(order_type);
    desc[SUR_D_LOT_CODE +: 4]  = 4'(lot);
    desc[SUR_D_TICK_CODE +: 4] = 4'(tick);
    desc[SUR_D_QTY +: 32]      = 32'($urandom_range(1, 1000)) * 32'(lot == 0 ? 1 : lot == 1 ? 10 : lot == 2 ? 100 : 1000);
    desc[SUR_D_PRICE +: 64]    = (order_type == 2) ? 64'd0 :
                                 64'($urandom_range(1, 1000)) * 64'(tick == 0 ? 1 : tick == 1 ? 100 :
                                                                    tick == 2 ? 10_000 : tick == 3 ? 50_000 : 100_000);
    if ($urandom_range(0, 99) < bad_percent)
      desc[SUR_D_SIDE +: 8] = 8'd9;
    desc[SUR_D_SEQ +: 32] = planned_seq[session];
    planned_seq[session]++;
    desc[SUR_D_CRC +: 32] = sur_crc32_bytes(desc, SUR_D_CRC_BYTES);

    beat.data = desc[255:0];
    beat.user = {1'b0, 4'(session)};
    if ($urandom_range(0, 99) < truncated_percent) begin
      // a one-beat packet does not advance the sequence
      planned_seq[session]--;
      beat.last = 1'b1;
      stimulus.push_back(beat);
    end else begin
      beat.last = 1'b0;
      stimulus.push_back(beat);
      beat.data = desc[511:256];
      beat.last = 1'b1;
      stimulus.push_back(beat);
    end
    packets_sent++;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      while (to_generate > 0 && stimulus.size() < 8) begin
        queue_packet();
        to_generate--;
      end
      if (!s_ord_tvalid || accepted) begin
        if (stimulus.size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
          s_ord_tvalid <= 1'b1;
          s_ord_tdata  <= stimulus[0].data;
          s_ord_tlast  <= stimulus[0].last;
          s_ord_tuser  <= stimulus[0].user;
          void'(stimulus.pop_front());
        end else begin
          s_ord_tvalid <= 1'b0;
        end
      end
      m_egr_tready <= ($urandom_range(0, 99) >= egr_stall_percent);
      m_rej_tready <= ($urandom_range(0, 99) >= rej_stall_percent);
      tbl_stall    <= ($urandom_range(0, 99) < stall_percent);
      if (!events_on) begin
        s_evt_tvalid <= 1'b0;
      end else if (!s_evt_tvalid || event_taken) begin
        if ($urandom_range(0, 99) < event_percent) begin
          s_evt_tvalid <= 1'b1;
          s_evt_tdata  <= event_beat();
          s_evt_tlast  <= 1'b1;
          s_evt_tuser  <= ($urandom_range(0, 19) == 0);
        end else begin
          s_evt_tvalid <= 1'b0;
        end
      end
    end
  end

  // A one-beat event whose launch is fixed by its type byte alone. The fields pass the
  // ingress checks except for the types outside 1 to 9, and a replace ack names one token
  // twice. The replace reject and packets of several beats are left to the unit bench of
  // the arbiter.
  function automatic logic [255:0] event_beat();
    logic [255:0] beat;
    logic [7:0]   kind;
    for (int index = 0; index < 8; index++)
      beat[32*index +: 32] = $urandom;
    kind = 8'($urandom_range(0, 10));
    if (kind == SUR_EV_REPLACE_REJ)
      kind = SUR_EV_FILL;
    beat[SUR_E_TYPE +: 8]      = kind;
    beat[SUR_E_SESSION +: 8]   = 8'($urandom_range(0, SUR_SESSIONS - 1));
    beat[SUR_E_SYMBOL +: 16]   = 16'($urandom_range(0, 63));
    beat[SUR_E_PRICE + 63]     = 1'b0;
    beat[SUR_E_PRICE]          = 1'b1;
    beat[SUR_E_FILL_QTY +: 32] = 32'($urandom_range(1, 32'h7FFF_FFFF));
    beat[SUR_E_EXEC_ID +: 32]  = 32'($urandom_range(1, 32'hFFFF_FFFF));
    if (kind == SUR_EV_REPLACE_ACK)
      beat[SUR_E_TOKEN2 +: 32] = beat[SUR_E_TOKEN +: 32];
    return beat;
  endfunction

  // slot operations of an event beat, from the event type byte
  function automatic void expect_event(logic [255:0] beat, bit last, bit error);
    event_op_t op;
    op.beat = beat;
    op.last_half = 1'b1;
    if (error || !last) begin
      op.kind = SUR_OP_EV_BAD;
    end else begin
      case (beat[7:0])
        SUR_EV_ACK:          op.kind = SUR_OP_EV_ACK;
        SUR_EV_FILL:         op.kind = SUR_OP_EV_FILL;
        SUR_EV_CANCEL_ACK:   op.kind = SUR_OP_EV_CANCEL_ACK;
        SUR_EV_REPLACE_REJ:  op.kind = SUR_OP_EV_REPL_REJECT;
        SUR_EV_CANCEL_REJ:   op.kind = SUR_OP_EV_CANCEL_REJ;
        SUR_EV_EXCH_REJECT:  op.kind = SUR_OP_EV_EXCH_REJECT;
        SUR_EV_UNSOL_CANCEL: op.kind = SUR_OP_EV_UNSOL_CANCEL;
        SUR_EV_REF_PRICE:    op.kind = SUR_OP_EV_REF_PRICE;
        SUR_EV_REPLACE_ACK: begin
          op.kind = SUR_OP_EV_REPL_CLOSE;
          op.last_half = 1'b0;
          events_expected.push_back(op);
          op.kind = SUR_OP_EV_REPL_SET;
          op.last_half = 1'b1;
        end
        default:             op.kind = SUR_OP_EV_BAD;
      endcase
    end
    events_expected.push_back(op);
  endfunction

  // ---------------------------------------------------------------------------
  // Software: control operations and notices
  // ---------------------------------------------------------------------------

  int unsigned ctl_requested_at;
  int unsigned ctl_launched;
  int unsigned ctl_longest_wait;
  int unsigned ctl_starved;
  int unsigned wash_reads;
  int unsigned ctl_stalled;
  bit          ctl_acked;
  int unsigned notices_sent;
  logic [127:0] notices[$];

  // event outcomes: the share of events that raise an alarm or meet a double-bit error
  int unsigned alarm_percent;
  int unsigned dbe_percent;
  int unsigned alarms_by_code[256];
  int unsigned alarm_beats_out;
  int unsigned alarms_skipped;
  int unsigned ecc_outcomes;
  int unsigned events_applied;
  bit          alarm_due;
  logic [127:0] alarm_due_beat;

  always @(negedge clk) begin
    if (rst_n) begin
      // software raises the next request at least a cycle after the ack
      if (!csr_ctl_req && !ctl_acked && $urandom_range(0, 999) < ctl_percent) begin
        csr_ctl_req   <= 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          csr_ctl_kind  <= SUR_OP_NONE;
          csr_ctl_table <= 4'($urandom_range(SUR_TID_ACCOUNT, SUR_TID_SYMBOL));
        end else begin
          csr_ctl_kind  <= 5'($urandom_range(SUR_OP_CTL_LOCK_CLEAR, SUR_OP_CTL_ORDER_READ));
          csr_ctl_table <= 4'($urandom_range(SUR_TID_LOCK, SUR_TID_ORDER));
          // one slot command in six is a WASH read
          if ($urandom_range(0, 5) == 0) begin
            csr_ctl_kind  <= SUR_OP_CTL_WASH_READ;
            csr_ctl_table <= SUR_TID_WASH;
          end
        end
        csr_ctl_write <= 1'($urandom_range(0, 1));
        csr_ctl_addr  <= 16'($urandom);
        csr_ctl_data  <= {16{$urandom}};
        ctl_requested_at <= now;
        ctl_stalled      <= 0;
      end

      csr_ntc_valid <= 1'b0;
      if ($urandom_range(0, 999) < notice_percent) begin
        csr_ntc_valid <= 1'b1;
        csr_ntc_data  <= {32'(notices_sent), {11{8'($urandom)}}, SUR_RJ_NOTICE};
        notices_sent++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stub table units: results at P10 and tokens at P11, planned at launch
  // ---------------------------------------------------------------------------

  // stub units, in the order map, arith, wot, exp, wsh, thr
  localparam int UNITS    = 6;
  localparam int UNIT_EXP = 3;
  localparam int UNIT_WSH = 4;
  localparam int UNIT_THR = 5;

  typedef struct {
    bit                                   order;
    bit                                   verdict;
    bit                                   commit;
    bit [UNITS-1:0]                       fails;
    logic [SUR_REASON_W-1:0]              reasons[UNITS];
    logic [SUR_TOKEN_W-1:0]               token;
    logic [SUR_TOKEN_W-1:0]               orig_token;
    bit                                   cancel;
    bit                                   mark;
    logic [SUR_WASH_SLOTS-1:0]            mask;
    logic [SUR_WASH_SLOTS*SUR_GC_W-1:0]   slots;
    logic [SUR_REASON_W-1:0]              reason;
    // event outcome: what sur_wot, sur_exp and sur_wsh report, and the alarm expected
    bit                                   from_event;
    logic [SUR_REASON_W-1:0]              wot_reason;
    logic [31:0]                          detail;
    bit                                   used;
    bit                                   exp_dbe;
    bit                                   wsh_dbe;
    bit                                   alarm;
    logic [SUR_REASON_W-1:0]              alarm_code;
    logic [127:0]                         alarm_beat;
  } plan_t;

  plan_t plans[int unsigned];

  typedef struct {
    int unsigned             c0;
    int unsigned             launch;
    logic [255:0]            egress;
    logic [3:0]              dest;
    logic [31:0]             stamp;
    logic [127:0]            reject;
    logic [SUR_REASON_W-1:0] reason;
  } expect_t;

  // gate cancels owed by one order, with the slots not yet seen on egress
  typedef struct {
    int unsigned                        c0;
    logic [SUR_WASH_SLOTS-1:0]          left;
    logic [SUR_WASH_SLOTS*SUR_GC_W-1:0] slots;
    logic [7:0]                         side;
    logic [15:0]                        symbol;
    logic [31:0]                        stamp;
  } cancel_t;

  cancel_t     cancel_expected[$];
  bit          egress_load_at[int unsigned];
  int unsigned last_cancel_load;
  int unsigned cancels_out;
  int unsigned short_cancels;
  int unsigned cancels_first;
  int unsigned cancels_behind;
  int unsigned marks;
  int unsigned orders_launched;

  expect_t     egr_expected[$];
  expect_t     rej_expected[$];
  expect_t     count_expected[$];
  int unsigned c0_cycles[$];
  int unsigned verdicts;
  int unsigned accepts;
  int unsigned rejects;
  int unsigned notices_out;
  int unsigned notices_skipped;
  int unsigned drop_pulses;

  // reasons in the order they rank
  function automatic int rank_of(logic [SUR_REASON_W-1:0] code);
    if (code == SUR_RSN_LOCATE)
      return SUR_RSN_POSITION + 1;
    if (code == SUR_RSN_LONG_SALE)
      return SUR_RSN_POSITION + 2;
    if (code > SUR_RSN_POSITION)
      return code + 2;
    return code;
  endfunction

  function automatic logic [SUR_REASON_W-1:0] ranked_first(plan_t plan);
    logic [SUR_REASON_W-1:0] reason;
    reason = '0;
    for (int unit = 0; unit < UNITS; unit++)
      if (plan.fails[unit] && (reason == 0 || rank_of(plan.reasons[unit]) < rank_of(reason)))
        reason = plan.reasons[unit];
    return reason;
  endfunction

  // reason pairs for the rank phase, one pair per order
  typedef struct {
    int                      first_unit;
    logic [SUR_REASON_W-1:0] first_reason;
    int                      second_unit;
    logic [SUR_REASON_W-1:0] second_reason;
    bit                      cancel;
  } pair_t;

  pair_t       pairs[$];
  int unsigned pairs_launched;
  logic [SUR_REASON_W-1:0] rank_moved[2] = '{SUR_RSN_LOCATE, SUR_RSN_LONG_SALE};

  // Outcome of the event on the launch bus as the stub units report it, and the
  // alarm the interface rules give for it (checks in priority order, double-bit
  // errors before the record checks, and no beat of its own for ECC_DOUBLE).
  function automatic void plan_event(ref plan_t plan);
    int unsigned pick;
    bit          garbage;
    bit          wot_fail;
    logic [SUR_REASON_W-1:0] code;

    garbage      = (op_kind_p0 == SUR_OP_EV_BAD);
    plan.from_event   = 1'b1;
    plan.detail  = $urandom;
    plan.used    = 1'($urandom_range(0, 1));
    plan.exp_dbe = ($urandom_range(0, 99) < dbe_percent);
    plan.wsh_dbe = ($urandom_range(0, 99) < dbe_percent);
    wot_fail     = 1'b0;
    plan.wot_reason = SUR_RSN_NONE;
    if (garbage) begin
      plan.used    = 1'b0;
      plan.exp_dbe = 1'b0;
      plan.wsh_dbe = 1'b0;
    end else if ($urandom_range(0, 99) < alarm_percent) begin
      pick = $urandom_range(0, 9);
      if (pick < 2) begin
        // the record is not live under the token
        plan.used       = 1'b0;
        plan.wot_reason = pick == 0 ? SUR_RSN_EV_UNKNOWN : SUR_RSN_EV_STALE;
        wot_fail        = 1'b1;
      end else if (pick < 7) begin
        plan.used       = 1'b1;
        plan.wot_reason = 8'($urandom_range(SUR_RSN_EV_MISMATCH, SUR_RSN_EV_STATE));
        wot_fail        = 1'b1;
      end else if (pick < 9) begin
        plan.used       = 1'b1;
        plan.wot_reason = SUR_RSN_EV_OVERFILL;
      end else begin
        // its record, pending word or execution-ID set
        plan.wot_reason = SUR_RSN_ECC_DOUBLE;
        wot_fail        = 1'b1;
      end
    end

    // noise from the units that have no say over an event
    for (int unit = 0; unit < UNITS; unit++)
      if (unit != 2 && $urandom_range(0, 99) < fail_percent / 3) begin
        plan.fails[unit]   = 1'b1;
        plan.reasons[unit] = 8'($urandom_range(SUR_RSN_ECC, SUR_RSN_WASH_RETRY));
      end
    plan.fails[2]   = wot_fail;
    plan.reasons[2] = plan.wot_reason;

    if (garbage)
      code = SUR_RSN_EV_GARBAGE;
    else if (plan.wot_reason == SUR_RSN_ECC_DOUBLE || (plan.used && (plan.exp_dbe || plan.wsh_dbe)))
      code = SUR_RSN_ECC_DOUBLE;
    else
      code = plan.wot_reason;
    plan.commit     = !garbage && !wot_fail && code != SUR_RSN_ECC_DOUBLE;
    plan.alarm      = code != SUR_RSN_NONE && code != SUR_RSN_ECC_DOUBLE;
    plan.alarm_code = plan.alarm ? code : SUR_RSN_NONE;
    plan.alarm_beat = {garbage ? 32'd0 : plan.detail, op_desc_p0[SUR_E_TOKEN +: 32], op_stamp_p0,
                       op_desc_p0[SUR_E_TYPE +: 8], op_desc_p0[SUR_E_SESSION +: 8], code, SUR_RJ_ALARM};
  endfunction

  // expected beats of a launched order, formatted from the interface rules
  function automatic expect_t format(plan_t plan, int unsigned launch);
    expect_t      item;
    bit           entry;
    logic [7:0]   msg;
    logic [SUR_REASON_W-1:0] reason;

    item.launch = launch;
    item.egress = '0;
    entry = (op_kind_p0 == SUR_OP_NEW || op_kind_p0 == SUR_OP_REPLACE);
    msg   = (op_kind_p0 == SUR_OP_CANCEL) ? SUR_EGR_CANCEL :
            (op_kind_p0 == SUR_OP_REPLACE) ? SUR_EGR_REPLACE : SUR_EGR_NEW;
    item.egress[7:0]     = msg;
    item.egress[15:8]    = op_desc_p0[15:8];
    item.egress[23:16]   = entry ? op_desc_p0[23:16] : 8'd0;
    item.egress[63:32]   = plan.token;
    item.egress[95:64]   = (op_kind_p0 == SUR_OP_REPLACE) ? plan.orig_token : 32'd0;
    item.egress[111:96]  = op_desc_p0[79:64];
    item.egress[127:112] = op_desc_p0[95:80];
    item.egress[191:128] = (entry && op_desc_p0[23:16] == 8'd1) ? op_desc_p0[191:128] : 64'd0;
    item.egress[223:192] = entry ? op_desc_p0[127:96] : 32'd0;
    item.egress[255:224] = op_desc_p0[223:192];
    item.dest  = op_session_p0;
    item.stamp = op_stamp_p0;
    reason = plan.reason;
    item.reason = reason;
    item.reject = {op_desc_p0[255:192], op_stamp_p0, op_desc_p0[7:0], 4'd0, op_session_p0, reason,
                   SUR_RJ_REJECT};
    return item;
  endfunction

  always @(posedge clk) begin
    plan_t   plan;
    expect_t item;
    bit      is_order;
    bit      is_event;
    int unsigned waited;
    bit      clean;
    bit      entry;
    int unsigned cancel_odds;
    cancel_t gate;
    int      slot;
    logic [255:0] gate_beat;
    bit      paired;
    pair_t   pair;
    event_op_t event_op;

    if (rst_n) begin
      now <= now + 1;
      if (now > CYCLE_LIMIT) begin
        fail("watchdog");
        $finish;
      end
      accepted  <= s_ord_tvalid && s_ord_tready;
      ctl_acked <= evt_ctl_ack;
      if (s_ord_tvalid && s_ord_tready && s_ord_tlast)
        c0_cycles.push_back(now);

      // launch bus
      if (op_time_p0 !== time_ns)
        fail("op_time_p0 is not time_ns");
      if (!evt_init_done && (op_valid_p0 || ctl_valid_p0 || s_ord_tready))
        fail("activity before init");
      is_order = op_valid_p0 && (op_kind_p0 inside {SUR_OP_NEW, SUR_OP_CANCEL, SUR_OP_REPLACE, SUR_OP_BAD});
      is_event = op_valid_p0 && (op_kind_p0 inside {[SUR_OP_EV_ACK:SUR_OP_EV_REPL_RESTORE]});
      if (op_valid_p0 && !is_order && !is_event &&
          !(op_kind_p0 inside {[SUR_OP_CTL_LOCK_CLEAR:SUR_OP_CTL_WASH_READ]}))
        fail($sformatf("unexpected kind %0d on the launch bus", op_kind_p0));

      // events, oldest first, each with the stamp of what launched before it
      event_taken <= s_evt_tvalid && s_evt_tready;
      if (event_beats_in - event_beats_out >= SUR_EVT_MARK && !evt_order_hold_next)
        fail($sformatf("backlog %0d without an ingress hold", event_beats_in - event_beats_out));
      if (is_event) begin
        if (events_expected.size() == 0) begin
          fail("event launch without an event");
        end else begin
          event_op = events_expected.pop_front();
          // garbage carries EV_GARBAGE as its reason or none, and its fields are not used
          if (event_op.kind == SUR_OP_EV_BAD) begin
            if (op_kind_p0 !== SUR_OP_EV_BAD || !(op_reason_p0 inside {SUR_RSN_NONE, SUR_RSN_EV_GARBAGE}))
              fail($sformatf("event kind %0d reason %h, expected garbage", op_kind_p0, op_reason_p0));
          end else if (op_kind_p0 !== event_op.kind || op_desc_p0 !== {64'd0, event_op.beat} ||
                       op_session_p0 !== event_op.beat[SUR_E_SESSION +: 4] || op_reason_p0 !== 8'd0) begin
            fail($sformatf("event kind %0d, expected %0d", op_kind_p0, event_op.kind));
          end
          if (op_stamp_p0 !== {16'(ctl_launched + (ctl_valid_p0 ? 1 : 0)), 16'(events_launched)})
            fail($sformatf("event stamp %h after %0d control operations and %0d events", op_stamp_p0,
                           ctl_launched, events_launched));
          if (tbl_stall_seen)
            fail("event launched under a table stall");
          if (event_op.last_half)
            event_beats_out++;
        end
        events_launched++;
      end
      if (s_evt_tvalid && s_evt_tready) begin
        expect_event(s_evt_tdata, s_evt_tlast, s_evt_tuser[0]);
        event_beats_in++;
      end
      if (event_beats_in - event_beats_out > backlog_peak)
        backlog_peak = event_beats_in - event_beats_out;
      evt_order_hold_next = (event_beats_in - event_beats_out >= SUR_EVT_MARK) ? 1'b1 : evt_order_hold;
      tbl_stall_seen <= tbl_stall;
      if (ing_valid_c2 && (!op_valid_p0 || op_kind_p0 !== ing_kind_c2 || op_desc_p0 !== ing_desc_c2 ||
                           op_reason_p0 !== ing_reason_c2 || op_session_p0 !== ing_session_c2))
        fail("order not launched in c2");
      if (ing_valid_c2 && (ctl_valid_p0 || evt_ctl_ack))
        fail("control operation beside an order");
      if (op_sets_p0 !== (is_order ? order_sets_ref(op_session_p0, op_desc_p0[SUR_D_CLORDID+:SUR_CLORDID_W],
                                                op_desc_p0[SUR_D_ORIG_ID+:SUR_CLORDID_W]) : '0))
        fail($sformatf("index sets %h with kind %0d, valid %b", op_sets_p0, op_kind_p0, op_valid_p0));

      // control operations
      if (evt_ctl_ack) begin
        if (!csr_ctl_req)
          fail("ack without a request");
        if (csr_ctl_kind == SUR_OP_NONE) begin
          if (!ctl_valid_p0 || (op_valid_p0 && !is_event) || ctl_table_p0 !== csr_ctl_table ||
              ctl_addr_p0 !== csr_ctl_addr || ctl_data_p0 !== csr_ctl_data || ctl_write_p0 !== csr_ctl_write)
            fail("side-channel operation launched wrong");
          if (is_event && op_kind_p0 == SUR_OP_EV_REF_PRICE && csr_ctl_table == SUR_TID_SYMBOL)
            fail("symbol operation beside a reference price event");
          if (is_event)
            shared_slots++;
        end else if (!op_valid_p0 || op_kind_p0 !== csr_ctl_kind || ctl_valid_p0 ||
                     ctl_addr_p0 !== csr_ctl_addr || ctl_data_p0 !== csr_ctl_data) begin
          fail("slot control operation launched wrong");
        end
        if (op_stamp_p0 !== {16'(ctl_launched), 16'(events_launched)} && op_valid_p0 && !is_event)
          fail($sformatf("control stamp %h after %0d launches", op_stamp_p0, ctl_launched));
        // a table stall holds a slot operation on top of its wait
        waited = now - ctl_requested_at - ((csr_ctl_kind == SUR_OP_NONE) ? 0 : ctl_stalled);
        if (waited > ctl_longest_wait)
          ctl_longest_wait = waited;
        if (waited >= SUR_CTL_STARVE - SUR_LAUNCH_CYCLE - 1)
          ctl_starved++;
        if (waited > SUR_CTL_STARVE)
          fail($sformatf("control operation waited %0d cycles", waited));
        if (csr_ctl_kind != SUR_OP_NONE && tbl_stall_seen)
          fail("slot control operation launched under a table stall");
        ctl_launched++;
        csr_ctl_req <= 1'b0;
      end else if (ctl_valid_p0) begin
        fail("side channel without an ack");
      end
      if (csr_ctl_req && tbl_stall_seen)
        ctl_stalled++;

      // plan the unit results of this launch
      plan = '{default: '0};
      plan.order   = is_order;
      plan.verdict = is_order;
      clean = is_order && op_kind_p0 != SUR_OP_BAD;
      entry = clean && op_reason_p0 == 0 && op_kind_p0 inside {SUR_OP_NEW, SUR_OP_REPLACE};
      if (clean && $urandom_range(0, 99) < fail_percent) begin
        for (int unit = 0; unit < UNITS; unit++) begin
          plan.fails[unit]   = 1'($urandom_range(0, 1));
          plan.reasons[unit] = 8'($urandom_range(SUR_RSN_ECC, SUR_RSN_POSITION_FULL));
        end
        if ($urandom_range(0, 3) == 0)
          plan.reasons[UNIT_EXP] = $urandom_range(0, 1) ? SUR_RSN_LOCATE : SUR_RSN_LONG_SALE;
        if (plan.fails == 0)
          plan.fails[$urandom_range(0, UNITS - 1)] = 1'b1;
        plan.reasons[UNIT_WSH] = ($urandom_range(0, 4) == 0) ? SUR_RSN_ECC :
                                 8'($urandom_range(SUR_RSN_WASH_SET_FULL, SUR_RSN_WASH_RETRY));
        plan.reasons[UNIT_THR] = ($urandom_range(0, 4) == 0) ? SUR_RSN_ECC :
                                 8'($urandom_range(SUR_RSN_THROTTLE_SESS, SUR_RSN_REPEAT));
      end

      // every order of the rank phase fails with one pair of reasons
      paired = clean && pairs.size() > 0;
      if (paired) begin
        pair = pairs.pop_front();
        plan.fails = '0;
        plan.fails[pair.first_unit]    = 1'b1;
        plan.reasons[pair.first_unit]  = pair.first_reason;
        plan.fails[pair.second_unit]   = 1'b1;
        plan.reasons[pair.second_unit] = pair.second_reason;
        pairs_launched++;
      end

      // Gate cancels, and a mask and slots that must be ignored when no order is
      // marked. Resting sells can be short sales.
      for (int index = 0; index < SUR_WASH_SLOTS; index++)
        plan.slots[SUR_GC_W*index +: SUR_GC_W] = {
          1'(op_desc_p0[SUR_D_SIDE +: 8] == SUR_SIDE_BUY && $urandom_range(0, 2) == 0), 4'($urandom), 32'($urandom)
        };
      plan.mask = 16'($urandom);
      cancel_odds = (ready_watch || cancel_mix < cancel_percent) ? cancel_percent : cancel_mix;
      if (paired) begin
        plan.cancel = entry && pair.cancel;
        if (plan.cancel)
          plan.mask = 16'($urandom_range(1, 16'hFFFF));
      end else if (entry && $urandom_range(0, 99) < cancel_odds) begin
        plan.fails[UNIT_WSH]   = 1'b1;
        plan.reasons[UNIT_WSH] = $urandom_range(0, 1) ? SUR_RSN_WASH_RETRY : SUR_RSN_WASH_CROSS;
        plan.cancel            = 1'b1;
        plan.mask              = '0;
        if (cancel_slots >= SUR_WASH_SLOTS) begin
          plan.mask = '1;
        end else begin
          repeat ((cancel_slots == 0) ? $urandom_range(1, SUR_WASH_SLOTS) : cancel_slots)
            plan.mask[$urandom_range(0, SUR_WASH_SLOTS - 1)] = 1'b1;
        end
      end else if (entry && plan.fails[UNIT_WSH] &&
                   plan.reasons[UNIT_WSH] inside {SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY}) begin
        // the matcher sends cancels without knowing what the other units found
        plan.cancel = 1'($urandom_range(0, 1));
        plan.mask   = 16'($urandom_range(1, 16'hFFFF));
      end else if (!entry && $urandom_range(0, 9) == 0) begin
        plan.cancel = 1'b1;
      end
      plan.mark   = entry && plan.cancel && (plan.fails & ~(UNITS'(1) << UNIT_WSH)) == 0;
      plan.commit = (clean && plan.fails == 0) ||
                    (op_valid_p0 && op_kind_p0 inside {[SUR_OP_CTL_LOCK_CLEAR:SUR_OP_CTL_WASH_READ]});
      if (is_event) begin
        plan_event(plan);
        if (plan.commit)
          events_applied++;
        if (plan.alarm_code == SUR_RSN_NONE && !plan.commit && op_kind_p0 != SUR_OP_EV_BAD)
          ecc_outcomes++;
      end else begin
        // double-bit flags beside orders and control operations must change nothing here
        plan.used    = 1'($urandom_range(0, 1));
        plan.exp_dbe = ($urandom_range(0, 99) < dbe_percent);
        plan.wsh_dbe = ($urandom_range(0, 99) < dbe_percent);
        plan.detail  = $urandom;
      end
      if (op_valid_p0 && op_kind_p0 == SUR_OP_CTL_WASH_READ)
        wash_reads++;
      plan.reason = !is_order ? 8'd0 : (op_reason_p0 != 0) ? op_reason_p0 : plan.commit ? 8'd0 : ranked_first(plan);
      plan.token      = $urandom;
      plan.orig_token = $urandom;
      plans[now] = plan;

      if (is_order) begin
        item = format(plan, now);
        if (c0_cycles.size() == 0) begin
          fail("launch without a packet");
        end else begin
          item.c0 = c0_cycles.pop_front();
          if (now != item.c0 + SUR_LAUNCH_CYCLE)
            fail($sformatf("launch %0d cycles after c0", now - item.c0));
        end
        if (op_stamp_p0 !== {16'(ctl_launched), 16'(events_launched)})
          fail($sformatf("order stamp %h after %0d control operations", op_stamp_p0, ctl_launched));
        if (op_kind_p0 != SUR_OP_BAD && plan.fails == 0) begin
          egr_expected.push_back(item);
          egress_load_at[item.c0 + SUR_VERDICT_CYCLE - 1] = 1'b1;
        end else begin
          rej_expected.push_back(item);
        end
        count_expected.push_back(item);
        orders_launched++;
        if (plan.mark)
          marks++;
        if (plan.mark && plan.mask != 0) begin
          gate.c0     = item.c0;
          gate.left   = plan.mask;
          gate.slots  = plan.slots;
          gate.side   = (op_desc_p0[SUR_D_SIDE +: 8] == SUR_SIDE_BUY) ? SUR_SIDE_SELL : SUR_SIDE_BUY;
          gate.symbol = op_desc_p0[SUR_D_SYMBOL +: 16];
          gate.stamp  = op_stamp_p0;
          cancel_expected.push_back(gate);
        end
      end

      // stub outputs for the operations at P10 and P11, seen in the next cycle
      if (plans.exists(now - (SUR_P_DECIDE - 1))) begin
        plan = plans[now - (SUR_P_DECIDE - 1)];
        map_fail_p10   <= plan.fails[0];
        ari_fail_p10   <= plan.fails[1];
        wot_fail_p10   <= plan.fails[2];
        exp_fail_p10   <= plan.fails[3];
        map_reason_p10 <= plan.fails[0] ? plan.reasons[0] : 8'd0;
        ari_reason_p10 <= plan.fails[1] ? plan.reasons[1] : 8'd0;
        wot_reason_p10 <= plan.from_event ? plan.wot_reason : plan.fails[2] ? plan.reasons[2] : 8'd0;
        wot_detail_p10 <= plan.detail;
        wot_used_p10   <= plan.used;
        exp_dbe_p10    <= plan.exp_dbe;
        wsh_dbe_p10    <= plan.wsh_dbe;
        exp_reason_p10 <= plan.fails[3] ? plan.reasons[3] : 8'd0;
        wsh_fail_p10   <= plan.fails[UNIT_WSH];
        wsh_reason_p10 <= plan.fails[UNIT_WSH] ? plan.reasons[UNIT_WSH] : 8'd0;
        wsh_cancel_p10 <= plan.cancel;
        thr_fail_p10   <= plan.fails[UNIT_THR];
        thr_reason_p10 <= plan.fails[UNIT_THR] ? plan.reasons[UNIT_THR] : 8'd0;
      end else begin
        {map_fail_p10, ari_fail_p10, wot_fail_p10, exp_fail_p10, wsh_fail_p10, thr_fail_p10} <= '0;
        {map_reason_p10, ari_reason_p10, wot_reason_p10, exp_reason_p10, wsh_reason_p10, thr_reason_p10} <= '0;
        wsh_cancel_p10 <= 1'b0;
        {wot_used_p10, exp_dbe_p10, wsh_dbe_p10} <= '0;
        wot_detail_p10 <= $urandom;
      end
      if (plans.exists(now - (SUR_P_COMMIT - 1))) begin
        plan = plans[now - (SUR_P_COMMIT - 1)];
        wot_token_p11        <= plan.token;
        wot_orig_token_p11   <= plan.orig_token;
        wsh_cancel_mask_p11  <= plan.mask;
        wsh_cancel_slots_p11 <= plan.slots;
      end
      if (plans.exists(now - SUR_P_COMMIT)) begin
        plan = plans[now - SUR_P_COMMIT];
        if (vdt_commit_p11 !== plan.commit)
          fail($sformatf("commit %b, expected %b", vdt_commit_p11, plan.commit));
        if (vdt_mark_p11 !== plan.mark)
          fail($sformatf("mark %b, expected %b", vdt_mark_p11, plan.mark));
        if (vdt_reason_p11 !== plan.reason)
          fail($sformatf("final reason %h at P11, expected %h", vdt_reason_p11, plan.reason));
        if (vdt_alarm_valid !== plan.alarm || vdt_alarm_code !== plan.alarm_code)
          fail($sformatf("alarm %b code %h at P11, expected %b code %h", vdt_alarm_valid, vdt_alarm_code,
                         plan.alarm, plan.alarm_code));
        alarm_due      = plan.alarm;
        alarm_due_beat = plan.alarm_beat;
        plans.delete(now - SUR_P_COMMIT);
      end else if (vdt_commit_p11 !== 1'b0 || vdt_mark_p11 !== 1'b0 || vdt_reason_p11 !== 8'd0 ||
                   vdt_alarm_valid !== 1'b0) begin
        fail("commit, mark, reason or alarm without an operation");
      end

      // reason counter pulses at P22
      if (vdt_count_valid) begin
        if (count_expected.size() == 0) begin
          fail("count pulse without a verdict");
        end else begin
          item = count_expected.pop_front();
          if (vdt_count_reason !== item.reason)
            fail($sformatf("count reason %0d, expected %0d", vdt_count_reason, item.reason));
          if (now != item.launch + SUR_P_VERDICT)
            fail($sformatf("count pulse %0d cycles after launch", now - item.launch));
        end
      end

      // gate cancels: owed by the oldest order that still owes any, from its c24 on, and
      // with both outputs ready in exactly the cycles that verdicts leave free
      if (m_egr_tvalid && m_egr_tready && m_egr_tdata[7:0] == SUR_EGR_GATE_CANCEL) begin
        if (cancel_expected.size() == 0) begin
          fail("gate cancel without a marked order");
        end else begin
          gate = cancel_expected[0];
          slot = -1;
          for (int index = 0; index < SUR_WASH_SLOTS; index++)
            if (slot < 0 && gate.left[index] &&
                gate.slots[SUR_GC_W*index + SUR_GC_TOKEN +: 32] === m_egr_tdata[SUR_G_TOKEN +: 32] &&
                gate.slots[SUR_GC_W*index + SUR_GC_SESSION +: 4] === m_egr_tdest)
              slot = index;
          gate_beat = '0;
          gate_beat[7:0]     = SUR_EGR_GATE_CANCEL;
          gate_beat[15:8]    = (slot >= 0 && gate.slots[SUR_GC_W*slot + SUR_GC_SHORT]) ? SUR_SIDE_SHORT : gate.side;
          gate_beat[63:32]   = m_egr_tdata[63:32];
          gate_beat[127:112] = gate.symbol;
          if (slot < 0)
            fail($sformatf("gate cancel token %h dest %0d not owed by the oldest marked order",
                           m_egr_tdata[63:32], m_egr_tdest));
          else if (m_egr_tdata !== gate_beat || m_egr_tuser !== gate.stamp || m_egr_tlast !== 1'b1)
            fail($sformatf("gate cancel %h user %h, expected %h user %h", m_egr_tdata, m_egr_tuser, gate_beat,
                           gate.stamp));
          if (now < gate.c0 + SUR_VERDICT_CYCLE + 1)
            fail($sformatf("gate cancel on the port at c0 + %0d", now - gate.c0));
          if (egr_expected.size() > 0 && egr_expected[0].c0 < gate.c0)
            fail("gate cancel ahead of the verdict of an earlier order");
          if (strict) begin
            if (egress_load_at.exists(now - 1))
              fail("gate cancel in a cycle that a verdict needs");
            for (int unsigned cycle = (last_cancel_load + 1 > gate.c0 + SUR_VERDICT_CYCLE) ?
                                      last_cancel_load + 1 : gate.c0 + SUR_VERDICT_CYCLE;
                 cycle < now - 1; cycle++)
              if (!egress_load_at.exists(cycle)) begin
                fail($sformatf("gate cancel waited through the free cycle c0 + %0d", cycle - gate.c0));
                break;
              end
            if (now == gate.c0 + SUR_VERDICT_CYCLE + 1)
              cancels_first++;
            else
              cancels_behind++;
          end
          if (m_egr_tdata[15:8] == SUR_SIDE_SHORT)
            short_cancels++;
          last_cancel_load = now - 1;
          if (slot >= 0)
            gate.left[slot] = 1'b0;
          if (gate.left == 0)
            void'(cancel_expected.pop_front());
          else
            cancel_expected[0] = gate;
          cancels_out++;
        end
      end else if (m_egr_tvalid && m_egr_tready) begin
        if (egr_expected.size() == 0) begin
          fail("egress beat without an accepted order");
        end else begin
          item = egr_expected.pop_front();
          if (m_egr_tdata !== item.egress || m_egr_tdest !== item.dest || m_egr_tuser !== item.stamp ||
              m_egr_tlast !== 1'b1)
            fail($sformatf("egress %h dest %0d user %h, expected %h dest %0d user %h", m_egr_tdata, m_egr_tdest,
                           m_egr_tuser, item.egress, item.dest, item.stamp));
          if (strict && now != item.c0 + SUR_VERDICT_CYCLE)
            fail($sformatf("egress beat at c0 + %0d", now - item.c0));
          accepts++;
        end
      end

      // rejects and notices
      if (m_rej_tvalid && m_rej_tready) begin
        if (m_rej_tlast !== 1'b1)
          fail("reject beat without tlast");
        if (m_rej_tdata[7:0] == SUR_RJ_REJECT) begin
          if (rej_expected.size() == 0) begin
            fail("reject beat without a rejected order");
          end else begin
            item = rej_expected.pop_front();
            if (m_rej_tdata !== item.reject)
              fail($sformatf("reject %h, expected %h", m_rej_tdata, item.reject));
            if (strict && now != item.c0 + SUR_VERDICT_CYCLE)
              fail($sformatf("reject beat at c0 + %0d", now - item.c0));
            rejects++;
          end
        end else begin
          // notices leave in arrival order, some may be dropped
          while (notices.size() > 0 && notices[0] !== m_rej_tdata) begin
            if (notices[0][7:0] == SUR_RJ_ALARM)
              alarms_skipped++;
            void'(notices.pop_front());
            notices_skipped++;
          end
          if (notices.size() == 0)
            fail($sformatf("notice %h out of order or unknown", m_rej_tdata));
          else
            void'(notices.pop_front());
          if (m_rej_tdata[7:0] == SUR_RJ_ALARM && m_rej_tdata[15:8] != 8'h00) begin
            alarms_by_code[m_rej_tdata[15:8]]++;
            alarm_beats_out++;
          end
          notices_out++;
        end
      end
      if (vdt_ntc_drop)
        drop_pulses++;
      if (csr_ntc_valid)
        notices.push_back(csr_ntc_data);
      if (alarm_due)
        notices.push_back(alarm_due_beat);
      alarm_due = 1'b0;
      if (ready_watch && evt_init_done && !s_ord_tready) begin
        ready_drops++;
        if (!vdt_credit_ok)
          credit_drops++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n)
      time_ns <= 64'd1000;
    else
      time_ns <= time_ns + 64'd3;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic drain(string name);
    int unsigned start;
    start = now;
    while ((to_generate > 0 || stimulus.size() > 0 || s_ord_tvalid || egr_expected.size() > 0 ||
            rej_expected.size() > 0 || cancel_expected.size() > 0 || csr_ctl_req) && now < start + 500_000)
      @(posedge clk);
    repeat (40) @(posedge clk);
    if (egr_expected.size() > 0 || rej_expected.size() > 0 || count_expected.size() > 0 ||
        cancel_expected.size() > 0 || to_generate > 0 || stimulus.size() > 0)
      fail($sformatf("%s: %0d packets unsent, %0d egress and %0d reject beats missing, %0d orders owe gate cancels",
                     name, to_generate + stimulus.size(), egr_expected.size(), rej_expected.size(),
                     cancel_expected.size()));
    $display("%s: %0d verdicts (%0d accepted, %0d rejected), %0d marked, %0d gate cancels, %0d control operations, %0d starved, longest wait %0d, cycle %0d",
             name, accepts + rejects, accepts, rejects, marks, cancels_out, ctl_launched, ctl_starved,
             ctl_longest_wait, now);
  endtask

  task automatic quiet();
    gap_percent       = 0;
    bad_percent       = 0;
    truncated_percent = 0;
    egr_stall_percent = 0;
    rej_stall_percent = 0;
    stall_percent     = 0;
    ctl_percent       = 0;
    notice_percent    = 0;
    fail_percent      = 0;
    cancel_percent    = 0;
    cancel_slots      = 0;
    entries_only      = 0;
    strict            = 0;
    ready_watch       = 0;
    alarm_percent     = 0;
    dbe_percent       = 0;
  endtask

  int unsigned packets;

  initial begin
    if (!$value$plusargs("packets=%d", packets))
      packets = 20_000;
    // gate cancels in every phase but the one that watches ingress ready
    if (!$value$plusargs("cancel_mix=%d", cancel_mix))
      cancel_mix = 0;
    for (int session = 0; session < SUR_SESSIONS; session++)
      planned_seq[session] = 1;
    quiet();
    now            = 0;
    errors         = 0;
    to_generate    = 0;
    s_ord_tvalid   = 1'b0;
    s_ord_tdata    = '0;
    s_ord_tlast    = 1'b0;
    s_ord_tuser    = '0;
    s_evt_tvalid   = 1'b0;
    s_evt_tdata    = '0;
    s_evt_tlast    = 1'b0;
    s_evt_tuser    = '0;
    m_egr_tready   = 1'b1;
    m_rej_tready   = 1'b1;
    tbl_stall      = 1'b0;
    tbl_init_done  = 1'b0;
    csr_ctl_req    = 1'b0;
    csr_ctl_kind   = '0;
    csr_ctl_table  = '0;
    csr_ctl_write  = 1'b0;
    csr_ctl_addr   = '0;
    csr_ctl_data   = '0;
    csr_ntc_valid  = 1'b0;
    csr_ntc_data   = '0;
    events_on      = 0;
    event_percent  = 0;
    {map_fail_p10, ari_fail_p10, wot_fail_p10, exp_fail_p10} = '0;
    {map_reason_p10, ari_reason_p10, wot_reason_p10, exp_reason_p10} = '0;
    {wot_detail_p10, wot_used_p10, exp_dbe_p10, wsh_dbe_p10} = '0;
    {wsh_fail_p10, wsh_reason_p10, wsh_cancel_p10, thr_fail_p10, thr_reason_p10} = '0;
    wot_token_p11        = '0;
    wot_orig_token_p11   = '0;
    wsh_cancel_mask_p11  = '0;
    wsh_cancel_slots_p11 = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // a control request and packets wait for the init sweep
    ctl_percent = 1000;
    to_generate = 4;
    repeat (INIT_CYCLES) @(posedge clk);
    @(negedge clk);
    tbl_init_done = 1'b1;
    ctl_percent = 0;
    drain("init");

    // full rate with both outputs ready: every verdict at c0 + 24, ingress never stalls
    strict         = 1;
    ready_watch    = 1;
    fail_percent   = 30;
    bad_percent    = 5;
    cancel_percent = 3;
    cancel_slots   = 1;
    dbe_percent    = 10;
    to_generate    = packets / 4;
    drain("full rate");
    if (ready_drops != 0)
      fail($sformatf("ingress ready dropped in %0d cycles at full rate", ready_drops));
    ready_watch    = 0;
    cancel_percent = 0;
    cancel_slots   = 0;

    // gate cancels of lone orders: the first one on the port at c0 + 25, the rest right behind
    fail_percent   = 0;
    gap_percent    = 95;
    cancel_percent = 60;
    to_generate    = packets / 40;
    drain("lone gate cancels");
    if (cancels_first == 0)
      fail("no gate cancel left in the cycle after c24");

    // LOCATE and LONG_SALE against every other code in every pair of units,
    // with gate cancels offered whenever sur_wsh has a cancelling reason
    foreach (rank_moved[moved])
      for (int code = SUR_RSN_ECC; code <= SUR_RSN_LONG_SALE; code++)
        for (int first_unit = 0; first_unit < UNITS; first_unit++)
          for (int second_unit = 0; second_unit < UNITS; second_unit++)
            if (code != rank_moved[moved] && first_unit != second_unit)
              pairs.push_back('{first_unit, rank_moved[moved], second_unit, 8'(code),
                                second_unit == UNIT_WSH && code inside {SUR_RSN_WASH_CROSS, SUR_RSN_WASH_RETRY}});
    entries_only   = 1;
    fail_percent   = 0;
    bad_percent    = 0;
    gap_percent    = 10;
    cancel_percent = 0;
    // packets that ingress refuses take no pair, so the phase runs until every pair went out
    for (int round = 0; round < 32 && pairs.size() > 0; round++) begin
      to_generate = pairs.size();
      drain("rank pairs");
    end
    if (pairs.size() != 0)
      fail($sformatf("%0d reason pairs never launched", pairs.size()));
    $display("rank pairs: %0d orders", pairs_launched);
    entries_only   = 0;
    bad_percent    = 5;

    // back-to-back orders with cancels between verdicts that go first
    gap_percent    = 0;
    fail_percent   = 20;
    cancel_percent = 40;
    to_generate    = packets / 8;
    drain("gate cancels between verdicts");
    if (cancels_behind == 0)
      fail("no gate cancel waited behind verdicts");
    cancel_percent = 0;
    fail_percent   = 30;

    // one-beat packets in every cycle, with control operations that must still launch
    truncated_percent = 100;
    ctl_percent       = 20;
    to_generate       = packets / 2;
    drain("every slot an order");
    truncated_percent = 0;
    if (ctl_starved == 0)
      fail("no control operation had to starve");

    // control operations and notices between orders, still strict
    ctl_percent    = 30;
    notice_percent = 20;
    to_generate    = packets / 8;
    drain("control and notices");
    if (wash_reads == 0)
      fail("no WASH read was launched");

    // stalls on both outputs and at the tables
    strict            = 0;
    gap_percent       = 20;
    truncated_percent = 10;
    egr_stall_percent = 40;
    rej_stall_percent = 40;
    stall_percent     = 5;
    notice_percent    = 50;
    cancel_percent    = 20;
    to_generate       = packets / 4;
    drain("backpressure");
    cancel_percent    = 0;

    // Egress held for thousands of cycles while every order sends 16 gate cancels. The
    // credit must stop ingress before the cancel queue fills, and all leaves in order later.
    begin
      int unsigned held_launches;
      int unsigned held_cycles;
      gap_percent       = 0;
      truncated_percent = 0;
      rej_stall_percent = 0;
      stall_percent     = 0;
      notice_percent    = 0;
      fail_percent      = 0;
      entries_only      = 1;
      cancel_percent    = 100;
      cancel_slots      = SUR_WASH_SLOTS;
      egr_stall_percent = 100;
      to_generate       = 400;
      repeat (1000) @(posedge clk);
      held_launches = orders_launched;
      held_cycles   = 0;
      repeat (5000) begin
        @(posedge clk);
        if (!s_ord_tready)
          held_cycles++;
      end
      if (orders_launched != held_launches || held_cycles != 5000)
        fail($sformatf("ingress took %0d orders and was ready %0d cycles while egress was held",
                       orders_launched - held_launches, 5000 - held_cycles));
      if (cancel_expected.size() > 32 || cancel_expected.size() < 24)
        fail($sformatf("%0d orders owe gate cancels while egress is held", cancel_expected.size()));
      $display("egress held: %0d orders owe gate cancels, %0d packets waiting", cancel_expected.size(),
               to_generate + stimulus.size());
      @(negedge clk);
      egr_stall_percent = 0;
      drain("egress held");
      entries_only      = 0;
      cancel_percent    = 0;
      cancel_slots      = 0;
      fail_percent      = 30;
      bad_percent       = 5;
    end

    // one-beat packets in every cycle against stalled outputs, credit at its limit
    gap_percent       = 0;
    truncated_percent = 100;
    egr_stall_percent = 70;
    rej_stall_percent = 70;
    stall_percent     = 0;
    notice_percent    = 0;
    to_generate       = packets / 4;
    drain("credit limit");
    truncated_percent = 10;
    gap_percent       = 20;

    // events with the port forced open, at and above the backlog watermark
    egr_stall_percent = 0;
    rej_stall_percent = 0;
    truncated_percent = 0;
    gap_percent       = 0;
    stall_percent     = 3;
    ctl_percent       = 50;
    event_percent     = 70;
    alarm_percent     = 30;
    dbe_percent       = 10;
    @(negedge clk);
    s_evt_tvalid = 1'b0;
    force u_evt.s_evt_tready = u_evt.init_done && !u_evt.queue_full;
    events_on   = 1;
    to_generate = packets / 4;
    drain("events");
    event_percent = 30;
    to_generate   = packets / 4;
    drain("events below the watermark");

    // Events in the free cycles between back-to-back orders, both outputs ready: every
    // verdict at c0 + 24, ingress never stalls, and gate cancels keep their timing.
    event_percent = 0;
    stall_percent = 0;
    ctl_percent   = 0;
    while (events_expected.size() > 0 || csr_ctl_req)
      @(posedge clk);
    // a table stall drawn in the last cycle still holds ingress for one more
    repeat (4) @(posedge clk);
    @(negedge clk);
    strict         = 1;
    ready_watch    = 1;
    ready_drops    = 0;
    cancel_percent = 3;
    cancel_slots   = 1;
    alarm_percent  = 50;
    event_percent  = 35;
    to_generate    = packets / 4;
    full_rate_events = events_launched;
    drain("events at full rate");
    full_rate_events = events_launched - full_rate_events;
    $display("events at full rate: %0d launches", full_rate_events);
    if (full_rate_events < packets / 8)
      fail($sformatf("only %0d events launched between the orders at full rate", full_rate_events));
    if (ready_drops != 0)
      fail($sformatf("ingress ready dropped in %0d cycles with events at full rate, %0d of them for credit",
                     ready_drops, credit_drops));
    strict         = 0;
    ready_watch    = 0;
    cancel_percent = 0;
    cancel_slots   = 0;

    // every event raises an alarm while the reject stream is held, so alarms drop
    rej_stall_percent = 97;
    alarm_percent     = 100;
    notice_percent    = 100;
    event_percent     = 60;
    to_generate       = packets / 16;
    drain("alarm storm");
    rej_stall_percent = 0;
    notice_percent    = 0;
    alarm_percent     = 30;
    event_percent = 0;
    while (events_expected.size() > 0)
      @(posedge clk);
    @(negedge clk);
    events_on = 0;
    s_evt_tvalid = 1'b0;
    release u_evt.s_evt_tready;
    $display("events: %0d beats, %0d launches, backlog peak %0d, %0d shared slots", event_beats_in,
             events_launched, backlog_peak, shared_slots);
    if (backlog_peak < SUR_EVT_MARK)
      fail("the event backlog never reached its watermark");
    if (shared_slots == 0)
      fail("no side-channel operation shared a slot with an event");
    stall_percent = 5;

    // a long reject stall with a notice storm, so notices drop
    egr_stall_percent = 0;
    rej_stall_percent = 97;
    notice_percent    = 400;
    to_generate       = packets / 8;
    drain("notice storm");
    notice_percent    = 0;
    rej_stall_percent = 0;
    repeat (200) @(posedge clk);

    $display("notices %0d out, %0d lost, %0d drop pulses", notices_out, notices_skipped + notices.size(),
             drop_pulses);
    if (notices_skipped + notices.size() != drop_pulses)
      fail($sformatf("%0d notices lost, %0d drop pulses", notices_skipped + notices.size(), drop_pulses));
    if (drop_pulses == 0)
      fail("no notice was dropped in the storm");
    $display("alarms: %0d beats out, %0d dropped, %0d ECC_DOUBLE outcomes, %0d events applied", alarm_beats_out,
             alarms_skipped, ecc_outcomes, events_applied);
    for (int code = SUR_RSN_EV_GARBAGE; code <= SUR_RSN_EV_OVERFILL; code++)
      if (alarms_by_code[code] == 0)
        fail($sformatf("no alarm beat with code %h", code));
    if (alarms_by_code[SUR_RSN_ECC_DOUBLE] != 0)
      fail("an event sent an ECC_DOUBLE beat of its own");
    if (ecc_outcomes == 0)
      fail("no event met a double-bit error");
    if (alarms_skipped == 0)
      fail("no alarm was dropped at a full notice queue");
    $display("gate cancels of short sales: %0d", short_cancels);
    if (short_cancels == 0)
      fail("no gate cancel of a short sale");
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
