// Unit testbench of sur_evt: event ingress, launch rules and state stamp
module tb_sur_evt;

`include "sur_defs.vh"

  localparam int SYMBOLS = 1000;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HISTORY = 8;

  // ---------------------------------------------------------------------------
  // DUT

  // Reset falls at time 0, so that every register sees its edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  logic [63:0]                 time_ns = 64'd1000;
  logic                        s_evt_tvalid = 1'b0;
  wire                         s_evt_tready;
  logic [255:0]                s_evt_tdata = '0;
  logic                        s_evt_tlast = 1'b1;
  logic [0:0]                  s_evt_tuser = 1'b0;
  logic                        ing_valid_c2 = 1'b0;
  logic [SUR_OP_W-1:0]         ing_kind_c2 = '0;
  logic [SUR_REASON_W-1:0]     ing_reason_c2 = '0;
  logic [SUR_SESSION_W-1:0]    ing_session_c2 = '0;
  logic [SUR_DESC_KEEP_W-1:0]  ing_desc_c2 = '0;
  logic [SUR_SETS_W-1:0]       ing_sets_c2 = '0;
  logic                        ing_busy = 1'b0;
  logic                        csr_ctl_req = 1'b0;
  logic [SUR_OP_W-1:0]         csr_ctl_kind = '0;
  logic [SUR_TID_W-1:0]        csr_ctl_table = '0;
  logic                        csr_ctl_write = 1'b0;
  logic [SUR_CTL_ADDR_W-1:0]   csr_ctl_addr = '0;
  logic [SUR_CTL_DATA_W-1:0]   csr_ctl_data = '0;
  logic                        tbl_stall = 1'b0;
  logic                        tbl_init_done = 1'b0;
  wire                         op_valid_p0;
  wire  [SUR_OP_W-1:0]         op_kind_p0;
  wire  [SUR_REASON_W-1:0]     op_reason_p0;
  wire  [SUR_SESSION_W-1:0]    op_session_p0;
  wire  [SUR_DESC_KEEP_W-1:0]  op_desc_p0;
  wire  [SUR_SETS_W-1:0]       op_sets_p0;
  wire  [SUR_TIME_W-1:0]       op_time_p0;
  wire  [SUR_STAMP_W-1:0]      op_stamp_p0;
  wire                         ctl_valid_p0;
  wire  [SUR_TID_W-1:0]        ctl_table_p0;
  wire                         ctl_write_p0;
  wire  [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0;
  wire  [SUR_CTL_DATA_W-1:0]   ctl_data_p0;
  wire                         evt_ctl_ack;
  wire                         evt_order_hold;
  wire                         evt_init_done;
  wire  [SUR_STAMP_W-1:0]      evt_stamp;

  sur_evt #(
    .SYMBOLS(SYMBOLS)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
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

  // ---------------------------------------------------------------------------
  // Model, written from the event checks and the launch rule

  typedef struct {
    logic [4:0]   kind;
    logic [255:0] beat;
    logic [7:0]   reason;
    int           ready_cycle;   // first cycle it may launch
    bit           last;          // its event leaves the queue with it
  } op_t;

  op_t          expected[$];
  int           cycle = 0;
  int           errors = 0;
  int           backlog = 0;
  bit           open_packet = 0;
  logic [255:0] open_beat;
  logic [15:0]  model_events = '0;
  logic [15:0]  model_controls = '0;

  // coverage of the interesting cases
  int           garbage_seen = 0;
  int           packets_seen = 0;
  int           pairs_seen = 0;
  int           blocked_by_order_read = 0;
  int           hold_seen = 0;
  int           full_seen = 0;
  int           shared_seen = 0;
  int           launches_seen = 0;
  int           sets_orders = 0;
  int           sets_events = 0;
  int           sets_commands = 0;
  int           sets_idle = 0;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit is_garbage(logic [255:0] beat, bit user);
    int kind = beat[7:0];
    int session = beat[15:8];
    int symbol = beat[31:16];
    longint price = $signed(beat[191:128]);
    logic [31:0] quantity = beat[223:192];
    logic [31:0] exec_id = beat[255:224];
    if (user)
      return 1;
    if (kind < 1 || kind > 9)
      return 1;
    if (kind <= 8 && (session > 15 || exec_id == 0))
      return 1;
    if (kind == 2 && (quantity == 0 || quantity[31] || price <= 0))
      return 1;
    if (kind == 9 && (symbol >= SYMBOLS || price <= 0))
      return 1;
    return 0;
  endfunction

  function automatic logic [255:0] swap_tokens(logic [255:0] beat);
    logic [255:0] swapped = beat;
    swapped[63:32] = beat[95:64];
    swapped[95:64] = beat[63:32];
    return swapped;
  endfunction

  // operations of one event, as the launch bus must show them
  function automatic void expect_event(logic [255:0] beat, bit bad);
    op_t op;
    op.beat = beat;
    op.reason = SUR_RSN_NONE;
    op.ready_cycle = cycle + 2;
    op.last = 1;
    if (bad) begin
      op.kind = SUR_OP_EV_BAD;
      op.reason = SUR_RSN_EV_GARBAGE;
      garbage_seen++;
      expected.push_back(op);
      return;
    end
    case (beat[7:0])
      1: op.kind = SUR_OP_EV_ACK;
      2: op.kind = SUR_OP_EV_FILL;
      3: op.kind = SUR_OP_EV_CANCEL_ACK;
      4: op.kind = SUR_OP_EV_REPL_CLOSE;
      5: op.kind = SUR_OP_EV_REPL_REJECT;
      6: op.kind = SUR_OP_EV_CANCEL_REJ;
      7: op.kind = SUR_OP_EV_EXCH_REJECT;
      8: op.kind = SUR_OP_EV_UNSOL_CANCEL;
      default: op.kind = SUR_OP_EV_REF_PRICE;
    endcase
    if (beat[7:0] == 4 || beat[7:0] == 5) begin
      op.last = 0;
      expected.push_back(op);
      op.kind = (beat[7:0] == 4) ? SUR_OP_EV_REPL_SET : SUR_OP_EV_REPL_RESTORE;
      op.beat = swap_tokens(beat);
      op.last = 1;
      pairs_seen++;
    end
    expected.push_back(op);
  endfunction

  // ingress: called for a beat accepted in this cycle
  function automatic void take_beat(logic [255:0] beat, bit last, bit user);
    if (!last) begin
      if (!open_packet)
        open_beat = beat;
      open_packet = 1;
      return;
    end
    backlog++;
    if (open_packet) begin
      packets_seen++;
      expect_event(open_beat, 1);
    end else begin
      expect_event(beat, is_garbage(beat, user));
    end
    open_packet = 0;
  endfunction

  function automatic void model_reset();
    expected.delete();
    backlog = 0;
    open_packet = 0;
    model_events = '0;
    model_controls = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor, sampled at the rising edge before it takes effect

  logic [4:0]  kind_at [1:HISTORY];
  bit          launched_at [1:HISTORY];
  bit          init_at1 = 0;
  bit          stall_at1 = 0;
  int          backlog_at1 = 0;
  bit          ctl_pending_at1 = 0;
  int          ctl_waited = 0;

  task automatic monitor();
    bit order_read_4;
    bit event_launch;
    bit slot_ctl;
    bit side_ctl;
    bit eligible;
    bit blocked;
    op_t want;
    int backlog_now = backlog;

    order_read_4 = launched_at[4] && (kind_at[4] inside {SUR_OP_CANCEL, SUR_OP_REPLACE, SUR_OP_CTL_ORDER_READ});
    slot_ctl = evt_ctl_ack && csr_ctl_kind != SUR_OP_NONE;
    side_ctl = evt_ctl_ack && csr_ctl_kind == SUR_OP_NONE;
    event_launch = op_valid_p0 && !ing_valid_c2 && !slot_ctl;

    // ingress handshake
    if (!rst_n && s_evt_tready)
      fail("tready in reset");
    if (backlog >= SUR_EVT_QUEUE + 1 && s_evt_tready)
      fail($sformatf("tready with %0d events waiting", backlog));
    if (backlog < SUR_EVT_QUEUE && s_evt_tready !== init_at1)
      fail($sformatf("tready %b with %0d events waiting, init %b", s_evt_tready, backlog, init_at1));
    if (!s_evt_tready && s_evt_tvalid && init_at1)
      full_seen++;

    // order ingress hold, registered from the cycle before
    if (backlog_at1 >= SUR_EVT_MARK && !evt_order_hold)
      fail($sformatf("no order hold with a backlog of %0d", backlog_at1));
    if (backlog_at1 < SUR_EVT_MARK && init_at1 && !stall_at1 && !ctl_pending_at1 && evt_order_hold)
      fail($sformatf("order hold with a backlog of %0d", backlog_at1));
    if (backlog_at1 >= SUR_EVT_MARK)
      hold_seen++;

    // one launch at most, orders at their slot
    if (ing_valid_c2 && (!op_valid_p0 || op_kind_p0 !== ing_kind_c2 || op_desc_p0 !== ing_desc_c2
                         || op_reason_p0 !== ing_reason_c2 || op_session_p0 !== ing_session_c2))
      fail("order not launched as given");
    if (slot_ctl && (!op_valid_p0 || op_kind_p0 !== csr_ctl_kind))
      fail("slot control operation not launched as given");
    if (ing_valid_c2 && evt_ctl_ack)
      fail("control operation beside an order");

    // index sets pass with an order only
    if (ing_valid_c2) begin
      if (op_sets_p0 !== ing_sets_c2)
        fail($sformatf("order sets %h, given %h", op_sets_p0, ing_sets_c2));
      sets_orders++;
    end else if (op_sets_p0 !== '0) begin
      fail($sformatf("sets %h without an order (kind %0d, valid %b)", op_sets_p0, op_kind_p0, op_valid_p0));
    end else if (event_launch) begin
      sets_events++;
    end else if (slot_ctl || side_ctl) begin
      sets_commands++;
    end else if (!op_valid_p0) begin
      sets_idle++;
    end
    if (op_valid_p0 && !init_at1)
      fail("launch before init");
    if (op_time_p0 !== time_ns)
      fail("launch time");

    // events in arrival order, exactly as the model gives them
    if (event_launch) begin
      launches_seen++;
      if (side_ctl)
        shared_seen++;
      if (expected.size() == 0) begin
        fail($sformatf("event kind %0d launched with none queued", op_kind_p0));
      end else begin
        want = expected.pop_front();
        if (op_kind_p0 !== want.kind)
          fail($sformatf("event kind %0d, want %0d", op_kind_p0, want.kind));
        if (op_desc_p0 !== {64'd0, want.beat})
          fail($sformatf("event beat %h, want %h", op_desc_p0[255:0], want.beat));
        if (op_reason_p0 !== want.reason)
          fail($sformatf("event reason %02h, want %02h", op_reason_p0, want.reason));
        if (op_session_p0 !== want.beat[11:8])
          fail($sformatf("event session %0d, want %0d", op_session_p0, want.beat[11:8]));
        if (cycle < want.ready_cycle)
          fail("event launched before its beat was taken");
        if (order_read_4)
          fail("event launched four cycles after an ORDER reader");
        if (stall_at1)
          fail("event launched in a table stall");
        if (want.kind == SUR_OP_EV_REF_PRICE && side_ctl && csr_ctl_table == SUR_TID_SYMBOL)
          fail("reference price beside a SYMBOL command");
        if (want.last)
          backlog--;
      end
    end

    // The arbiter gives a free cycle to a waiting event, unless a starving
    // slot command or a SYMBOL command that cannot share takes it.
    eligible = expected.size() > 0 && !event_launch && cycle >= expected[0].ready_cycle && init_at1
             && !stall_at1 && !ing_valid_c2;
    if (eligible && order_read_4)
      blocked_by_order_read++;
    blocked = slot_ctl && ctl_waited >= SUR_CTL_STARVE;
    if (expected.size() > 0)
      blocked = blocked || (side_ctl && ctl_waited >= SUR_CTL_STARVE && csr_ctl_table == SUR_TID_SYMBOL
                            && expected[0].kind == SUR_OP_EV_REF_PRICE);
    if (eligible && !order_read_4 && !blocked)
      fail($sformatf("event kind %0d waiting in a free cycle", expected[0].kind));
    if (slot_ctl && eligible && !order_read_4 && ctl_waited < SUR_CTL_STARVE)
      fail("slot command ahead of a waiting event before it starved");

    // state stamp
    if (evt_stamp !== {model_controls, model_events})
      fail($sformatf("stamp %h, want %h", evt_stamp, {model_controls, model_events}));
    if (op_valid_p0 && op_stamp_p0 !== {model_controls + 16'(side_ctl && event_launch), model_events})
      fail($sformatf("launch stamp %h, want %h", op_stamp_p0,
                     {model_controls + 16'(side_ctl && event_launch), model_events}));
    if (event_launch)
      model_events++;
    if (evt_ctl_ack)
      model_controls++;

    // ingress last, so that a beat taken now is not launched now
    if (s_evt_tvalid && s_evt_tready)
      take_beat(s_evt_tdata, s_evt_tlast, s_evt_tuser[0]);

    for (int n = HISTORY; n > 1; n--) begin
      kind_at[n] = kind_at[n-1];
      launched_at[n] = launched_at[n-1];
    end
    kind_at[1] = op_kind_p0;
    launched_at[1] = op_valid_p0;
    ctl_waited = (csr_ctl_req && init_at1 && !evt_ctl_ack) ? ctl_waited + 1 : 0;
    ctl_pending_at1 = csr_ctl_req;
    init_at1 = tbl_init_done;
    stall_at1 = tbl_stall;
    backlog_at1 = backlog_now;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      for (int n = 1; n <= HISTORY; n++) begin
        kind_at[n] = SUR_OP_NONE;
        launched_at[n] = 0;
      end
      init_at1 = 0;
      stall_at1 = 0;
      backlog_at1 = 0;
      ctl_pending_at1 = 0;
      ctl_waited = 0;
    end else begin
      monitor();
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", cycle);
        $finish;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers: event beats, orders at c2 and control requests

  typedef struct {
    logic [255:0] beat;
    bit           last;
    bit           user;
  } beat_t;

  beat_t beats[$];
  int    gap_percent = 0;

  always @(posedge clk) begin
    time_ns <= time_ns + 64'd3;
  end

  // A beat stays offered, unchanged, until it is taken.
  bit beat_taken = 0;

  always @(posedge clk) begin
    beat_taken <= s_evt_tvalid && s_evt_tready;
  end

  always @(negedge clk) begin
    if (!s_evt_tvalid || beat_taken) begin
      s_evt_tvalid = 1'b0;
      if (beats.size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
        automatic beat_t b = beats.pop_front();
        s_evt_tvalid = 1'b1;
        s_evt_tdata = b.beat;
        s_evt_tlast = b.last;
        s_evt_tuser = b.user;
      end else begin
        s_evt_tdata = {8{$urandom}};
        s_evt_tlast = $urandom_range(0, 1);
        s_evt_tuser = $urandom_range(0, 1);
      end
    end
  end

  function automatic logic [255:0] event_beat(int kind, int session = 3);
    logic [255:0] b = {8{$urandom}};
    b[7:0] = kind;
    b[15:8] = session;
    b[31:16] = (kind == 9) ? 16'($urandom_range(0, SYMBOLS - 1)) : 16'($urandom);
    b[191:128] = {1'b0, 31'($urandom), $urandom} | 64'd1;
    b[223:192] = 32'($urandom_range(1, 1000));
    b[255:224] = $urandom | 32'd1;
    return b;
  endfunction

  task automatic send(logic [255:0] beat, bit last = 1, bit user = 0);
    beat_t b;
    b.beat = beat;
    b.last = last;
    b.user = user;
    beats.push_back(b);
  endtask

  // orders and control requests, driven on the falling edge
  typedef struct {
    logic [4:0] kind;
    logic [3:0] table_id;
  } ctl_t;

  logic [4:0] orders[$];
  bit         evt_ctl_ack_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) evt_ctl_ack_seen <= 1'b0;
    else evt_ctl_ack_seen <= evt_ctl_ack;
  end

  ctl_t       controls[$];
  int         order_gap = 0;
  int         order_percent = 0;
  int         ctl_percent = 0;

  function automatic logic [4:0] random_order_kind();
    case ($urandom_range(0, 4))
      0: return SUR_OP_NEW;
      1: return SUR_OP_CANCEL;
      2: return SUR_OP_REPLACE;
      3: return SUR_OP_BAD;
      default: return SUR_OP_NEW;
    endcase
  endfunction

  function automatic ctl_t random_control();
    ctl_t c;
    case ($urandom_range(0, 5))
      0: c.kind = SUR_OP_CTL_ORDER_READ;
      1: c.kind = SUR_OP_CTL_EXP_READ;
      2: c.kind = SUR_OP_CTL_LOCK_CLEAR;
      default: c.kind = SUR_OP_NONE;
    endcase
    c.table_id = (c.kind == SUR_OP_NONE) ? 4'($urandom_range(0, 3)) : SUR_TID_ORDER;
    return c;
  endfunction

  always @(negedge clk) begin
    ing_valid_c2 = 1'b0;
    ing_kind_c2 = 5'($urandom);
    ing_desc_c2 = {10{$urandom}};
    ing_reason_c2 = 8'($urandom);
    ing_session_c2 = 4'($urandom);
    ing_sets_c2 = SUR_SETS_W'({$urandom, $urandom});
    if (rst_n && tbl_init_done && evt_init_done) begin
      if (order_gap > 0) begin
        order_gap--;
      end else if (orders.size() > 0) begin
        ing_valid_c2 = 1'b1;
        ing_kind_c2 = orders.pop_front();
      end else if ($urandom_range(0, 99) < order_percent) begin
        ing_valid_c2 = 1'b1;
        ing_kind_c2 = random_order_kind();
        order_gap = $urandom_range(0, 1);
      end
    end

    // a request is held until its ack and drops in the cycle after it
    if (csr_ctl_req && evt_ctl_ack_seen) begin
      csr_ctl_req = 1'b0;
    end else if (!csr_ctl_req && rst_n) begin
      if (controls.size() > 0) begin
        automatic ctl_t c = controls.pop_front();
        csr_ctl_req = 1'b1;
        csr_ctl_kind = c.kind;
        csr_ctl_table = c.table_id;
      end else if ($urandom_range(0, 99) < ctl_percent) begin
        automatic ctl_t c = random_control();
        csr_ctl_req = 1'b1;
        csr_ctl_kind = c.kind;
        csr_ctl_table = c.table_id;
      end
      csr_ctl_write = $urandom_range(0, 1);
      csr_ctl_addr = 16'($urandom);
      csr_ctl_data = {SUR_CTL_DATA_W{1'b0}} | {8{$urandom}};
    end
  end


  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    while ((beats.size() > 0 || expected.size() > 0 || s_evt_tvalid || orders.size() > 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000)
      fail($sformatf("events still waiting: %0d beats, %0d operations", beats.size(), expected.size()));
    cycles(4);
  endtask

  task automatic start(int init_delay = 3);
    #0 rst_n = 1'b0;
    tbl_init_done = 1'b0;
    tbl_stall = 1'b0;
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(init_delay);
    @(negedge clk);
    tbl_init_done = 1'b1;
    cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  // each rule of the garbage check on its own, with the near miss beside it
  task automatic garbage_rules();
    logic [255:0] b;
    logic [31:0] quantities[5] = '{32'd0, 32'd1, 32'h7FFF_FFFF, 32'h8000_0000, 32'hFFFF_FFFF};
    logic [63:0] prices[6] = '{64'd0, 64'd1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000,
                               64'hFFFF_FFFF_FFFF_FFFF, 64'd10_000_000};
    int symbols[5] = '{0, SYMBOLS - 1, SYMBOLS, SYMBOLS + 1, 65535};
    for (int kind = 1; kind <= 9; kind++) begin
      send(event_beat(kind));
      send(event_beat(kind), 1, 1);
    end
    for (int kind = 0; kind < 256; kind += (kind < 12) ? 1 : 37) begin
      b = event_beat(kind);
      b[7:0] = kind;
      send(b);
    end
    for (int kind = 1; kind <= 9; kind++) begin
      b = event_beat(kind, 15);
      send(b);
      b[15:8] = 16;
      send(b);
      b[15:8] = 255;
      send(b);
      b = event_beat(kind);
      b[255:224] = 0;
      send(b);
      b[255:224] = 32'h8000_0000;
      send(b);
      // fill and reference fields do not matter to the other types
      b = event_beat(kind);
      b[191:128] = 64'h8000_0000_0000_0000;
      b[223:192] = 0;
      b[31:16] = 16'hFFFF;
      send(b);
    end
    // fill quantity and price
    foreach (quantities[n]) begin
      b = event_beat(2);
      b[223:192] = quantities[n];
      send(b);
    end
    foreach (prices[n]) begin
      b = event_beat(2);
      b[191:128] = prices[n];
      send(b);
      b = event_beat(9);
      b[191:128] = prices[n];
      send(b);
    end
    // reference price symbol against SYMBOLS, session and execution ID ignored
    foreach (symbols[n]) begin
      b = event_beat(9, 200);
      b[31:16] = symbols[n];
      b[255:224] = 0;
      send(b);
    end
    drain();
  endtask

  // packets of several beats, each one garbage operation carrying its first beat
  task automatic packets();
    for (int n = 0; n < 40; n++) begin
      int length = (n % 4) + 2;
      send(event_beat(1 + n % 9));
      for (int k = 0; k < length; k++)
        send(event_beat(1 + $urandom_range(0, 8)), k == length - 1, $urandom_range(0, 3) == 0);
      send(event_beat(4));
    end
    drain();
  endtask

  // two-operation events, with orders and commands between the halves
  task automatic pairs();
    logic [255:0] b;
    for (int n = 0; n < 60; n++) begin
      b = event_beat(4 + n % 2);
      b[63:32] = 32'hA000_0000 + n;
      b[95:64] = 32'hB000_0000 + n;
      send(b);
      if (n % 3 == 0)
        orders.push_back(SUR_OP_NEW);
      if (n % 5 == 0)
        controls.push_back('{SUR_OP_NONE, SUR_TID_ACCOUNT});
      cycles($urandom_range(0, 3));
    end
    drain();
  endtask

  // cancels, replaces and ORDER reads close the event slot four cycles later
  task automatic order_reads();
    for (int n = 0; n < 200; n++) begin
      repeat (3) send(event_beat(1 + $urandom_range(0, 8)));
      case (n % 4)
        0: orders.push_back(SUR_OP_CANCEL);
        1: orders.push_back(SUR_OP_REPLACE);
        2: controls.push_back('{SUR_OP_CTL_ORDER_READ, SUR_TID_ORDER});
        default: orders.push_back(SUR_OP_NEW);
      endcase
      if (n % 7 == 0)
        orders.push_back(SUR_OP_BAD);
      cycles($urandom_range(1, 6));
    end
    drain();
  endtask

  // a stall builds the backlog past the watermark, then the queue fills
  task automatic watermark_and_full();
    @(negedge clk);
    tbl_stall = 1'b1;
    for (int n = 0; n < 90; n++)
      send(event_beat(1 + n % 9));
    cycles(200);
    if (backlog != SUR_EVT_QUEUE + 1)
      fail($sformatf("backlog %0d with the queue full, want %0d", backlog, SUR_EVT_QUEUE + 1));
    if (!s_evt_tvalid || s_evt_tready)
      fail("a full queue still takes beats");
    if (!evt_order_hold)
      fail("no order hold with the queue full");
    @(negedge clk);
    tbl_stall = 1'b0;
    drain();
    if (evt_order_hold)
      fail("order hold after the queue drained");
  endtask

  // reset in mid-traffic, with a beat offered in the first cycle after it
  task automatic reset_in_traffic(int init_delay);
    order_percent = 30;
    ctl_percent = 10;
    for (int n = 0; n < 80; n++)
      send(event_beat(1 + n % 9));
    cycles(30 + $urandom_range(0, 20));
    #2;
    rst_n = 1'b0;
    beats.delete();
    order_percent = 0;
    ctl_percent = 0;
    tbl_init_done = (init_delay == 0);
    #1;
    if (s_evt_tready)
      fail("tready as reset asserts");
    cycles(3);
    // The driver offers the next beat, or keeps one that reset left waiting,
    // from the first cycle after reset on.
    gap_percent = 0;
    send(event_beat(1));
    send(event_beat(2));
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (!s_evt_tvalid)
      fail("no beat offered in the first cycle after reset");
    if (s_evt_tready)
      fail("tready in the first cycle after reset");
    send(event_beat(4));
    if (init_delay > 0) begin
      cycles(init_delay);
      @(negedge clk);
      tbl_init_done = 1'b1;
    end
    drain();
  endtask

  task automatic random_traffic(int count);
    gap_percent = 30;
    order_percent = 40;
    ctl_percent = 5;
    for (int n = 0; n < count; n++) begin
      int pick = $urandom_range(0, 99);
      if (pick < 85) begin
        send(event_beat(1 + $urandom_range(0, 8), $urandom_range(0, 20) == 0 ? 16 : $urandom_range(0, 15)));
      end else if (pick < 95) begin
        logic [255:0] b = {8{$urandom}};
        send(b, $urandom_range(0, 1), $urandom_range(0, 1));
      end else begin
        @(negedge clk);
        tbl_stall = !tbl_stall;
      end
      if ($urandom_range(0, 3) == 0)
        cycles($urandom_range(0, 4));
    end
    @(negedge clk);
    tbl_stall = 1'b0;
    gap_percent = 0;
    order_percent = 0;
    ctl_percent = 0;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    string scenario;
    int count;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "garbage";
    if (!$value$plusargs("count=%d", count))
      count = 5000;
    for (int n = 1; n <= HISTORY; n++) begin
      kind_at[n] = SUR_OP_NONE;
      launched_at[n] = 0;
    end

    start();
    if (scenario == "garbage") begin
      garbage_rules();
      packets();
      if (garbage_seen == 0 || packets_seen != 40)
        fail($sformatf("%0d garbage operations, %0d packets", garbage_seen, packets_seen));
    end else if (scenario == "pairs") begin
      pairs();
      if (pairs_seen != 60)
        fail($sformatf("%0d pairs", pairs_seen));
    end else if (scenario == "order_read") begin
      order_reads();
      if (blocked_by_order_read == 0)
        fail("no event was held back by an ORDER reader");
    end else if (scenario == "watermark") begin
      watermark_and_full();
      if (hold_seen == 0 || full_seen == 0)
        fail("the watermark or the full queue was never reached");
    end else if (scenario == "reset") begin
      reset_in_traffic(0);
      reset_in_traffic(5);
      random_traffic(300);
    end else if (scenario == "random") begin
      random_traffic(count);
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end

    $display("%0d event launches, %0d garbage, %0d packets, %0d pairs, %0d held by ORDER reads, %0d shared, %0d held",
             launches_seen, garbage_seen, packets_seen, pairs_seen, blocked_by_order_read, shared_seen, hold_seen);
    if (launches_seen == 0)
      fail("no event launched");
    $display("index sets checked: %0d orders, %0d events, %0d commands, %0d idle cycles", sets_orders, sets_events,
             sets_commands, sets_idle);
    if (sets_events == 0 || sets_idle == 0)
      fail("index sets never checked on an event or an idle cycle");
    if (scenario inside {"pairs", "order_read", "reset", "random"} && (sets_orders == 0 || sets_commands == 0))
      fail("index sets never checked on an order or a command");
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
