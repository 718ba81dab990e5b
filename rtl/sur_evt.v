// Slot arbiter, launch bus and event queue
//
// Every cycle we launch at most one slot operation. An order takes the cycle
// fixed by its last beat, a starving control operation comes next, then the
// oldest queued event, then any other control operation. Event beats are
// judged for garbage as they enter the queue, and the queue head waits in a
// stage register until its last operation has launched. We also fold every
// reason to stop order ingress into evt_order_hold and keep the state stamp.
module sur_evt #(
    parameter SYMBOLS = 16384
) (
  clk,
  rst_n,
  time_ns,
  s_evt_tvalid,
  s_evt_tready,
  s_evt_tdata,
  s_evt_tlast,
  s_evt_tuser,
  ing_valid_c2,
  ing_kind_c2,
  ing_reason_c2,
  ing_session_c2,
  ing_desc_c2,
  ing_sets_c2,
  ing_busy,
  csr_ctl_req,
  csr_ctl_kind,
  csr_ctl_table,
  csr_ctl_write,
  csr_ctl_addr,
  csr_ctl_data,
  tbl_stall,
  tbl_init_done,
  op_valid_p0,
  op_kind_p0,
  op_reason_p0,
  op_session_p0,
  op_desc_p0,
  op_sets_p0,
  op_time_p0,
  op_stamp_p0,
  ctl_valid_p0,
  ctl_table_p0,
  ctl_write_p0,
  ctl_addr_p0,
  ctl_data_p0,
  evt_ctl_ack,
  evt_order_hold,
  evt_init_done,
  evt_stamp
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input [63:0] time_ns;
  input s_evt_tvalid;
  output s_evt_tready;
  input [255:0] s_evt_tdata;
  input s_evt_tlast;
  input [0:0] s_evt_tuser;
  input ing_valid_c2;
  input [SUR_OP_W-1:0] ing_kind_c2;
  input [SUR_REASON_W-1:0] ing_reason_c2;
  input [SUR_SESSION_W-1:0] ing_session_c2;
  input [SUR_DESC_KEEP_W-1:0] ing_desc_c2;
  input [SUR_SETS_W-1:0] ing_sets_c2;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fixed hold lead below already covers the orders in c0 and c1.
  input ing_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  input csr_ctl_req;
  input [SUR_OP_W-1:0] csr_ctl_kind;
  input [SUR_TID_W-1:0] csr_ctl_table;
  input csr_ctl_write;
  input [SUR_CTL_ADDR_W-1:0] csr_ctl_addr;
  input [SUR_CTL_DATA_W-1:0] csr_ctl_data;
  input tbl_stall;
  input tbl_init_done;
  output op_valid_p0;
  output [SUR_OP_W-1:0] op_kind_p0;
  output [SUR_REASON_W-1:0] op_reason_p0;
  output [SUR_SESSION_W-1:0] op_session_p0;
  output [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  output [SUR_SETS_W-1:0] op_sets_p0;
  output [SUR_TIME_W-1:0] op_time_p0;
  output [SUR_STAMP_W-1:0] op_stamp_p0;
  output ctl_valid_p0;
  output [SUR_TID_W-1:0] ctl_table_p0;
  output ctl_write_p0;
  output [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  output [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  output evt_ctl_ack;
  output evt_order_hold;
  output evt_init_done;
  output [SUR_STAMP_W-1:0] evt_stamp;

  localparam BEAT_W = 256;
  localparam QUEUE_W = BEAT_W + 1;
  localparam QUEUE_CW = $clog2(SUR_EVT_QUEUE + 1);
  localparam HIGH_W = SUR_DESC_KEEP_W - BEAT_W;
  localparam COUNT_W = SUR_STAMP_W / 2;
  localparam WAIT_W = $clog2(SUR_CTL_STARVE + 1);
  localparam SYMBOL_FIELD_W = 16;

  // An order reads the ORDER table this many cycles after an event would.
  localparam ORDER_READ_LAG = SUR_P_RD_RECORD - SUR_P_RD_EV_RECORD;

  // A control operation that has waited this long stops order ingress, so that
  // no order is left to launch by the time it starves.
  localparam HOLD_WAIT = SUR_CTL_STARVE - SUR_LAUNCH_CYCLE - 1;

  localparam [WAIT_W-1:0] WAIT_STARVE = SUR_CTL_STARVE;
  localparam [WAIT_W-1:0] WAIT_HOLD = HOLD_WAIT;
  localparam [QUEUE_CW:0] EVENT_MARK = SUR_EVT_MARK;
  localparam [SYMBOL_FIELD_W:0] SYMBOL_END = SYMBOLS[SYMBOL_FIELD_W:0];
  localparam [7:0] SESSION_LAST = SUR_SESSIONS - 1;

  // ---------------------------------------------------------------------------
  // Init, stall and hold
  // ---------------------------------------------------------------------------

  reg                 init_done;
  reg                 stall;
  reg                 order_hold;

  wire [QUEUE_CW-1:0] queue_count;
  wire [  QUEUE_CW:0] backlog;
  wire                ctl_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done  <= 1'b0;
      stall      <= 1'b0;
      order_hold <= 1'b1;
    end else begin
      init_done  <= tbl_init_done;
      stall      <= tbl_stall;
      order_hold <= !tbl_init_done || tbl_stall || (backlog >= EVENT_MARK) || ctl_hold;
    end
  end

  assign evt_init_done  = init_done;
  assign evt_order_hold = order_hold;

  // ---------------------------------------------------------------------------
  // Garbage check at ingress
  // ---------------------------------------------------------------------------

  function garbage;
    input [BEAT_W-1:0] beat;
    input user;
    reg [7:0] kind;
    reg report;
    reg price_bad;
    begin
      kind      = beat[SUR_E_TYPE+:8];
      report    = (kind >= SUR_EV_ACK) && (kind <= SUR_EV_UNSOL_CANCEL);
      price_bad = beat[SUR_E_PRICE+SUR_PRICE_W-1] || (beat[SUR_E_PRICE+:SUR_PRICE_W] == {SUR_PRICE_W{1'b0}});
      garbage   = user || !(report || kind == SUR_EV_REF_PRICE);
      if (report) begin
        garbage = garbage || (beat[SUR_E_SESSION+:8] > SESSION_LAST);
        garbage = garbage || (beat[SUR_E_EXEC_ID+:SUR_EXECID_W] == {SUR_EXECID_W{1'b0}});
      end
      if (kind == SUR_EV_FILL) begin
        garbage = garbage || price_bad || beat[SUR_E_FILL_QTY+SUR_QTY_W-1];
        garbage = garbage || (beat[SUR_E_FILL_QTY+:SUR_QTY_W] == {SUR_QTY_W{1'b0}});
      end
      if (kind == SUR_EV_REF_PRICE) begin
        garbage = garbage || price_bad || ({1'b0, beat[SUR_E_SYMBOL+:SYMBOL_FIELD_W]} >= SYMBOL_END);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event queue and the staged head
  // ---------------------------------------------------------------------------

  // A packet of several beats keeps its first beat here and takes one queue
  // entry, marked garbage, when its last beat arrives.
  reg                packet_open;
  reg  [ BEAT_W-1:0] packet_beat;

  wire               beat_taken;
  wire               queue_push;
  wire [QUEUE_W-1:0] queue_entry;
  wire               queue_pop;
  wire [QUEUE_W-1:0] queue_head;
  wire               queue_empty;
  wire               queue_full;

  assign s_evt_tready = init_done && !queue_full;
  assign beat_taken   = s_evt_tvalid && s_evt_tready;
  assign queue_push   = beat_taken && s_evt_tlast;
  assign queue_entry  = packet_open ? {1'b1, packet_beat} : {garbage(s_evt_tdata, s_evt_tuser[0]), s_evt_tdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) packet_open <= 1'b0;
    else if (beat_taken) packet_open <= !s_evt_tlast;
  end

  always @(posedge clk) begin
    if (beat_taken && !packet_open) packet_beat <= s_evt_tdata;
  end

  sur_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(SUR_EVT_QUEUE)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_entry),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .full     (queue_full),
      .count    (queue_count)
  );

  // operation kind of a queue entry, a two-operation event launching its first
  function [SUR_OP_W-1:0] event_kind;
    input [QUEUE_W-1:0] entry;
    begin
      if (entry[BEAT_W]) begin
        event_kind = SUR_OP_EV_BAD;
      end else begin
        case (entry[SUR_E_TYPE+:8])
          SUR_EV_ACK:          event_kind = SUR_OP_EV_ACK;
          SUR_EV_FILL:         event_kind = SUR_OP_EV_FILL;
          SUR_EV_CANCEL_ACK:   event_kind = SUR_OP_EV_CANCEL_ACK;
          SUR_EV_REPLACE_ACK:  event_kind = SUR_OP_EV_REPL_CLOSE;
          SUR_EV_REPLACE_REJ:  event_kind = SUR_OP_EV_REPL_REJECT;
          SUR_EV_CANCEL_REJ:   event_kind = SUR_OP_EV_CANCEL_REJ;
          SUR_EV_EXCH_REJECT:  event_kind = SUR_OP_EV_EXCH_REJECT;
          SUR_EV_UNSOL_CANCEL: event_kind = SUR_OP_EV_UNSOL_CANCEL;
          SUR_EV_REF_PRICE:    event_kind = SUR_OP_EV_REF_PRICE;
          default:             event_kind = SUR_OP_EV_BAD;
        endcase
      end
    end
  endfunction

  // the beat of the second operation, its two tokens swapped
  function [BEAT_W-1:0] swapped;
    input [BEAT_W-1:0] beat;
    begin
      swapped                            = beat;
      swapped[SUR_E_TOKEN+:SUR_TOKEN_W]  = beat[SUR_E_TOKEN2+:SUR_TOKEN_W];
      swapped[SUR_E_TOKEN2+:SUR_TOKEN_W] = beat[SUR_E_TOKEN+:SUR_TOKEN_W];
    end
  endfunction

  reg                 staged;
  reg  [  BEAT_W-1:0] staged_beat;
  reg  [SUR_OP_W-1:0] staged_kind;
  reg                 staged_first;

  wire [SUR_OP_W-1:0] head_kind;
  wire                launch_event;
  wire                staged_leaves;

  assign head_kind     = event_kind(queue_head);

  assign staged_leaves = launch_event && !staged_first;
  assign queue_pop     = !queue_empty && (!staged || staged_leaves);
  assign backlog       = {1'b0, queue_count} + {{QUEUE_CW{1'b0}}, staged};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged       <= 1'b0;
      staged_kind  <= SUR_OP_NONE;
      staged_first <= 1'b0;
    end else if (queue_pop) begin
      staged       <= 1'b1;
      staged_kind  <= head_kind;
      staged_first <= (head_kind == SUR_OP_EV_REPL_CLOSE) || (head_kind == SUR_OP_EV_REPL_REJECT);
    end else if (launch_event && staged_first) begin
      staged_kind  <= (staged_kind == SUR_OP_EV_REPL_CLOSE) ? SUR_OP_EV_REPL_SET : SUR_OP_EV_REPL_RESTORE;
      staged_first <= 1'b0;
    end else if (staged_leaves) begin
      staged <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) staged_beat <= queue_head[BEAT_W-1:0];
    else if (launch_event && staged_first) staged_beat <= swapped(staged_beat);
  end

  // ---------------------------------------------------------------------------
  // Control operations
  // ---------------------------------------------------------------------------

  reg [WAIT_W-1:0] ctl_wait;

  wire ctl_pending;
  wire ctl_side;
  wire ctl_starving;
  wire launch_ctl;

  assign ctl_pending  = csr_ctl_req && init_done;
  assign ctl_side     = (csr_ctl_kind == SUR_OP_NONE);
  assign ctl_starving = ctl_pending && (ctl_wait >= WAIT_STARVE);
  assign ctl_hold     = ctl_pending && !launch_ctl && (ctl_wait >= WAIT_HOLD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctl_wait <= {WAIT_W{1'b0}};
    else if (!ctl_pending || launch_ctl) ctl_wait <= {WAIT_W{1'b0}};
    else if (ctl_wait != WAIT_STARVE) ctl_wait <= ctl_wait + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------

  reg  [ORDER_READ_LAG:1] order_read_at;

  reg                     replace_at_p1;

  wire                    launch_slot_ctl;
  wire                    ctl_index_read;
  wire                    order_read_p0;
  wire                    event_ready;
  wire                    tables_apart;
  wire                    share;

  // The ORDER table has one read port, which an operation launched four cycles
  // ago may be using in this cycle.
  assign order_read_p0 = (ing_valid_c2 && (ing_kind_c2 == SUR_OP_CANCEL || ing_kind_c2 == SUR_OP_REPLACE))
                       || (launch_slot_ctl && csr_ctl_kind == SUR_OP_CTL_ORDER_READ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) order_read_at <= {ORDER_READ_LAG{1'b0}};
    else order_read_at <= {order_read_at[ORDER_READ_LAG-1:1], order_read_p0};
  end

  // A replace reads the index again at P1, on the port that a retire or an
  // INDEX clear reads at P0, so neither launches right behind a replace.
  assign ctl_index_read = (csr_ctl_kind == SUR_OP_CTL_ORDER_RETIRE)
                        || (csr_ctl_kind == SUR_OP_CTL_CLEAR && csr_ctl_table == SUR_TID_INDEX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) replace_at_p1 <= 1'b0;
    else replace_at_p1 <= ing_valid_c2 && (ing_kind_c2 == SUR_OP_REPLACE);
  end

  // Only a reference price event writes one of the side-channel tables.
  assign tables_apart = !(staged_kind == SUR_OP_EV_REF_PRICE && csr_ctl_table == SUR_TID_SYMBOL);
  assign share = ctl_side && tables_apart;

  // A slot control operation can write a table at P11, so a table stall holds
  // it like an event, to keep the write buffer's reserve for late writes.
  assign event_ready = staged && init_done && !stall && !order_read_at[ORDER_READ_LAG];
  assign launch_event = event_ready && !ing_valid_c2 && (!ctl_starving || share);
  assign launch_ctl = ctl_pending && !ing_valid_c2 && (ctl_side || !stall) && !(ctl_index_read && replace_at_p1)
                    && (ctl_starving || !event_ready || share);
  assign launch_slot_ctl = launch_ctl && !ctl_side;

  // ---------------------------------------------------------------------------
  // State stamp
  // ---------------------------------------------------------------------------

  reg  [COUNT_W-1:0] ctl_count;
  reg  [COUNT_W-1:0] event_count;
  wire [COUNT_W-1:0] ctl_count_next;

  assign ctl_count_next = ctl_count + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_count   <= {COUNT_W{1'b0}};
      event_count <= {COUNT_W{1'b0}};
    end else begin
      if (launch_ctl) ctl_count <= ctl_count_next;
      if (launch_event) event_count <= event_count + 1'b1;
    end
  end

  assign evt_stamp = {ctl_count, event_count};

  // ---------------------------------------------------------------------------
  // Launch bus
  // ---------------------------------------------------------------------------

  assign op_valid_p0 = ing_valid_c2 || launch_event || launch_slot_ctl;
  assign op_kind_p0    = ing_valid_c2    ? ing_kind_c2 :
                         launch_event    ? staged_kind :
                         launch_slot_ctl ? csr_ctl_kind : SUR_OP_NONE;
  assign op_reason_p0  = ing_valid_c2 ? ing_reason_c2 :
                         (launch_event && staged_kind == SUR_OP_EV_BAD) ? SUR_RSN_EV_GARBAGE : SUR_RSN_NONE;
  assign op_session_p0 = ing_valid_c2 ? ing_session_c2 :
                         launch_event ? staged_beat[SUR_E_SESSION +: SUR_SESSION_W] :
                                        {SUR_SESSION_W{1'b0}};
  assign op_desc_p0    = ing_valid_c2 ? ing_desc_c2 :
                         launch_event ? {{HIGH_W{1'b0}}, staged_beat} : {SUR_DESC_KEEP_W{1'b0}};
  assign op_sets_p0 = ing_valid_c2 ? ing_sets_c2 : {SUR_SETS_W{1'b0}};
  assign op_time_p0 = time_ns;

  // a side-channel operation beside an event counts before it
  assign op_stamp_p0 = {(launch_event && launch_ctl) ? ctl_count_next : ctl_count, event_count};

  assign ctl_valid_p0 = launch_ctl && ctl_side;
  assign ctl_table_p0 = csr_ctl_table;
  assign ctl_write_p0 = csr_ctl_write;
  assign ctl_addr_p0 = csr_ctl_addr;
  assign ctl_data_p0 = csr_ctl_data;
  assign evt_ctl_ack = launch_ctl;

endmodule
