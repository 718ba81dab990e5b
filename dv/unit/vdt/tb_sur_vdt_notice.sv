// Notice queue of sur_vdt: beats of one cycle, order on the reject stream, drops at full
module tb_sur_vdt_notice;

`include "sur_defs.vh"

  localparam int CYCLES = 40_000;
  localparam int CYCLE_LIMIT = 200_000;

  // a garbage event at P0 raises its alarm at the intake this many cycles later
  localparam int ALARM_DELAY = SUR_P_COMMIT;

  // while the reject stream is held, the output register and the head register
  // of the notice queue keep two beats outside the queue
  localparam int OUTSIDE = 2;

  logic                              clk;
  logic                              rst_n;
  logic                              op_valid_p0;
  logic [SUR_OP_W-1:0]               op_kind_p0;
  logic [SUR_REASON_W-1:0]           op_reason_p0;
  logic [SUR_SESSION_W-1:0]          op_session_p0;
  logic [SUR_DESC_KEEP_W-1:0]        op_desc_p0;
  logic [SUR_STAMP_W-1:0]            op_stamp_p0;
  logic                              csr_ntc_valid;
  logic [127:0]                      csr_ntc_data;
  logic                              vdt_commit_p11;
  logic                              vdt_mark_p11;
  logic [SUR_REASON_W-1:0]           vdt_reason_p11;
  logic                              vdt_credit_ok;
  logic                              vdt_count_valid;
  logic [SUR_REASON_W-1:0]           vdt_count_reason;
  logic                              vdt_ntc_drop;
  logic                              vdt_alarm_valid;
  logic [SUR_REASON_W-1:0]           vdt_alarm_code;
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

  sur_vdt dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .op_valid_p0         (op_valid_p0),
    .op_kind_p0          (op_kind_p0),
    .op_reason_p0        (op_reason_p0),
    .op_session_p0       (op_session_p0),
    .op_desc_p0          (op_desc_p0),
    .op_stamp_p0         (op_stamp_p0),
    .ing_valid_c2        (1'b0),
    .ing_busy            (1'b0),
    .map_fail_p10        (1'b0),
    .map_reason_p10      (SUR_RSN_NONE),
    .ari_fail_p10        (1'b0),
    .ari_reason_p10      (SUR_RSN_NONE),
    .wot_fail_p10        (1'b0),
    .wot_reason_p10      (SUR_RSN_NONE),
    .wot_detail_p10      (32'd0),
    .wot_used_p10        (1'b0),
    .exp_fail_p10        (1'b0),
    .exp_reason_p10      (SUR_RSN_NONE),
    .exp_dbe_p10         (1'b0),
    .wsh_fail_p10        (1'b0),
    .wsh_reason_p10      (SUR_RSN_NONE),
    .wsh_dbe_p10         (1'b0),
    .wsh_cancel_p10      (1'b0),
    .thr_fail_p10        (1'b0),
    .thr_reason_p10      (SUR_RSN_NONE),
    .wot_token_p11       ('0),
    .wot_orig_token_p11  ('0),
    .wsh_cancel_mask_p11 ('0),
    .wsh_cancel_slots_p11('0),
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

  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20)
      $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Plan: what reaches the intake in each cycle, and the orders launched
  // ---------------------------------------------------------------------------

  // cycle counts rising edges after reset, and a beat planned for cycle k is
  // sampled at the k-th edge
  int unsigned cycle;

  bit           notice_at[CYCLE_LIMIT];
  bit           alarm_at[CYCLE_LIMIT];
  bit           order_at[CYCLE_LIMIT];
  logic [127:0] notice_beat[CYCLE_LIMIT];
  logic [127:0] alarm_beat[CYCLE_LIMIT];

  // event fields of a garbage event launched for an alarm
  logic [31:0]  alarm_token[CYCLE_LIMIT];
  logic [7:0]   alarm_type[CYCLE_LIMIT];
  logic [7:0]   alarm_session[CYCLE_LIMIT];
  logic [31:0]  alarm_stamp[CYCLE_LIMIT];

  int unsigned  notices_made;

  function automatic void plan_notice(int unsigned at);
    notice_at[at]   = 1'b1;
    notice_beat[at] = {32'(notices_made), 32'hc0de_0000 | 32'(at), 8'h00, 32'($urandom), 8'h00, 8'h30,
                       SUR_RJ_NOTICE};
    notices_made++;
  endfunction

  // the beat an event alarm carries, from the beat table of the interface
  function automatic void plan_alarm(int unsigned at);
    logic [127:0] beat;
    alarm_at[at]      = 1'b1;
    alarm_token[at]   = $urandom;
    alarm_type[at]    = 8'($urandom);
    alarm_session[at] = 8'($urandom);
    alarm_stamp[at]   = $urandom;
    beat = '0;
    beat[SUR_R_KIND +: 8]     = SUR_RJ_ALARM;
    beat[SUR_R_REASON +: 8]   = SUR_RSN_EV_GARBAGE;
    beat[SUR_R_SESSION +: 8]  = alarm_session[at];
    beat[SUR_R_MSG +: 8]      = alarm_type[at];
    beat[SUR_R_STAMP +: 32]   = alarm_stamp[at];
    beat[SUR_R_TOKEN +: 32]   = alarm_token[at];
    beat[SUR_R_DETAIL +: 32]  = 32'd0;
    alarm_beat[at] = beat;
  endfunction

  // Drive P0 and the notice port for the coming edge, which is cycle by then.
  logic [SUR_STAMP_W-1:0] order_stamp;

  always @(negedge clk) begin
    op_valid_p0   <= 1'b0;
    op_kind_p0    <= SUR_OP_NONE;
    op_reason_p0  <= SUR_RSN_NONE;
    op_session_p0 <= '0;
    op_desc_p0    <= '0;
    op_stamp_p0   <= '0;
    csr_ntc_valid <= 1'b0;
    csr_ntc_data  <= '0;
    if (rst_n && cycle < CYCLE_LIMIT) begin
      if (cycle + ALARM_DELAY < CYCLE_LIMIT && alarm_at[cycle + ALARM_DELAY]) begin
        op_valid_p0 <= 1'b1;
        op_kind_p0  <= SUR_OP_EV_BAD;
        op_desc_p0[SUR_E_TYPE +: 8]     <= alarm_type[cycle + ALARM_DELAY];
        op_desc_p0[SUR_E_SESSION +: 8]  <= alarm_session[cycle + ALARM_DELAY];
        op_desc_p0[SUR_E_TOKEN +: 32]   <= alarm_token[cycle + ALARM_DELAY];
        op_stamp_p0                     <= alarm_stamp[cycle + ALARM_DELAY];
      end else if (order_at[cycle]) begin
        // a packet the sanitizer already refused, so its verdict is a reject
        op_valid_p0   <= 1'b1;
        op_kind_p0    <= SUR_OP_BAD;
        op_reason_p0  <= SUR_RSN_TRUNCATED;
        op_session_p0 <= 4'($urandom);
        op_desc_p0[SUR_D_CLORDID +: 64] <= {32'($urandom), 32'(cycle)};
        op_stamp_p0   <= order_stamp;
        order_stamp   <= order_stamp + 1;
      end
      if (notice_at[cycle]) begin
        csr_ntc_valid <= 1'b1;
        csr_ntc_data  <= notice_beat[cycle];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------

  // beats that leave the queue, in the order they reach the intake: in a cycle
  // with both, the notice of sur_csr goes ahead of the alarm
  logic [127:0] expected[$];
  int unsigned  in_queue;
  int unsigned  dropped;
  int unsigned  drop_pulses;
  int unsigned  first_pulse;
  int unsigned  first_drop;
  int unsigned  beats_out;
  int unsigned  rejects_out;
  int unsigned  rejects_due[$];
  int unsigned  both_runs;
  int unsigned  run;
  bit           rej_hold;

  // Only a fill counts the queue. It starts with the stream held and the output
  // side full, so no beat leaves the queue until its drain.
  int unsigned  count_from;

  function automatic void offer(logic [127:0] beat);
    if (cycle < count_from) begin
      expected.push_back(beat);
    end else if (in_queue < SUR_NOTICE_QUEUE) begin
      expected.push_back(beat);
      in_queue++;
    end else begin
      if (dropped == 0)
        first_drop = cycle;
      dropped++;
    end
  endfunction

  assign m_egr_tready = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // the plan is aligned with the design: the alarm is at the intake when planned
      if (vdt_alarm_valid !== alarm_at[cycle] ||
          (alarm_at[cycle] && vdt_alarm_code !== SUR_RSN_EV_GARBAGE))
        fail($sformatf("cycle %0d: alarm pulse %b code %h, planned %b", cycle, vdt_alarm_valid,
                       vdt_alarm_code, alarm_at[cycle]));
      if (vdt_alarm_valid && csr_ntc_valid)
        run++;
      else
        run = 0;
      if (run == 2)
        both_runs++;

      // the beats of this cycle join the model, notice first
      if (notice_at[cycle])
        offer(notice_beat[cycle]);
      if (alarm_at[cycle])
        offer(alarm_beat[cycle]);

      if (vdt_ntc_drop) begin
        if (drop_pulses == 0)
          first_pulse = cycle;
        drop_pulses++;
      end

      if (order_at[cycle])
        rejects_due.push_back(cycle + SUR_P_VERDICT);

      if (m_rej_tvalid && m_rej_tready) begin
        if (m_rej_tdata[SUR_R_KIND +: 8] == SUR_RJ_REJECT) begin
          if (rejects_due.size() == 0)
            fail($sformatf("cycle %0d: reject beat without an order", cycle));
          else if (rejects_due.pop_front() != cycle)
            fail($sformatf("cycle %0d: reject beat late, a notice took its cycle", cycle));
          rejects_out++;
        end else begin
          if (expected.size() == 0)
            fail($sformatf("cycle %0d: beat %h not expected", cycle, m_rej_tdata));
          else if (expected[0] !== m_rej_tdata)
            fail($sformatf("cycle %0d: beat %h, expected %h", cycle, m_rej_tdata, expected[0]));
          if (expected.size() != 0)
            void'(expected.pop_front());
          beats_out++;
        end
      end
    end
  end

  // m_rej_tready is held low while rej_hold is set, and random otherwise
  int unsigned ready_percent;

  always @(negedge clk)
    m_rej_tready <= !rej_hold && ($urandom_range(0, 99) < ready_percent);

  task automatic wait_until(int unsigned at);
    while (cycle < at)
      @(posedge clk);
  endtask

  task automatic drain();
    rej_hold = 0;
    ready_percent = 100;
    repeat (4 * SUR_NOTICE_QUEUE + 64)
      @(posedge clk);
    if (expected.size() != 0)
      fail($sformatf("%0d beats never left", expected.size()));
    if (rejects_due.size() != 0)
      fail($sformatf("%0d rejects never left", rejects_due.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Beats meet in runs of two to five cycles, each with a notice and an alarm,
  // often right after a cycle with one of them, and rejected orders take the
  // stream around them. Arrivals stay below what the stream drains.
  task automatic meet();
    int unsigned at;
    int unsigned length;
    int unsigned launch;
    at = 100;
    ready_percent = 100;
    while (at + 64 < CYCLES) begin
      case ($urandom_range(0, 2))
        0: plan_notice(at);
        1: plan_alarm(at);
        default: ;
      endcase
      at++;
      length = $urandom_range(2, 5);
      repeat (length) begin
        plan_notice(at);
        plan_alarm(at);
        at++;
      end
      if ($urandom_range(0, 1) == 0)
        plan_notice(at);
      at++;
      repeat (4) begin
        launch = at - ALARM_DELAY + $urandom_range(0, 8);
        if ($urandom_range(0, 3) == 0 && !alarm_at[launch + ALARM_DELAY])
          order_at[launch] = 1'b1;
      end
      at += $urandom_range(20, 40);
    end
    wait_until(CYCLES);
    drain();
    if (drop_pulses != 0 || dropped != 0)
      fail($sformatf("%0d drop pulses and %0d model drops with the queue far from full", drop_pulses, dropped));
    if (both_runs < 100)
      fail($sformatf("only %0d runs of two cycles with a notice and an alarm", both_runs));
    if (rejects_out == 0)
      fail("no reject beat shared the stream");
    $display("meet: %0d beats out, %0d rejects, %0d runs", beats_out, rejects_out, both_runs);
  endtask

  // Hold the stream, put two beats on the output side, then fill the queue. With
  // an offset of one beat the beat that fills it is the first of a cycle and the
  // second of that cycle is lost. Without, whole cycles fill it and both beats of
  // the next cycle are lost. A lone alarm at the end is lost while its pulse
  // still comes.
  localparam int FILL_PAIRS = (SUR_NOTICE_QUEUE + 8) / 2;

  task automatic fill(int unsigned offset);
    int unsigned at;
    int unsigned lost;
    rej_hold    = 1;
    first_drop  = 0;
    first_pulse = 0;
    dropped     = 0;
    drop_pulses = 0;
    at = cycle + 40;
    plan_notice(at);
    plan_alarm(at + 3);

    at += 30;
    count_from = at;
    if (offset != 0) begin
      plan_alarm(at);
      at++;
    end
    repeat (FILL_PAIRS) begin
      plan_notice(at);
      plan_alarm(at);
      at++;
    end
    at += 3;
    plan_alarm(at);
    at += 20;
    wait_until(at);

    lost = 2 * FILL_PAIRS + offset + 1 - SUR_NOTICE_QUEUE;
    if (dropped != lost)
      fail($sformatf("fill %0d: model lost %0d, planned %0d", offset, dropped, lost));
    if (drop_pulses != lost)
      fail($sformatf("fill %0d: %0d drop pulses, %0d beats lost", offset, drop_pulses, lost));
    if (first_pulse != first_drop + 1)
      fail($sformatf("fill %0d: first drop pulse in cycle %0d, first beat lost in cycle %0d", offset, first_pulse,
                     first_drop));
    count_from = CYCLE_LIMIT;
    in_queue   = 0;
    drain();
    $display("fill %0d: %0d lost, the first in cycle %0d", offset, dropped, first_drop);
  endtask

  initial begin
    string which;
    if (!$value$plusargs("case=%s", which))
      which = "meet";
    rst_n         = 1'b0;
    rej_hold      = 0;
    ready_percent = 100;
    order_stamp   = 32'h1000;
    cycle         = 0;
    count_from    = CYCLE_LIMIT;
    in_queue      = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (which == "meet") begin
      meet();
    end else if (which == "fill") begin
      fill(1);
      fill(0);
      fill(1);
    end else begin
      fail($sformatf("unknown case %s", which));
    end

    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
