// Verdict merge, c24 alignment, egress and reject formatting
//
// We take the unit results at P10, register the commit and the final reason
// for P11 and keep the order's own fields in a context queue from P0. At P21
// the beat is formatted and loaded into the output register of its stream, or
// queued behind earlier beats when the stream is stalled, so it is on the port
// in exactly c24 while both outputs are ready. Gate cancels take the egress
// register only in cycles that no verdict claims. Ingress credit is granted
// only while each queue has room for every order in flight, so no verdict and
// no gate cancel ever finds its queue full.
module sur_vdt (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_reason_p0,
  op_session_p0,
  op_desc_p0,
  op_stamp_p0,
  ing_valid_c2,
  ing_busy,
  map_fail_p10,
  map_reason_p10,
  ari_fail_p10,
  ari_reason_p10,
  wot_fail_p10,
  wot_reason_p10,
  wot_detail_p10,
  wot_used_p10,
  exp_fail_p10,
  exp_reason_p10,
  exp_dbe_p10,
  wsh_fail_p10,
  wsh_reason_p10,
  wsh_dbe_p10,
  wsh_cancel_p10,
  thr_fail_p10,
  thr_reason_p10,
  wot_token_p11,
  wot_orig_token_p11,
  wsh_cancel_mask_p11,
  wsh_cancel_slots_p11,
  csr_ntc_valid,
  csr_ntc_data,
  vdt_commit_p11,
  vdt_mark_p11,
  vdt_reason_p11,
  vdt_credit_ok,
  vdt_count_valid,
  vdt_count_reason,
  vdt_ntc_drop,
  vdt_alarm_valid,
  vdt_alarm_code,
  m_egr_tvalid,
  m_egr_tready,
  m_egr_tdata,
  m_egr_tlast,
  m_egr_tdest,
  m_egr_tuser,
  m_rej_tvalid,
  m_rej_tready,
  m_rej_tdata,
  m_rej_tlast
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_REASON_W-1:0] op_reason_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the fields that go into a beat are kept
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SUR_STAMP_W-1:0] op_stamp_p0;
  input ing_valid_c2;
  input ing_busy;
  input map_fail_p10;
  input [SUR_REASON_W-1:0] map_reason_p10;
  input ari_fail_p10;
  input [SUR_REASON_W-1:0] ari_reason_p10;
  input wot_fail_p10;
  input [SUR_REASON_W-1:0] wot_reason_p10;
  input [31:0] wot_detail_p10;
  input wot_used_p10;
  input exp_fail_p10;
  input [SUR_REASON_W-1:0] exp_reason_p10;
  input exp_dbe_p10;
  input wsh_fail_p10;
  input [SUR_REASON_W-1:0] wsh_reason_p10;
  input wsh_dbe_p10;
  input wsh_cancel_p10;
  input thr_fail_p10;
  input [SUR_REASON_W-1:0] thr_reason_p10;
  input [SUR_TOKEN_W-1:0] wot_token_p11;
  input [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  input [SUR_WASH_SLOTS-1:0] wsh_cancel_mask_p11;
  input [SUR_WASH_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  input csr_ntc_valid;
  input [127:0] csr_ntc_data;
  output vdt_commit_p11;
  output vdt_mark_p11;
  output [SUR_REASON_W-1:0] vdt_reason_p11;
  output vdt_credit_ok;
  output vdt_count_valid;
  output [SUR_REASON_W-1:0] vdt_count_reason;
  output vdt_ntc_drop;
  output vdt_alarm_valid;
  output [SUR_REASON_W-1:0] vdt_alarm_code;
  output m_egr_tvalid;
  input m_egr_tready;
  output [255:0] m_egr_tdata;
  output m_egr_tlast;
  output [3:0] m_egr_tdest;
  output [31:0] m_egr_tuser;
  output m_rej_tvalid;
  input m_rej_tready;
  output [127:0] m_rej_tdata;
  output m_rej_tlast;

  // queue depths, each above the most orders that can be in flight from c0 to P21
  localparam EGR_QUEUE = 32;
  localparam REJ_QUEUE = 32;
  localparam CANCEL_QUEUE = 32;
  localparam CONTEXT_QUEUE = 32;

  // Credit is registered, so it keeps room for a packet that completes in the
  // cycle after the decision. One more is kept because ing_busy stands for a
  // single packet while one-beat packets can be at c0 and c1 in the same cycle.
  localparam CREDIT_MARGIN = 2;

  localparam EGR_BEAT_W = 256;
  localparam REJ_BEAT_W = 128;
  localparam EGR_W = EGR_BEAT_W + SUR_SESSION_W + SUR_STAMP_W;
  localparam EGR_CW = $clog2(EGR_QUEUE + 1);
  localparam REJ_CW = $clog2(REJ_QUEUE + 1);
  localparam CANCEL_CW = $clog2(CANCEL_QUEUE + 1);
  localparam NTC_CW = $clog2(SUR_NOTICE_QUEUE + 1);
  localparam FLIGHT_W = 6;
  localparam SUM_W = FLIGHT_W + 2;
  localparam DROP_W = 4;

  localparam P_RESULT = SUR_P_COMMIT + 1;
  localparam P_OUTPUT = SUR_P_VERDICT - 1;

  localparam [SUM_W-1:0] EGR_LIMIT = EGR_QUEUE - CREDIT_MARGIN;
  localparam [SUM_W-1:0] REJ_LIMIT = REJ_QUEUE - CREDIT_MARGIN;
  localparam [SUM_W-1:0] CANCEL_LIMIT = CANCEL_QUEUE - CREDIT_MARGIN;

  // context fields
  localparam C_KIND = 0;
  localparam C_SESSION = C_KIND + SUR_OP_W;
  localparam C_STAMP = C_SESSION + SUR_SESSION_W;
  localparam C_MSG = C_STAMP + SUR_STAMP_W;
  localparam C_SIDE = C_MSG + 8;
  localparam C_TYPE = C_SIDE + 8;
  localparam C_ACCOUNT = C_TYPE + 8;
  localparam C_SYMBOL = C_ACCOUNT + SUR_ACCT_FIELD_W;
  localparam C_PRICE = C_SYMBOL + SUR_SYM_FIELD_W;
  localparam C_QTY = C_PRICE + SUR_PRICE_W;
  localparam C_CLORDID = C_QTY + SUR_QTY_W;
  localparam CONTEXT_W = C_CLORDID + SUR_CLORDID_W;

  // result fields, from P11 to the output
  localparam R_ACCEPT = 0;
  localparam R_REASON = 1;
  localparam R_TOKEN = R_REASON + SUR_REASON_W;
  localparam R_ORIG = R_TOKEN + SUR_TOKEN_W;
  localparam R_CANCEL = R_ORIG + SUR_TOKEN_W;
  localparam RESULT_W = R_CANCEL + 1;

  // ---------------------------------------------------------------------------
  // P0: operation class and order context
  // ---------------------------------------------------------------------------

  wire is_order;
  wire is_clean;
  wire is_entry;
  wire is_ctl;
  wire is_event;
  wire is_garbage;

  assign is_order = op_valid_p0 && (op_kind_p0 == SUR_OP_NEW || op_kind_p0 == SUR_OP_CANCEL ||
                                    op_kind_p0 == SUR_OP_REPLACE || op_kind_p0 == SUR_OP_BAD);
  assign is_clean = is_order && (op_kind_p0 != SUR_OP_BAD) && (op_reason_p0 == SUR_RSN_NONE);
  assign is_entry = is_clean && (op_kind_p0 == SUR_OP_NEW || op_kind_p0 == SUR_OP_REPLACE);
  assign is_ctl = op_valid_p0 && (op_kind_p0 >= SUR_OP_CTL_FIRST) && (op_kind_p0 <= SUR_OP_CTL_LAST);
  assign is_event = op_valid_p0 && (op_kind_p0 >= SUR_OP_EV_ACK) && (op_kind_p0 <= SUR_OP_EV_REPL_RESTORE);
  assign is_garbage = op_valid_p0 && (op_kind_p0 == SUR_OP_EV_BAD);

  wire [              CONTEXT_W-1:0] context_in;
  wire [              CONTEXT_W-1:0] order_info;
  wire                               context_pop;

  // queue status that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               context_empty;
  wire                               context_full;
  wire [$clog2(CONTEXT_QUEUE+1)-1:0] context_count;
  wire                               egr_full;
  wire                               rej_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign context_in = {
    op_desc_p0[SUR_D_CLORDID+:SUR_CLORDID_W],
    op_desc_p0[SUR_D_QTY+:SUR_QTY_W],
    op_desc_p0[SUR_D_PRICE+:SUR_PRICE_W],
    op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W],
    op_desc_p0[SUR_D_ACCOUNT+:SUR_ACCT_FIELD_W],
    op_desc_p0[SUR_D_ORD_TYPE+:8],
    op_desc_p0[SUR_D_SIDE+:8],
    op_desc_p0[SUR_D_MSG+:8],
    op_stamp_p0,
    op_session_p0,
    op_kind_p0
  };

  sur_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(CONTEXT_QUEUE)
  ) u_context (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (is_order),
      .push_data(context_in),
      .pop      (context_pop),
      .pop_data (order_info),
      .empty    (context_empty),
      .full     (context_full),
      .count    (context_count)
  );

  // ---------------------------------------------------------------------------
  // Stage markers, P1 to the output stage
  // ---------------------------------------------------------------------------

  reg [    P_OUTPUT:1] verdict_at;
  reg [SUR_P_DECIDE:1] clean_at;
  reg [SUR_P_DECIDE:1] entry_at;
  reg [SUR_P_DECIDE:1] ctl_at;
  reg [SUR_P_DECIDE:1] event_at;
  reg [SUR_P_DECIDE:1] garbage_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_at <= {P_OUTPUT{1'b0}};
      clean_at   <= {SUR_P_DECIDE{1'b0}};
      entry_at   <= {SUR_P_DECIDE{1'b0}};
      ctl_at     <= {SUR_P_DECIDE{1'b0}};
      event_at   <= {SUR_P_DECIDE{1'b0}};
      garbage_at <= {SUR_P_DECIDE{1'b0}};
    end else begin
      verdict_at <= {verdict_at[P_OUTPUT-1:1], is_order};
      clean_at   <= {clean_at[SUR_P_DECIDE-1:1], is_clean};
      entry_at   <= {entry_at[SUR_P_DECIDE-1:1], is_entry};
      ctl_at     <= {ctl_at[SUR_P_DECIDE-1:1], is_ctl};
      event_at   <= {event_at[SUR_P_DECIDE-1:1], is_event};
      garbage_at <= {garbage_at[SUR_P_DECIDE-1:1], is_garbage};
    end
  end

  // sanitizer reason of each stage, the one at P10 on top
  localparam SANITIZER_W = SUR_P_DECIDE * SUR_REASON_W;

  reg [SANITIZER_W-1:0] sanitizer_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sanitizer_line <= {SANITIZER_W{1'b0}};
    else sanitizer_line <= {sanitizer_line[SANITIZER_W-SUR_REASON_W-1:0], op_reason_p0};
  end

  // Alarm fields of each event stage, the one at P10 on top. We shift them
  // rather than queue them, so they cannot lose step with the stage markers.
  localparam A_SESSION = 0;
  localparam A_MSG = A_SESSION + 8;
  localparam A_STAMP = A_MSG + 8;
  localparam A_TOKEN = A_STAMP + SUR_STAMP_W;
  localparam ALARM_FIELDS_W = A_TOKEN + SUR_TOKEN_W;
  localparam ALARM_LINE_W = SUR_P_DECIDE * ALARM_FIELDS_W;

  reg  [  ALARM_LINE_W-1:0] alarm_line;
  wire [ALARM_FIELDS_W-1:0] alarm_fields_p0;
  wire [ALARM_FIELDS_W-1:0] alarm_fields_p10;

  assign alarm_fields_p0 = {
    op_desc_p0[SUR_E_TOKEN+:SUR_TOKEN_W], op_stamp_p0, op_desc_p0[SUR_E_TYPE+:8], op_desc_p0[SUR_E_SESSION+:8]
  };
  assign alarm_fields_p10 = alarm_line[ALARM_LINE_W-1-:ALARM_FIELDS_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alarm_line <= {ALARM_LINE_W{1'b0}};
    else
      alarm_line <= {alarm_line[ALARM_LINE_W-ALARM_FIELDS_W-1:0], is_event ? alarm_fields_p0 : {ALARM_FIELDS_W{1'b0}}};
  end

  // ---------------------------------------------------------------------------
  // P10: decision, P11: commit and reason
  // ---------------------------------------------------------------------------

  // A reason code with its rank above it. LOCATE and LONG_SALE were appended
  // as 0x33 and 0x34 but rank directly after POSITION, so they move down to
  // 0x2B and 0x2C and the codes from 0x2B to 0x32 move up by two. NONE ranks
  // last. Each unit's code is ranked once, and the merge compares ranks only.
  localparam RANKED_W = 2 * SUR_REASON_W;
  localparam [SUR_REASON_W-1:0] RANK_NONE = {SUR_REASON_W{1'b1}};

  function [RANKED_W-1:0] ranked;
    input [SUR_REASON_W-1:0] code;
    begin
      if (code == SUR_RSN_NONE) ranked = {RANK_NONE, code};
      else if (code == SUR_RSN_LOCATE || code == SUR_RSN_LONG_SALE) ranked = {code - 8'h08, code};
      else if (code > SUR_RSN_POSITION && code < SUR_RSN_LOCATE) ranked = {code + 8'h02, code};
      else ranked = {code, code};
    end
  endfunction

  function [RANKED_W-1:0] first;
    input [RANKED_W-1:0] one;
    input [RANKED_W-1:0] other;
    first = (other[RANKED_W-1:SUR_REASON_W] < one[RANKED_W-1:SUR_REASON_W]) ? other : one;
  endfunction

  function [SUR_REASON_W-1:0] first_code;
    input [RANKED_W-1:0] one;
    input [RANKED_W-1:0] other;
    first_code = (other[RANKED_W-1:SUR_REASON_W] < one[RANKED_W-1:SUR_REASON_W]) ?
                 other[SUR_REASON_W-1:0] : one[SUR_REASON_W-1:0];
  endfunction

  wire                    event_commit;
  wire                    other_fail;
  wire                    unit_fail;
  wire                    commit;
  wire                    accept;
  wire                    mark;
  wire [    RANKED_W-1:0] front_reason;
  wire [    RANKED_W-1:0] table_reason;
  wire [    RANKED_W-1:0] gate_reason;
  wire [    RANKED_W-1:0] early_reason;
  wire [    RANKED_W-1:0] other_reason;
  wire [SUR_REASON_W-1:0] merged_reason;
  wire [SUR_REASON_W-1:0] final_reason;

  // exp_fail_p10 arrives late in the cycle, so it only meets the last gate
  assign other_fail    = map_fail_p10 || ari_fail_p10 || wot_fail_p10 || thr_fail_p10;
  assign unit_fail     = other_fail || wsh_fail_p10 || exp_fail_p10;
  assign commit        = ctl_at[SUR_P_DECIDE] || (clean_at[SUR_P_DECIDE] && !unit_fail) || event_commit;
  assign accept        = clean_at[SUR_P_DECIDE] && !unit_fail;

  // Every reason of the other units ranks ahead of the wash reasons, LOCATE
  // and LONG_SALE included. An order that no other unit failed therefore ends
  // with the reason of sur_wsh, and only then do its gate cancels go out.
  assign mark          = entry_at[SUR_P_DECIDE] && wsh_cancel_p10 && !other_fail && !exp_fail_p10;

  // first of seven reasons, the late one of sur_exp at the last compare
  assign front_reason  = first(ranked(sanitizer_line[SANITIZER_W-1-:SUR_REASON_W]), ranked(map_reason_p10));
  assign table_reason  = first(ranked(ari_reason_p10), ranked(wot_reason_p10));
  assign gate_reason   = first(ranked(wsh_reason_p10), ranked(thr_reason_p10));
  assign early_reason  = first(front_reason, table_reason);
  assign other_reason  = first(early_reason, gate_reason);
  assign merged_reason = first_code(other_reason, ranked(exp_reason_p10));
  assign final_reason  = (verdict_at[SUR_P_DECIDE] && !accept) ? merged_reason : SUR_RSN_NONE;

  // Events: only sur_wot can refuse one, and a double-bit error elsewhere
  // counts once the record was found live. Other unit results are ignored.
  wire                    event_used_dbe;
  wire                    event_early_alarm;
  wire [SUR_REASON_W-1:0] event_code;
  wire                    event_beat;
  wire [           127:0] alarm_beat;

  assign event_used_dbe = wot_used_p10 && (exp_dbe_p10 || wsh_dbe_p10);
  assign event_commit = event_at[SUR_P_DECIDE] && !garbage_at[SUR_P_DECIDE] && !wot_fail_p10 && !event_used_dbe;
  assign event_early_alarm = (wot_reason_p10 == SUR_RSN_ECC_DOUBLE) || (wot_reason_p10 == SUR_RSN_EV_UNKNOWN) ||
                             (wot_reason_p10 == SUR_RSN_EV_STALE);

  assign event_code = garbage_at[SUR_P_DECIDE] ? SUR_RSN_EV_GARBAGE :
                      event_early_alarm ? wot_reason_p10 :
                      event_used_dbe ? SUR_RSN_ECC_DOUBLE : wot_reason_p10;

  // the error report of a double-bit error already sends its alarm
  assign event_beat = event_at[SUR_P_DECIDE] && (event_code != SUR_RSN_NONE) && (event_code != SUR_RSN_ECC_DOUBLE);

  assign alarm_beat = {
    garbage_at[SUR_P_DECIDE] ? 32'd0 : wot_detail_p10,
    alarm_fields_p10[A_TOKEN+:SUR_TOKEN_W],
    alarm_fields_p10[A_STAMP+:SUR_STAMP_W],
    alarm_fields_p10[A_MSG+:8],
    alarm_fields_p10[A_SESSION+:8],
    event_code,
    SUR_RJ_ALARM
  };

  reg                    alarm_p11;
  reg [SUR_REASON_W-1:0] alarm_code_p11;
  reg [           127:0] alarm_beat_p11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alarm_p11      <= 1'b0;
      alarm_code_p11 <= SUR_RSN_NONE;
    end else begin
      alarm_p11      <= event_beat;
      alarm_code_p11 <= event_beat ? event_code : SUR_RSN_NONE;
    end
  end

  always @(posedge clk) begin
    if (event_beat) alarm_beat_p11 <= alarm_beat;
  end

  assign vdt_alarm_valid = alarm_p11;
  assign vdt_alarm_code  = alarm_code_p11;

  reg                    commit_p11;
  reg                    accept_p11;
  reg                    mark_p11;
  reg [SUR_REASON_W-1:0] reason_p11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_p11 <= 1'b0;
      accept_p11 <= 1'b0;
      mark_p11   <= 1'b0;
      reason_p11 <= SUR_RSN_NONE;
    end else begin
      commit_p11 <= commit;
      accept_p11 <= accept;
      mark_p11   <= mark;
      reason_p11 <= final_reason;
    end
  end

  assign vdt_commit_p11 = commit_p11;
  assign vdt_mark_p11   = mark_p11;
  assign vdt_reason_p11 = reason_p11;

  // an order with no crossing slot left has nothing to send
  wire cancel_push_p11;

  assign cancel_push_p11 = mark_p11 && (wsh_cancel_mask_p11 != {SUR_WASH_SLOTS{1'b0}});

  // results ride from P12 to the output stage, the oldest at the top
  localparam RESULT_STAGES = P_OUTPUT - P_RESULT + 1;
  localparam LINE_W = RESULT_STAGES * RESULT_W;

  reg [LINE_W-1:0] result_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_line <= {LINE_W{1'b0}};
    else
      result_line <= {
        result_line[LINE_W-RESULT_W-1:0], cancel_push_p11, wot_orig_token_p11, wot_token_p11, reason_p11, accept_p11
      };
  end

  // ---------------------------------------------------------------------------
  // P21: beat formatting
  // ---------------------------------------------------------------------------

  wire [     RESULT_W-1:0] result;
  wire                     verdict;
  wire                     accepted;
  wire [     SUR_OP_W-1:0] kind;
  wire [ SUR_REASON_W-1:0] reason;
  wire [SUR_SESSION_W-1:0] session;
  wire [  SUR_STAMP_W-1:0] stamp;
  wire                     entry;
  wire                     priced;

  assign result      = result_line[LINE_W-1-:RESULT_W];
  assign verdict     = verdict_at[P_OUTPUT];
  assign context_pop = verdict;
  assign accepted    = result[R_ACCEPT];
  assign kind        = order_info[C_KIND+:SUR_OP_W];
  assign session     = order_info[C_SESSION+:SUR_SESSION_W];
  assign stamp       = order_info[C_STAMP+:SUR_STAMP_W];
  assign reason      = result[R_REASON+:SUR_REASON_W];
  assign entry       = (kind == SUR_OP_NEW) || (kind == SUR_OP_REPLACE);
  assign priced      = entry && (order_info[C_TYPE+:8] == SUR_ORD_LIMIT);

  reg [7:0] egress_msg;

  always @* begin
    case (kind)
      SUR_OP_CANCEL:  egress_msg = SUR_EGR_CANCEL;
      SUR_OP_REPLACE: egress_msg = SUR_EGR_REPLACE;
      default:        egress_msg = SUR_EGR_NEW;
    endcase
  end

  reg [EGR_BEAT_W-1:0] egress_beat;
  reg [REJ_BEAT_W-1:0] reject_beat;

  always @* begin
    egress_beat = {EGR_BEAT_W{1'b0}};
    egress_beat[SUR_G_MSG+:8] = egress_msg;
    egress_beat[SUR_G_SIDE+:8] = order_info[C_SIDE+:8];
    egress_beat[SUR_G_ORD_TYPE+:8] = entry ? order_info[C_TYPE+:8] : 8'd0;
    egress_beat[SUR_G_TOKEN+:SUR_TOKEN_W] = result[R_TOKEN+:SUR_TOKEN_W];
    egress_beat[SUR_G_ORIG_TOKEN +: SUR_TOKEN_W] =
      (kind == SUR_OP_REPLACE) ? result[R_ORIG +: SUR_TOKEN_W] : {SUR_TOKEN_W{1'b0}};
    egress_beat[SUR_G_ACCOUNT+:SUR_ACCT_FIELD_W] = order_info[C_ACCOUNT+:SUR_ACCT_FIELD_W];
    egress_beat[SUR_G_SYMBOL+:SUR_SYM_FIELD_W] = order_info[C_SYMBOL+:SUR_SYM_FIELD_W];
    egress_beat[SUR_G_PRICE+:SUR_PRICE_W] = priced ? order_info[C_PRICE+:SUR_PRICE_W] : {SUR_PRICE_W{1'b0}};
    egress_beat[SUR_G_QTY+:SUR_QTY_W] = entry ? order_info[C_QTY+:SUR_QTY_W] : {SUR_QTY_W{1'b0}};
    egress_beat[SUR_G_CLORDID_LO+:32] = order_info[C_CLORDID+:32];
  end

  always @* begin
    reject_beat                               = {REJ_BEAT_W{1'b0}};
    reject_beat[SUR_R_KIND+:8]                = SUR_RJ_REJECT;
    reject_beat[SUR_R_REASON+:8]              = reason;
    reject_beat[SUR_R_SESSION+:8]             = {{(8 - SUR_SESSION_W) {1'b0}}, session};
    reject_beat[SUR_R_MSG+:8]                 = order_info[C_MSG+:8];
    reject_beat[SUR_R_STAMP+:SUR_STAMP_W]     = stamp;
    reject_beat[SUR_R_CLORDID+:SUR_CLORDID_W] = order_info[C_CLORDID+:SUR_CLORDID_W];
  end

  reg                    count_valid;
  reg [SUR_REASON_W-1:0] count_reason;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_valid  <= 1'b0;
      count_reason <= SUR_RSN_NONE;
    end else begin
      count_valid  <= verdict;
      count_reason <= verdict ? reason : SUR_RSN_NONE;
    end
  end

  assign vdt_count_valid  = count_valid;
  assign vdt_count_reason = count_reason;

  // ---------------------------------------------------------------------------
  // Gate cancels
  // ---------------------------------------------------------------------------

  wire                     cancel_order_push;
  wire                     cancel_send;
  wire                     cancel_valid;
  wire [   EGR_BEAT_W-1:0] cancel_fields;
  wire [SUR_SESSION_W-1:0] cancel_dest;
  wire [  SUR_STAMP_W-1:0] cancel_stamp;
  wire [        EGR_W-1:0] cancel_beat;
  wire [    CANCEL_CW-1:0] cancel_count;

  // queue status that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     cancel_full;
  wire                     cancel_order_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cancel_order_push = verdict && result[R_CANCEL];
  assign cancel_beat       = {cancel_stamp, cancel_dest, cancel_fields};

  sur_vdt_cancel #(
      .DEPTH(CANCEL_QUEUE)
  ) u_cancel (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_push   (cancel_push_p11),
      .slot_mask   (wsh_cancel_mask_p11),
      .slot_data   (wsh_cancel_slots_p11),
      .order_push  (cancel_order_push),
      .order_buy   (order_info[C_SIDE+:8] == SUR_SIDE_BUY),
      .order_symbol(order_info[C_SYMBOL+:SUR_SYM_FIELD_W]),
      .order_stamp (stamp),
      .send        (cancel_send),
      .cancel_valid(cancel_valid),
      .cancel_beat (cancel_fields),
      .cancel_dest (cancel_dest),
      .cancel_stamp(cancel_stamp),
      .slot_count  (cancel_count),
      .slot_full   (cancel_full),
      .order_full  (cancel_order_full)
  );

  // ---------------------------------------------------------------------------
  // Egress stream
  // ---------------------------------------------------------------------------

  wire              egr_beat_valid;
  wire [ EGR_W-1:0] egr_beat;
  wire              egr_load;
  wire              egr_from_queue;
  wire              egr_bypass;
  wire              egr_push;
  wire [ EGR_W-1:0] egr_head;
  wire              egr_empty;
  wire [EGR_CW-1:0] egr_count;
  reg               egr_valid;
  reg  [ EGR_W-1:0] egr_out;

  // a gate cancel goes out only in a cycle that no verdict can use
  assign egr_beat_valid = verdict && accepted;
  assign egr_beat       = {stamp, session, egress_beat};
  assign egr_load       = !egr_valid || m_egr_tready;
  assign egr_from_queue = egr_load && !egr_empty;
  assign egr_bypass     = egr_load && egr_empty && egr_beat_valid;
  assign egr_push       = egr_beat_valid && !egr_bypass;
  assign cancel_send    = egr_load && egr_empty && !egr_beat_valid && cancel_valid;

  sur_fifo #(
      .WIDTH(EGR_W),
      .DEPTH(EGR_QUEUE)
  ) u_egress (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (egr_push),
      .push_data(egr_beat),
      .pop      (egr_from_queue),
      .pop_data (egr_head),
      .empty    (egr_empty),
      .full     (egr_full),
      .count    (egr_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_valid <= 1'b0;
      egr_out   <= {EGR_W{1'b0}};
    end else if (egr_load) begin
      egr_valid <= egr_from_queue || egr_bypass || cancel_send;
      if (egr_from_queue) egr_out <= egr_head;
      else if (egr_bypass) egr_out <= egr_beat;
      else if (cancel_send) egr_out <= cancel_beat;
    end
  end

  assign m_egr_tvalid = egr_valid;
  assign m_egr_tdata  = egr_out[EGR_BEAT_W-1:0];
  assign m_egr_tdest  = egr_out[EGR_BEAT_W+:SUR_SESSION_W];
  assign m_egr_tuser  = egr_out[EGR_BEAT_W+SUR_SESSION_W+:SUR_STAMP_W];
  assign m_egr_tlast  = 1'b1;

  // ---------------------------------------------------------------------------
  // Notice intake
  // ---------------------------------------------------------------------------

  // A notice of sur_csr and an alarm can arrive in one cycle, so the queue is
  // two banks that take the beats of a cycle in turn, the notice ahead of the
  // alarm. Beats leave the banks in the same turn, so the banks differ by one
  // beat at most, and a beat is lost only when the two hold SUR_NOTICE_QUEUE.
  localparam BANK_HOLDS = SUR_NOTICE_QUEUE / 2;

  // One entry above what a bank can hold, so that sur_fifo builds each bank
  // from register-file macros rather than from 4,096 flops. That entry is never
  // used, because the shared count stops at SUR_NOTICE_QUEUE.
  localparam BANK_DEPTH = BANK_HOLDS + 1;
  localparam BANK_CW = $clog2(BANK_DEPTH + 1);

  localparam [NTC_CW-1:0] NTC_FULL = SUR_NOTICE_QUEUE;
  localparam [NTC_CW-1:0] NTC_LAST = SUR_NOTICE_QUEUE - 1;

  wire               first_valid;
  wire               second_valid;
  wire [      127:0] first_data;
  wire               first_taken;
  wire               second_taken;
  wire               first_lost;
  wire               second_lost;
  wire [ NTC_CW-1:0] ntc_count;
  wire               ntc_full;
  wire               ntc_pop;
  wire [      127:0] ntc_head;
  wire               ntc_empty;
  reg                write_bank;
  reg                read_bank;

  wire [        1:0] bank_push;
  wire [        1:0] bank_pop;
  wire [      127:0] bank_data    [0:1];
  wire [      127:0] bank_head    [0:1];
  wire [        1:0] bank_empty;
  wire [BANK_CW-1:0] bank_count   [0:1];

  // bank status that only the bound checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        1:0] bank_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // beats of the cycle in their fixed order
  assign first_valid  = csr_ntc_valid || alarm_p11;
  assign second_valid = csr_ntc_valid && alarm_p11;
  assign first_data   = csr_ntc_valid ? csr_ntc_data : alarm_beat_p11;

  assign ntc_count    = {{(NTC_CW - BANK_CW) {1'b0}}, bank_count[0]} + {{(NTC_CW - BANK_CW) {1'b0}}, bank_count[1]};
  assign ntc_full     = (ntc_count == NTC_FULL);
  assign ntc_empty    = read_bank ? bank_empty[1] : bank_empty[0];

  // the second beat needs room for both
  assign first_taken  = first_valid && !ntc_full;
  assign second_taken = second_valid && (ntc_count < NTC_LAST);
  assign first_lost   = first_valid && !first_taken;
  assign second_lost  = second_valid && !second_taken;

  // the first beat goes to the write bank, the second to the other one
  assign bank_push[0] = write_bank ? second_taken : first_taken;
  assign bank_push[1] = write_bank ? first_taken : second_taken;
  assign bank_data[0] = write_bank ? alarm_beat_p11 : first_data;
  assign bank_data[1] = write_bank ? first_data : alarm_beat_p11;

  assign bank_pop[0]  = ntc_pop && !read_bank;
  assign bank_pop[1]  = ntc_pop && read_bank;
  assign ntc_head     = read_bank ? bank_head[1] : bank_head[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      if (first_taken != second_taken) write_bank <= !write_bank;
      if (ntc_pop) read_bank <= !read_bank;
    end
  end

  genvar bank;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : notice
      sur_fifo #(
          .WIDTH(128),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (bank_push[bank]),
          .push_data(bank_data[bank]),
          .pop      (bank_pop[bank]),
          .pop_data (bank_head[bank]),
          .empty    (bank_empty[bank]),
          .full     (bank_full[bank]),
          .count    (bank_count[bank])
      );
    end
  endgenerate

  // Two drops can happen in one cycle and the counter takes one pulse a
  // cycle, so the rest wait here. It saturates only under a notice storm.
  localparam [DROP_W:0] DROPS_MAX = {1'b0, {DROP_W{1'b1}}};
  localparam [DROP_W-1:0] DROPS_FULL = {DROP_W{1'b1}};

  reg  [DROP_W-1:0] drops;
  reg               drop_pulse;

  wire [  DROP_W:0] drops_total;
  wire [DROP_W-1:0] drops_left;

  assign drops_total = {1'b0, drops} + {{DROP_W{1'b0}}, first_lost} + {{DROP_W{1'b0}}, second_lost};
  assign drops_left  = (drops_total > DROPS_MAX) ? DROPS_FULL : drops_total[DROP_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops      <= {DROP_W{1'b0}};
      drop_pulse <= 1'b0;
    end else begin
      drop_pulse <= (drops_total != {(DROP_W + 1) {1'b0}});
      if (drops_total != {(DROP_W + 1) {1'b0}}) drops <= drops_left;
    end
  end

  assign vdt_ntc_drop = drop_pulse;

  // ---------------------------------------------------------------------------
  // Reject stream
  // ---------------------------------------------------------------------------

  // The notice at the head of its queue waits in a register of its own, so
  // that m_rej_tready never reaches into the notice queue.
  reg                   notice_ready;
  reg  [REJ_BEAT_W-1:0] notice_next;

  wire                  rej_beat_valid;
  wire                  rej_load;
  wire                  rej_from_queue;
  wire                  rej_bypass;
  wire                  rej_push;
  wire                  ntc_send;
  wire [REJ_BEAT_W-1:0] rej_head;
  wire                  rej_empty;
  wire [    REJ_CW-1:0] rej_count;
  reg                   rej_valid;
  reg  [REJ_BEAT_W-1:0] rej_out;

  // a notice goes out only in a cycle that no reject can use
  assign rej_beat_valid = verdict && !accepted;
  assign rej_load       = !rej_valid || m_rej_tready;
  assign rej_from_queue = rej_load && !rej_empty;
  assign rej_bypass     = rej_load && rej_empty && rej_beat_valid;
  assign rej_push       = rej_beat_valid && !rej_bypass;
  assign ntc_send       = rej_load && rej_empty && !rej_beat_valid && notice_ready;
  assign ntc_pop        = !notice_ready && !ntc_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_ready <= 1'b0;
      notice_next  <= {REJ_BEAT_W{1'b0}};
    end else if (ntc_pop) begin
      notice_ready <= 1'b1;
      notice_next  <= ntc_head;
    end else if (ntc_send) begin
      notice_ready <= 1'b0;
    end
  end

  sur_fifo #(
      .WIDTH(REJ_BEAT_W),
      .DEPTH(REJ_QUEUE)
  ) u_reject (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rej_push),
      .push_data(reject_beat),
      .pop      (rej_from_queue),
      .pop_data (rej_head),
      .empty    (rej_empty),
      .full     (rej_full),
      .count    (rej_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_valid <= 1'b0;
      rej_out   <= {REJ_BEAT_W{1'b0}};
    end else if (rej_load) begin
      rej_valid <= rej_from_queue || rej_bypass || ntc_send;
      if (rej_from_queue) rej_out <= rej_head;
      else if (rej_bypass) rej_out <= reject_beat;
      else if (ntc_send) rej_out <= notice_next;
    end
  end

  assign m_rej_tvalid = rej_valid;
  assign m_rej_tdata  = rej_out;
  assign m_rej_tlast  = 1'b1;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // orders launched and not yet at the output stage, and not yet at P11
  reg  [FLIGHT_W-1:0] flight;
  reg  [FLIGHT_W-1:0] deciding;
  reg                 credit;

  wire                committed;
  wire [   SUM_W-1:0] coming;
  wire [   SUM_W-1:0] ahead;
  wire [   SUM_W-1:0] egr_need;
  wire [   SUM_W-1:0] rej_need;
  wire [   SUM_W-1:0] cancel_need;

  assign committed = verdict_at[SUR_P_COMMIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flight <= {FLIGHT_W{1'b0}};
    else if (ing_valid_c2 && !verdict) flight <= flight + 1'b1;
    else if (verdict && !ing_valid_c2) flight <= flight - 1'b1;
  end

  // The gate-cancel queue takes its entry at P11, so it counts the orders
  // before P11 only and leaves the rest to the queue count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) deciding <= {FLIGHT_W{1'b0}};
    else if (ing_valid_c2 && !committed) deciding <= deciding + 1'b1;
    else if (committed && !ing_valid_c2) deciding <= deciding - 1'b1;
  end

  assign coming      = {{(SUM_W - 1) {1'b0}}, ing_valid_c2} + {{(SUM_W - 1) {1'b0}}, ing_busy};
  assign ahead       = {2'b00, flight} + coming;
  assign egr_need    = ahead + {{(SUM_W - EGR_CW) {1'b0}}, egr_count};
  assign rej_need    = ahead + {{(SUM_W - REJ_CW) {1'b0}}, rej_count};
  assign cancel_need = {2'b00, deciding} + coming + {{(SUM_W - CANCEL_CW) {1'b0}}, cancel_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit <= 1'b0;
    else credit <= (egr_need <= EGR_LIMIT) && (rej_need <= REJ_LIMIT) && (cancel_need <= CANCEL_LIMIT);
  end

  assign vdt_credit_ok = credit;

endmodule
