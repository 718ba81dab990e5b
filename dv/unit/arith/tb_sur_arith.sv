// Unit testbench of sur_arith against a model of the price and size checks
module tb_sur_arith;

`include "sur_defs.vh"

  localparam int SYMBOLS = 64;
  localparam int SYM_AW = $clog2(SYMBOLS);
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RING = 32;
  localparam int REC_W = SUR_SYM_REC_W;
  localparam int STATIC_W = SUR_SYM_REF_VALID;
  localparam int REFERENCE_W = REC_W - STATIC_W;

  // ---------------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        op_valid_p0 = 1'b0;
  logic [SUR_OP_W-1:0]         op_kind_p0 = '0;
  logic [SUR_DESC_KEEP_W-1:0]  op_desc_p0 = '0;
  logic [SUR_TIME_W-1:0]       op_time_p0 = '0;
  logic                        ctl_valid_p0 = 1'b0;
  logic [SUR_TID_W-1:0]        ctl_table_p0 = '0;
  logic                        ctl_write_p0 = 1'b0;
  logic [SUR_CTL_ADDR_W-1:0]   ctl_addr_p0 = '0;
  logic [SUR_CTL_DATA_W-1:0]   ctl_data_p0 = '0;
  logic [SUR_TIME_W-1:0]       csr_stale_ns = 64'd1_000_000_000;
  logic [SUR_LIM_W-1:0]        map_limits_p5 = '0;
  logic                        csr_scrub_en = 1'b0;
  wire  [SUR_NOTIONAL_W-1:0]   ari_notional_p9;
  wire  [SUR_PRICE_W-1:0]      ari_price_p9;
  wire                         ari_fail_p10;
  wire  [SUR_REASON_W-1:0]     ari_reason_p10;
  wire                         ari_dbe_p10;
  wire                         ari_init_done;
  wire                         ari_ctl_done;
  wire  [SUR_CTL_DATA_W-1:0]   ari_ctl_rdata;
  wire  [3:0]                  ari_ctl_status;
  wire                         ari_ecc_valid;
  wire                         ari_ecc_double;
  wire  [SUR_TID_W-1:0]        ari_ecc_table;
  wire  [15:0]                 ari_ecc_addr;
  wire                         ari_stall;
  wire                         ari_scrub_lap;

  sur_arith #(
    .SYMBOLS(SYMBOLS)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_p0(op_valid_p0),
    .op_kind_p0(op_kind_p0),
    .op_desc_p0(op_desc_p0),
    .op_time_p0(op_time_p0),
    .ctl_valid_p0(ctl_valid_p0),
    .ctl_table_p0(ctl_table_p0),
    .ctl_write_p0(ctl_write_p0),
    .ctl_addr_p0(ctl_addr_p0),
    .ctl_data_p0(ctl_data_p0),
    .csr_stale_ns(csr_stale_ns),
    .csr_scrub_en(csr_scrub_en),
    .map_limits_p5(map_limits_p5),
    .ari_notional_p9(ari_notional_p9),
    .ari_price_p9(ari_price_p9),
    .ari_fail_p10(ari_fail_p10),
    .ari_reason_p10(ari_reason_p10),
    .ari_dbe_p10(ari_dbe_p10),
    .ari_init_done(ari_init_done),
    .ari_ctl_done(ari_ctl_done),
    .ari_ctl_rdata(ari_ctl_rdata),
    .ari_ctl_status(ari_ctl_status),
    .ari_ecc_valid(ari_ecc_valid),
    .ari_ecc_double(ari_ecc_double),
    .ari_ecc_table(ari_ecc_table),
    .ari_ecc_addr(ari_ecc_addr),
    .ari_stall(ari_stall),
    .ari_scrub_lap(ari_scrub_lap)
  );

  // ---------------------------------------------------------------------------
  // Requests and expectations

  typedef struct {
    bit                        op;
    logic [SUR_OP_W-1:0]       kind;
    logic [7:0]                order_type;
    logic [3:0]                lot;
    logic [3:0]                tick;
    int                        symbol;
    logic [31:0]               quantity;
    logic [63:0]               price;
    bit                        reference;   // a REF_PRICE event
    bit                        ctl;
    bit                        ctl_write;
    logic [15:0]               ctl_addr;
    logic [REC_W-1:0]          ctl_record;
    logic [63:0]               max_quantity;
    logic [63:0]               max_notional;
    int                        want;        // hand-computed reason, -1 if none given
    bit                        want_values; // hand-computed price and notional given
    logic [63:0]               want_price;
    logic [63:0]               want_notional;
  } request_t;

  typedef struct {
    bit                        used;
    bit                        checked;
    logic [7:0]                reason;
    bit                        dbe;
    bit                        notional_known;
    logic [63:0]               notional;
    bit                        price_known;
    logic [63:0]               price;
    logic [SUR_LIM_W-1:0]      limits;
    bit                        ctl;
    logic [REC_W-1:0]          ctl_rdata;
    logic [3:0]                ctl_status;
  } expect_t;

  typedef struct {
    bit                        double;
    logic [15:0]               addr;
  } report_t;

  // ---------------------------------------------------------------------------
  // Model: the symbol table in launch order, and the checks as specified

  logic [REC_W-1:0] model_record [SYMBOLS];
  // per word, 0 static and 1 reference: 0 clean, 1 one bit, 2 two bits in a lane
  int               model_corrupt [SYMBOLS][2];
  report_t          reports [$];
  report_t          scrub_reports [$];
  int               reports_seen = 0;
  int               references_seen = 0;
  int               stall_seen = 0;
  expect_t          pending [RING];
  int               cycle = 0;
  int               errors = 0;
  int               reason_seen [256];
  int               notional_checks = 0;
  int               price_checks = 0;

  function automatic logic [REC_W-1:0] make_record(bit valid, logic [3:0] lot, logic [3:0] tick,
                                                   logic [15:0] collar, bit ref_valid,
                                                   logic [63:0] ref_price);
    logic [REC_W-1:0] record = '0;
    record[SUR_SYM_VALID] = valid;
    record[SUR_SYM_LOT +: 4] = lot;
    record[SUR_SYM_TICK +: 4] = tick;
    record[SUR_SYM_COLLAR +: 16] = collar;
    record[SUR_SYM_REF_VALID] = ref_valid;
    record[SUR_SYM_REF_PRICE +: 64] = ref_price;
    return record;
  endfunction

  // market bound: ref + ((ref * collar + 8191) >> 13), floor shift
  function automatic logic signed [159:0] market_bound(logic signed [159:0] ref_price,
                                                       logic signed [159:0] collar);
    logic signed [159:0] scaled;
    scaled = ref_price * collar + 160'sd8191;
    return ref_price + (scaled >>> 13);
  endfunction

  // one report per read of a word in error, double when either part failed
  function automatic void expect_reports(int symbol);
    if (model_corrupt[symbol][0] != 0 || model_corrupt[symbol][1] != 0)
      reports.push_back('{model_corrupt[symbol][0] == 2 || model_corrupt[symbol][1] == 2, symbol[15:0]});
  endfunction

  function automatic expect_t model(request_t r, logic [63:0] now, logic [63:0] stale_ns);
    expect_t e = '{default: '0};
    logic [REC_W-1:0] record = '0;
    bit read = 0;
    bit double = 0;
    bit known;
    logic signed [159:0] ref_price;
    logic signed [159:0] collar;
    logic signed [159:0] price;
    logic signed [159:0] quantity;
    logic signed [159:0] distance;
    logic signed [159:0] notional;
    logic signed [159:0] used_price;
    logic [63:0] age;

    e.used = 1;
    e.limits = '0;
    e.limits[SUR_LIM_MAX_QTY +: 32] = r.max_quantity[31:0];
    e.limits[SUR_LIM_MAX_NOTIONAL +: 64] = r.max_notional;

    if (r.op && (r.kind == SUR_OP_NEW || r.kind == SUR_OP_REPLACE)) begin
      e.checked = 1;
      known = (r.symbol < SYMBOLS);
      if (known) begin
        read = 1;
        record = model_record[r.symbol];
        double = model_corrupt[r.symbol][0] == 2 || model_corrupt[r.symbol][1] == 2;
        expect_reports(r.symbol);
      end

      ref_price = $signed(record[SUR_SYM_REF_PRICE +: 64]);
      collar = $signed({1'b0, record[SUR_SYM_COLLAR +: 16]});
      price = $signed(r.price);
      quantity = $signed(r.quantity);
      distance = price - ref_price;
      if (distance < 0)
        distance = -distance;
      age = now - record[SUR_SYM_REF_TIME +: 64];
      used_price = (r.order_type == SUR_ORD_MARKET) ? market_bound(ref_price, collar) : price;
      notional = quantity * used_price;

      if (double)
        e.reason = SUR_RSN_ECC;
      else if (!known || !record[SUR_SYM_VALID])
        e.reason = SUR_RSN_SYMBOL_UNKNOWN;
      else if (r.lot != record[SUR_SYM_LOT +: 4] || r.tick != record[SUR_SYM_TICK +: 4])
        e.reason = SUR_RSN_SYMBOL_RULE;
      else if (!record[SUR_SYM_REF_VALID] || ref_price <= 0)
        e.reason = SUR_RSN_REF_MISSING;
      else if (age > stale_ns)
        e.reason = SUR_RSN_REF_STALE;
      else if (r.order_type != SUR_ORD_MARKET && distance * 10000 > ref_price * collar)
        e.reason = SUR_RSN_COLLAR;
      else if (r.quantity > r.max_quantity[31:0])
        e.reason = SUR_RSN_QTY_LIMIT;
      else if (notional >= (160'sd1 <<< 63))
        e.reason = SUR_RSN_NOTIONAL_RANGE;
      else if (notional > $signed({96'd0, r.max_notional}))
        e.reason = SUR_RSN_NOTIONAL_LIMIT;
      e.dbe = double;

      // Out of range the notional reads as 2^63. Below -2^63 (a negative price
      // or quantity, which the sanitizer never passes) it is not defined.
      if (!double && notional >= -(160'sd1 <<< 63)) begin
        e.notional_known = 1;
        e.notional = (notional >= (160'sd1 <<< 63)) ? 64'h8000_0000_0000_0000 : notional[63:0];
      end

      // The price the notional used goes to the order record. A bound outside
      // the signed 64-bit range only meets an order that fails NOTIONAL_RANGE.
      if (!double && used_price >= -(160'sd1 <<< 63) && used_price < (160'sd1 <<< 63)) begin
        e.price_known = 1;
        e.price = used_price[63:0];
      end
    end

    if (r.ctl) begin
      e.ctl = 1;
      if (r.ctl_addr >= SYMBOLS) begin
        e.ctl_status = 4'b1000;
      end else if (!r.ctl_write) begin
        e.ctl_rdata = model_record[r.ctl_addr];
        expect_reports(r.ctl_addr);
        if (model_corrupt[r.ctl_addr][0] == 2 || model_corrupt[r.ctl_addr][1] == 2) begin
          e.ctl_status = 4'b0001;
          e.ctl_rdata = 'x;
        end else if (model_corrupt[r.ctl_addr][0] != 0 || model_corrupt[r.ctl_addr][1] != 0) begin
          e.ctl_status = 4'b0010;
        end
      end
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks, one call per falling edge before new inputs are driven

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int slot(int stage_cycle);
    return ((stage_cycle % RING) + RING) % RING;
  endfunction

  function automatic void check_outputs();
    expect_t at3 = pending[slot(cycle - 3)];
    expect_t at9 = pending[slot(cycle - 9)];
    expect_t at10 = pending[slot(cycle - 10)];

    if (ari_fail_p10 !== (at10.reason != 0) || ari_reason_p10 !== at10.reason)
      fail($sformatf("reason %02h fail %b, want %02h", ari_reason_p10, ari_fail_p10, at10.reason));
    if (ari_dbe_p10 !== at10.dbe)
      fail($sformatf("dbe %b, want %b", ari_dbe_p10, at10.dbe));
    if (at10.used && at10.checked)
      reason_seen[at10.reason]++;

    if (at9.notional_known) begin
      notional_checks++;
      if (ari_notional_p9 !== at9.notional)
        fail($sformatf("notional %h, want %h", ari_notional_p9, at9.notional));
    end

    if (at9.price_known) begin
      price_checks++;
      if (ari_price_p9 !== at9.price)
        fail($sformatf("price %h, want %h", ari_price_p9, at9.price));
    end

    if (ari_ctl_done !== at3.ctl)
      fail($sformatf("ctl_done %b, want %b", ari_ctl_done, at3.ctl));
    else if (at3.ctl) begin
      if (ari_ctl_status !== at3.ctl_status)
        fail($sformatf("ctl status %b, want %b", ari_ctl_status, at3.ctl_status));
      if (at3.ctl_status[0] == 1'b0 && ari_ctl_rdata !== {{(SUR_CTL_DATA_W - REC_W){1'b0}}, at3.ctl_rdata})
        fail($sformatf("ctl rdata %h, want %h", ari_ctl_rdata[REC_W-1:0], at3.ctl_rdata));
    end

    // reports leave in order, each a few cycles after its read
    if (ari_stall === 1'b1)
      stall_seen++;
    if (ari_ecc_valid === 1'b1) begin
      report_t want;
      reports_seen++;
      // scrub findings keep their own order among the operation reports
      if (scrub_reports.size() != 0 && ari_ecc_double === scrub_reports[0].double
          && ari_ecc_addr === scrub_reports[0].addr && ari_ecc_table === SUR_TID_SYMBOL
          && !(reports.size() != 0 && reports[0] == scrub_reports[0])) begin
        void'(scrub_reports.pop_front());
      end else if (reports.size() == 0) begin
        fail($sformatf("ecc report %b %0d with none expected", ari_ecc_double, ari_ecc_addr));
      end else begin
        want = reports.pop_front();
        if (ari_ecc_double !== want.double || ari_ecc_addr !== want.addr || ari_ecc_table !== SUR_TID_SYMBOL)
          fail($sformatf("ecc report %b %0d %0d, want %b %0d", ari_ecc_double, ari_ecc_table,
                         ari_ecc_addr, want.double, want.addr));
      end
    end else if (ari_ecc_valid !== 1'b0) begin
      fail("ecc_valid unknown");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver

  function automatic request_t idle();
    request_t r = '{default: '0};
    r.want = -1;
    r.max_quantity = 64'hFFFF_FFFF;
    r.max_notional = '1;
    return r;
  endfunction

  function automatic logic [SUR_DESC_KEEP_W-1:0] descriptor(request_t r);
    logic [SUR_DESC_KEEP_W-1:0] d = '0;
    if (r.reference) begin
      d[255:0] = {8{$urandom}};
      d[SUR_E_TYPE +: 8] = SUR_EV_REF_PRICE;
      d[SUR_E_SYMBOL +: 16] = r.symbol[15:0];
      d[SUR_E_PRICE +: 64] = r.price;
      return d;
    end
    d[SUR_D_MSG +: 8] = (r.kind == SUR_OP_CANCEL) ? SUR_MSG_CANCEL
                      : (r.kind == SUR_OP_REPLACE) ? SUR_MSG_REPLACE : SUR_MSG_NEW;
    d[SUR_D_SIDE +: 8] = SUR_SIDE_BUY;
    d[SUR_D_ORD_TYPE +: 8] = r.order_type;
    d[SUR_D_LOT_CODE +: 4] = r.lot;
    d[SUR_D_TICK_CODE +: 4] = r.tick;
    d[SUR_D_SYMBOL +: 16] = r.symbol[15:0];
    d[SUR_D_QTY +: 32] = r.quantity;
    d[SUR_D_PRICE +: 64] = r.price;
    d[SUR_D_CLORDID +: 64] = {$urandom, $urandom};
    return d;
  endfunction

  // STALE_NS as the next launch will see it
  logic [63:0] stale_setting = 64'd1_000_000_000;

  task automatic step(request_t r, logic [63:0] now);
    expect_t e;
    @(negedge clk);
    if (rst_n)
      check_outputs();
    apply_inject();
    csr_stale_ns = stale_setting;

    op_valid_p0 = r.op;
    op_kind_p0 = r.kind;
    op_desc_p0 = r.op ? descriptor(r) : {$urandom, $urandom, $urandom};
    op_time_p0 = now;
    ctl_valid_p0 = r.ctl;
    ctl_table_p0 = r.ctl ? SUR_TID_SYMBOL : 4'($urandom_range(0, 2));
    ctl_write_p0 = r.ctl_write;
    ctl_addr_p0 = r.ctl_addr;
    ctl_data_p0 = '0;
    ctl_data_p0[REC_W-1:0] = r.ctl_record;
    // bits the unit must ignore: the time field of a written record
    ctl_data_p0[SUR_SYM_REF_TIME +: 64] = {$urandom, $urandom};

    e = rst_n ? model(r, now, csr_stale_ns) : '{default: '0};
    if (r.want >= 0 && e.reason !== r.want[7:0])
      fail($sformatf("model gives %02h where the case was worked out as %02h", e.reason, r.want));
    if (r.want_values && (!e.price_known || e.price !== r.want_price || !e.notional_known
                          || e.notional !== r.want_notional))
      fail($sformatf("model gives price %0d notional %0d where the case was worked out as %0d %0d",
                     e.price, e.notional, r.want_price, r.want_notional));
    pending[slot(cycle)] = e;

    // the symbol write lands at P0, so later launches see it
    if (r.ctl && r.ctl_write && r.ctl_addr < SYMBOLS) begin
      model_record[r.ctl_addr] = r.ctl_record;
      model_record[r.ctl_addr][SUR_SYM_REF_TIME +: 64] = now;
      model_corrupt[r.ctl_addr][0] = 0;
      model_corrupt[r.ctl_addr][1] = 0;
    end

    // and so does a reference price, on the reference fields alone
    if (r.op && r.reference) begin
      references_seen++;
      model_record[r.symbol][SUR_SYM_REF_VALID] = 1'b1;
      model_record[r.symbol][SUR_SYM_REF_PRICE +: 64] = r.price;
      model_record[r.symbol][SUR_SYM_REF_TIME +: 64] = now;
      model_corrupt[r.symbol][1] = 0;
    end

    // limit record from the mapper at P5
    map_limits_p5 = pending[slot(cycle - 5)].limits;
    cycle++;
  endtask

  task automatic idle_cycles(int count);
    repeat (count) step(idle(), op_time_p0 + 64'd3);
  endtask

  task automatic write_symbol(int symbol, logic [REC_W-1:0] record, logic [63:0] now);
    request_t r = idle();
    r.ctl = 1;
    r.ctl_write = 1;
    r.ctl_addr = symbol[15:0];
    r.ctl_record = record;
    step(r, now);
  endtask

  function automatic request_t order(int symbol, logic [7:0] order_type, logic [31:0] quantity,
                                     logic [63:0] price, int want = -1);
    request_t r = idle();
    r.op = 1;
    r.kind = SUR_OP_NEW;
    r.order_type = order_type;
    r.symbol = symbol;
    r.quantity = quantity;
    r.price = price;
    r.want = want;
    if (symbol < SYMBOLS) begin
      r.lot = model_record[symbol][SUR_SYM_LOT +: 4];
      r.tick = model_record[symbol][SUR_SYM_TICK +: 4];
    end
    return r;
  endfunction

  function automatic request_t reference(int symbol, logic [63:0] price);
    request_t r = idle();
    r.op = 1;
    r.kind = SUR_OP_EV_REF_PRICE;
    r.reference = 1;
    r.symbol = symbol;
    r.price = price;
    return r;
  endfunction

  task automatic read_symbol(int symbol, logic [63:0] now);
    request_t r = idle();
    r.ctl = 1;
    r.ctl_addr = symbol[15:0];
    step(r, now);
  endtask

  // Two bits in one 64-bit lane of the stored word, or one data bit. The flip
  // is made by the next step, after the previous launch has read the table.
  int inject_symbol = -1;
  bit inject_two;
  int inject_word;

  // word 0 is the static word, 1 the reference word, -1 either
  task automatic inject(int symbol, bit two, int word = -1);
    inject_symbol = symbol;
    inject_two = two;
    inject_word = (word < 0) ? $urandom_range(0, 1) : word;
  endtask

  task automatic apply_inject();
    int lane;
    int bit_a;
    int bit_b;
    int width = (inject_word == 0) ? STATIC_W : REFERENCE_W;
    int lanes = (width + 63) / 64;
    int symbol = inject_symbol;
    inject_symbol = -1;
    if (symbol < 0 || model_corrupt[symbol][inject_word] != 0)
      return;
    lane = $urandom_range(0, lanes - 1);
    bit_a = (lane == lanes - 1) ? $urandom_range(64 * lane, width - 1) : $urandom_range(64 * lane, 64 * lane + 63);
    bit_b = inject_two ? width + 8 * lane + $urandom_range(0, 7) : -1;
    if (inject_word == 0)
      dut.u_symbol.gen_bank[0].ram.inject(symbol, bit_a, bit_b);
    else
      dut.u_reference.gen_bank[0].ram.inject(symbol, bit_a, bit_b);
    model_corrupt[symbol][inject_word] = inject_two ? 2 : 1;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios

  localparam logic [7:0] LIMIT = SUR_ORD_LIMIT;
  localparam logic [7:0] MARKET = SUR_ORD_MARKET;

  task automatic multiplier_corners();
    request_t r;
    logic [63:0] t = 64'd5_000_000;
    // ref equal to the price keeps the collar out of the way
    write_symbol(1, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd1 << 34), t);
    idle_cycles(2);
    step(order(1, LIMIT, 32'd1 << 30, 64'd1 << 34, SUR_RSN_NOTIONAL_RANGE), t + 10);
    write_symbol(2, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd1 << 33), t);
    idle_cycles(2);
    step(order(2, LIMIT, 32'd1 << 30, 64'd1 << 33, SUR_RSN_NOTIONAL_RANGE), t + 10);
    write_symbol(3, make_record(1, 4'd0, 4'd0, 16'd100, 1, (64'd1 << 33) - 1), t);
    idle_cycles(2);
    step(order(3, LIMIT, 32'd1 << 30, (64'd1 << 33) - 1, SUR_RSN_NONE), t + 10);
    write_symbol(4, make_record(1, 4'd0, 4'd0, 16'd0, 1, 64'h7FFF_FFFF_FFFF_FFFF), t);
    idle_cycles(2);
    step(order(4, LIMIT, 32'd1, 64'h7FFF_FFFF_FFFF_FFFF, SUR_RSN_NONE), t + 10);
    step(order(4, LIMIT, 32'd2, 64'h7FFF_FFFF_FFFF_FFFF, SUR_RSN_NOTIONAL_RANGE), t + 10);
    step(order(4, LIMIT, 32'h7FFF_FFFF, 64'h7FFF_FFFF_FFFF_FFFF, SUR_RSN_NOTIONAL_RANGE), t + 10);
    // negative quantities and prices reach the multiplier only in this test
    write_symbol(5, make_record(1, 4'd0, 4'd0, 16'd65535, 1, 64'd1000), t);
    idle_cycles(2);
    step(order(5, LIMIT, 32'hFFFF_FFFF, 64'd1000), t + 10);
    step(order(5, LIMIT, 32'h8000_0000, 64'd1000), t + 10);
    step(order(5, LIMIT, 32'h8000_0000, -64'sd1000), t + 10);
    step(order(5, LIMIT, 32'd7, -64'sd1000), t + 10);
    step(order(5, LIMIT, 32'hFFFF_FFFF, 64'h8000_0000_0000_0000), t + 10);
    // notional limit at its boundary
    r = order(3, LIMIT, 32'd1000, (64'd1 << 33) - 1, SUR_RSN_NONE);
    r.max_notional = 64'd1000 * ((64'd1 << 33) - 1);
    step(r, t + 10);
    r.max_notional = r.max_notional - 1;
    r.want = SUR_RSN_NOTIONAL_LIMIT;
    step(r, t + 10);
    // quantity limit at its boundary
    r = order(3, LIMIT, 32'd500, (64'd1 << 33) - 1, SUR_RSN_NONE);
    r.max_quantity = 64'd500;
    step(r, t + 10);
    r.max_quantity = 64'd499;
    r.want = SUR_RSN_QTY_LIMIT;
    step(r, t + 10);
    idle_cycles(12);
  endtask

  task automatic collar_boundaries(int rounds);
    logic [63:0] t = 64'd9_000_000;
    for (int n = 0; n < rounds; n++) begin
      logic [63:0] ref_price;
      logic [15:0] collar;
      logic [127:0] allowed;
      logic [127:0] delta;
      int symbol = 8 + (n % 8);
      case (n % 4)
        0: ref_price = 64'd1_000_000;
        1: ref_price = {2'b00, $urandom_range(1, 2**30), $urandom};
        2: ref_price = 64'($urandom_range(1, 100000));
        default: ref_price = {1'b0, $urandom, $urandom} >> $urandom_range(0, 40);
      endcase
      if (ref_price == 0)
        ref_price = 1;
      collar = (n % 4 == 0) ? 16'd50 : 16'($urandom);
      allowed = 128'(ref_price) * collar;
      delta = allowed / 10000;
      write_symbol(symbol, make_record(1, 4'd1, 4'd2, collar, 1, ref_price), t);
      idle_cycles(1);
      // both sides, exactly on the collar and one tick past it, where the prices fit
      if (128'(ref_price) + delta + 1 < 128'h8000_0000_0000_0000) begin
        step(order(symbol, LIMIT, 32'd1, ref_price + delta[63:0], SUR_RSN_NONE), t + 1);
        step(order(symbol, LIMIT, 32'd1, ref_price + delta[63:0] + 1, SUR_RSN_COLLAR), t + 1);
      end
      if (delta + 1 <= 128'(ref_price) + 128'h8000_0000_0000_0000) begin
        step(order(symbol, LIMIT, 32'd1, ref_price - delta[63:0], SUR_RSN_NONE), t + 1);
        step(order(symbol, LIMIT, 32'd1, ref_price - delta[63:0] - 1, SUR_RSN_COLLAR), t + 1);
      end
      // market orders skip the collar
      step(order(symbol, MARKET, 32'd3, 64'd0), t + 1);
    end
    // a 0.5% collar on 1.000000: 1.005000 passes, 1.005001 does not
    write_symbol(20, make_record(1, 4'd0, 4'd0, 16'd50, 1, 64'd1_000_000), t);
    step(order(20, LIMIT, 32'd1, 64'd1_005_000, SUR_RSN_NONE), t);
    step(order(20, LIMIT, 32'd1, 64'd1_005_001, SUR_RSN_COLLAR), t);
    step(order(20, LIMIT, 32'd1, 64'd995_000, SUR_RSN_NONE), t);
    step(order(20, LIMIT, 32'd1, 64'd994_999, SUR_RSN_COLLAR), t);
    idle_cycles(12);
  endtask

  task automatic stale_boundaries();
    logic [63:0] t = 64'd50_000_000_000;
    stale_setting = 64'd1_000_000_000;
    write_symbol(30, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd2_000_000), t);
    idle_cycles(1);
    step(order(30, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_NONE), t + 64'd1_000_000_000);
    step(order(30, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_REF_STALE), t + 64'd1_000_000_001);
    // time wrapped past 2^64 since the reference
    t = 64'hFFFF_FFFF_FFFF_FF00;
    write_symbol(31, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd2_000_000), t);
    idle_cycles(1);
    step(order(31, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_NONE), 64'd16);
    // a reference stamped after the order's own time is very old, modulo 2^64
    step(order(31, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_REF_STALE), t - 1);
    stale_setting = 64'hFFFF_FFFF_FFFF_FFFF;
    step(order(31, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_NONE), t - 1);
    stale_setting = 64'd0;
    step(order(31, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_NONE), t);
    step(order(31, LIMIT, 32'd10, 64'd2_000_000, SUR_RSN_REF_STALE), t + 1);
    stale_setting = 64'd1_000_000_000;
    idle_cycles(12);
  endtask

  task automatic market_bounds(int rounds);
    logic [63:0] t = 64'd70_000_000;
    for (int n = 0; n < rounds; n++) begin
      logic [63:0] ref_price;
      logic [15:0] collar;
      int symbol = 32 + (n % 8);
      case (n % 5)
        0: ref_price = 64'($urandom_range(1, 10_000_000));
        1: ref_price = {1'b0, $urandom, $urandom};
        2: ref_price = 64'h7FFF_FFFF_FFFF_FFFF - 64'($urandom_range(0, 100));
        3: ref_price = {$urandom, $urandom};
        default: ref_price = 64'd8191 * $urandom_range(0, 3);
      endcase
      collar = (n % 3 == 0) ? 16'hFFFF : 16'($urandom);
      write_symbol(symbol, make_record(1, 4'd0, 4'd0, collar, 1, ref_price), t);
      step(order(symbol, MARKET, $urandom_range(1, 1000), 64'd0), t);
      step(order(symbol, MARKET, 32'($urandom) >> 1, 64'd0), t);
      step(order(symbol, MARKET, 32'd1, 64'd0), t);
    end
    idle_cycles(12);
  endtask

  // the values an order record takes: limit price or market bound, and notional
  task automatic record_values();
    logic [63:0] t = 64'd80_000_000;
    request_t r;
    write_symbol(44, make_record(1, 4'd0, 4'd0, 16'd500, 1, 64'd100_000_000), t);
    write_symbol(45, make_record(1, 4'd0, 4'd0, 16'd500, 1, 64'd150_000_000), t);
    idle_cycles(2);
    r = order(44, LIMIT, 32'd100, 64'd100_000_000, SUR_RSN_NONE);
    r.want_values = 1;
    r.want_price = 64'd100_000_000;
    r.want_notional = 64'h2_540B_E400;
    step(r, t);
    idle_cycles(1);
    r.kind = SUR_OP_REPLACE;
    r.quantity = 32'd300;
    r.price = 64'd101_000_000;
    r.want_price = 64'd101_000_000;
    r.want_notional = 64'd30_300_000_000;
    step(r, t);
    idle_cycles(1);
    r = order(45, MARKET, 32'd100, 64'd0, SUR_RSN_NONE);
    r.want_values = 1;
    r.want_price = 64'd159_155_274;
    r.want_notional = 64'd15_915_527_400;
    step(r, t);
    idle_cycles(1);
    r.kind = SUR_OP_REPLACE;
    r.quantity = 32'd7;
    r.want_notional = 64'd1_114_086_918;
    step(r, t);
    idle_cycles(12);
  endtask

  task automatic record_checks();
    logic [63:0] t = 64'd90_000_000;
    request_t r;
    write_symbol(40, make_record(0, 4'd0, 4'd0, 16'd100, 1, 64'd100), t);
    write_symbol(41, make_record(1, 4'd2, 4'd3, 16'd100, 1, 64'd100), t);
    write_symbol(42, make_record(1, 4'd0, 4'd0, 16'd100, 0, 64'd100), t);
    step(order(40, LIMIT, 32'd1, 64'd100, SUR_RSN_SYMBOL_UNKNOWN), t);
    step(order(SYMBOLS, LIMIT, 32'd1, 64'd100, SUR_RSN_SYMBOL_UNKNOWN), t);
    step(order(16'hFFFF, LIMIT, 32'd1, 64'd100, SUR_RSN_SYMBOL_UNKNOWN), t);
    r = order(41, LIMIT, 32'd1, 64'd100, SUR_RSN_NONE);
    step(r, t);
    r.lot = 4'd1;
    r.want = SUR_RSN_SYMBOL_RULE;
    step(r, t);
    r.lot = 4'd2;
    r.tick = 4'd4;
    step(r, t);
    step(order(42, LIMIT, 32'd1, 64'd100, SUR_RSN_REF_MISSING), t);
    // replace is checked, cancel and other kinds are not
    r = order(40, LIMIT, 32'd1, 64'd100, SUR_RSN_SYMBOL_UNKNOWN);
    r.kind = SUR_OP_REPLACE;
    step(r, t);
    r.kind = SUR_OP_CANCEL;
    r.want = SUR_RSN_NONE;
    step(r, t);
    r.kind = SUR_OP_BAD;
    step(r, t);
    r.kind = SUR_OP_EV_FILL;
    step(r, t);
    // a write in the cycle before an order on the same symbol is seen by it
    write_symbol(43, make_record(1, 4'd0, 4'd0, 16'd100, 0, 64'd100), t);
    step(order(43, LIMIT, 32'd1, 64'd100, SUR_RSN_REF_MISSING), t);
    write_symbol(43, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd100), t);
    step(order(43, LIMIT, 32'd1, 64'd100, SUR_RSN_NONE), t);
    // reads and bad addresses
    r = idle();
    r.ctl = 1;
    r.ctl_addr = 16'd41;
    step(r, t);
    r.ctl_addr = 16'(SYMBOLS);
    step(r, t);
    r.ctl_write = 1;
    r.ctl_record = make_record(1, 4'd0, 4'd0, 16'd1, 1, 64'd1);
    step(r, t);
    idle_cycles(12);
  endtask

  task automatic ecc_errors();
    logic [63:0] t = 64'd95_000_000;
    request_t r;
    for (int n = 0; n < 24; n++) begin
      int symbol = 48 + (n % 8);
      write_symbol(symbol, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd5000), t);
      idle_cycles(2);
      inject(symbol, n % 2 == 1);
      step(order(symbol, LIMIT, 32'd2, 64'd5000, (n % 2 == 1) ? SUR_RSN_ECC : SUR_RSN_NONE), t);
      step(order(symbol, MARKET, 32'd2, 64'd0, (n % 2 == 1) ? SUR_RSN_ECC : SUR_RSN_NONE), t);
      r = idle();
      r.ctl = 1;
      r.ctl_addr = symbol[15:0];
      step(r, t);
      // the cancel reads nothing, so it sees no error
      r = order(symbol, LIMIT, 32'd2, 64'd5000, SUR_RSN_NONE);
      r.kind = SUR_OP_CANCEL;
      step(r, t);
    end
    idle_cycles(12);
  endtask

  task automatic reference_prices();
    logic [63:0] t = 64'd120_000_000;
    request_t r;
    int stall_before;
    // a reference in the cycle before an order is seen by it
    write_symbol(56, make_record(1, 4'd0, 4'd0, 16'd100, 0, 64'd0), t);
    idle_cycles(2);
    step(order(56, LIMIT, 32'd1, 64'd1_000_000, SUR_RSN_REF_MISSING), t);
    step(reference(56, 64'd1_000_000), t + 5);
    step(order(56, LIMIT, 32'd1, 64'd1_000_000, SUR_RSN_NONE), t + 6);
    step(reference(56, 64'd2_000_000), t + 7);
    step(order(56, LIMIT, 32'd1, 64'd1_000_000, SUR_RSN_COLLAR), t + 8);
    step(order(56, MARKET, 32'd10, 64'd0, SUR_RSN_NONE), t + 9);
    // a table read in the next cycle returns the merged record
    read_symbol(56, t + 10);
    step(reference(56, 64'd3_000_000), t + 11);
    read_symbol(56, t + 12);
    idle_cycles(2);
    // a reference refreshes a stale one
    stale_setting = 64'd1000;
    write_symbol(57, make_record(1, 4'd1, 4'd1, 16'd100, 1, 64'd500_000), t);
    idle_cycles(1);
    step(order(57, LIMIT, 32'd1, 64'd500_000, SUR_RSN_REF_STALE), t + 2000);
    step(reference(57, 64'd500_000), t + 2000);
    step(order(57, LIMIT, 32'd1, 64'd500_000, SUR_RSN_NONE), t + 2001);
    step(order(57, LIMIT, 32'd1, 64'd500_000, SUR_RSN_NONE), t + 3000);
    step(order(57, LIMIT, 32'd1, 64'd500_000, SUR_RSN_REF_STALE), t + 3001);
    stale_setting = 64'd1_000_000_000;
    // a reference on an invalid symbol is kept, and the symbol stays unknown
    write_symbol(58, make_record(0, 4'd0, 4'd0, 16'd100, 0, 64'd0), t);
    step(reference(58, 64'd7_000_000), t + 1);
    step(order(58, LIMIT, 32'd1, 64'd7_000_000, SUR_RSN_SYMBOL_UNKNOWN), t + 2);
    read_symbol(58, t + 3);
    // a symbol write replaces the reference, with its own time
    write_symbol(58, make_record(1, 4'd0, 4'd0, 16'd100, 0, 64'd7_000_000), t + 4);
    step(order(58, LIMIT, 32'd1, 64'd7_000_000, SUR_RSN_REF_MISSING), t + 5);
    step(reference(58, 64'd7_000_000), t + 6);
    read_symbol(58, t + 7);
    // errors in the reference word, repaired by the next reference
    write_symbol(59, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd900), t);
    idle_cycles(2);
    inject(59, 1, 1);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_ECC), t);
    read_symbol(59, t);
    step(reference(59, 64'd900), t);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_NONE), t + 1);
    inject(59, 0, 1);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_NONE), t + 1);
    // errors in both words: one report for each read
    inject(59, 0, 0);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_NONE), t + 1);
    read_symbol(59, t + 1);
    inject(59, 1, 0);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_NONE), t + 1);
    step(reference(59, 64'd900), t + 2);
    inject(59, 1, 1);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_ECC), t + 3);
    read_symbol(59, t + 3);
    write_symbol(59, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd900), t + 4);
    step(order(59, LIMIT, 32'd1, 64'd900, SUR_RSN_NONE), t + 5);
    // back-to-back reads with both words failing never stall
    stall_before = stall_seen;
    for (int n = 0; n < 4; n++) begin
      inject(60 + n, 0, 0);
      idle_cycles(1);
      inject(60 + n, 0, 1);
      idle_cycles(1);
    end
    for (int n = 0; n < 4; n++) begin
      r = order(60 + n, LIMIT, 32'd1, 64'd1, -1);
      step(r, t);
      read_symbol(60 + n, t);
    end
    idle_cycles(30);
    if (stall_seen != stall_before)
      fail("reads of words failing in both parts raised the stall");
  endtask

  task automatic random_traffic(int operations);
    logic [63:0] t = 64'd100_000_000;
    for (int symbol = 0; symbol < SYMBOLS; symbol++)
      write_symbol(symbol, make_record($urandom_range(0, 9) != 0, 4'($urandom_range(0, 3)),
                                       4'($urandom_range(0, 4)), 16'($urandom_range(0, 2000)),
                                       $urandom_range(0, 9) != 0,
                                       64'($urandom_range(1, 200)) * 64'd10_000), t);
    for (int n = 0; n < operations; n++) begin
      request_t r = idle();
      int pick = $urandom_range(0, 99);
      t = t + 64'($urandom_range(0, 2_000_000));
      if ($urandom_range(0, 199) == 0)
        t = t + 64'h8000_0000_0000_0000;
      if ($urandom_range(0, 99) == 0)
        stale_setting = ($urandom_range(0, 1) == 1) ? 64'($urandom_range(0, 200_000_000))
                                                   : 64'd1_000_000_000;
      if (pick < 60) begin
        int symbol = ($urandom_range(0, 19) == 0) ? $urandom_range(SYMBOLS, 65535)
                                                 : $urandom_range(0, SYMBOLS - 1);
        logic [63:0] ref_price = (symbol < SYMBOLS) ? model_record[symbol][SUR_SYM_REF_PRICE +: 64] : 64'd1000;
        logic [7:0] order_type = ($urandom_range(0, 3) == 0) ? MARKET : LIMIT;
        logic [63:0] price;
        case ($urandom_range(0, 5))
          0: price = {$urandom, $urandom};
          1: price = ref_price + 64'($urandom_range(0, 20_000));
          2: price = ref_price - 64'($urandom_range(0, 20_000));
          default: price = ref_price + 64'($urandom_range(0, 400)) - 64'd200;
        endcase
        r = order(symbol, order_type, 32'd1, (order_type == MARKET) ? 64'd0 : price);
        case ($urandom_range(0, 4))
          0: r.quantity = $urandom;
          1: r.quantity = $urandom >> $urandom_range(0, 31);
          default: r.quantity = $urandom_range(1, 100_000);
        endcase
        if ($urandom_range(0, 9) == 0)
          r.lot = 4'($urandom);
        if ($urandom_range(0, 9) == 0)
          r.tick = 4'($urandom);
        case ($urandom_range(0, 3))
          0: r.kind = SUR_OP_REPLACE;
          1: r.kind = ($urandom_range(0, 3) == 0) ? SUR_OP_CANCEL : SUR_OP_NEW;
          default: r.kind = SUR_OP_NEW;
        endcase
        r.max_quantity = ($urandom_range(0, 4) == 0) ? 64'($urandom_range(0, 100_000)) : 64'hFFFF_FFFF;
        r.max_notional = ($urandom_range(0, 3) == 0) ? {32'd0, $urandom} << $urandom_range(0, 32) : '1;
      end else if (pick < 75) begin
        int symbol = $urandom_range(0, SYMBOLS - 1);
        r.ctl = 1;
        r.ctl_write = 1;
        r.ctl_addr = ($urandom_range(0, 19) == 0) ? 16'($urandom_range(SYMBOLS, 65535)) : symbol[15:0];
        r.ctl_record = make_record($urandom_range(0, 9) != 0, 4'($urandom_range(0, 3)),
                                   4'($urandom_range(0, 4)), 16'($urandom),
                                   $urandom_range(0, 9) != 0,
                                   ($urandom_range(0, 9) == 0) ? {$urandom, $urandom}
                                                               : 64'($urandom_range(1, 200)) * 64'd10_000);
        // a single-stage control operation may share its slot with an event
        if ($urandom_range(0, 1) == 1) begin
          r.op = 1;
          r.kind = SUR_OP_EV_ACK;
        end
      end else if (pick < 82) begin
        r.ctl = 1;
        r.ctl_addr = 16'($urandom_range(0, SYMBOLS - 1));
      end else if (pick < 85) begin
        inject($urandom_range(0, SYMBOLS - 1), $urandom_range(0, 2) == 0);
      end else if (pick < 93) begin
        r = reference($urandom_range(0, SYMBOLS - 1), 64'($urandom_range(1, 200)) * 64'd10_000);
      end
      step(r, t);
    end
    idle_cycles(12);
  endtask


  // ---------------------------------------------------------------------------
  // Scrub, with the record tables' scrub outputs driven from here: findings
  // of one word from either part or both, held back while the report queue
  // says so, and laps

  int   scrub_percent = 0;
  int   lap_percent = 0;
  bit   scrub_forced = 0;
  logic stub_static_valid = 0;
  logic stub_static_double = 0;
  logic [SYM_AW-1:0] stub_static_addr = '0;
  logic stub_reference_valid = 0;
  logic stub_reference_double = 0;
  logic [SYM_AW-1:0] stub_reference_addr = '0;
  logic [1:0] stub_laps = '0;
  bit   static_lap_once = 0;
  logic [1:0] laps_seen = '0;
  logic laps_expected = 1'b0;
  int   unit_laps = 0;
  int   hold_cycles = 0;

  task automatic force_scrub();
    force dut.static_scrub_err_valid = stub_static_valid;
    force dut.static_scrub_err_double = stub_static_double;
    force dut.static_scrub_err_addr = stub_static_addr;
    force dut.reference_scrub_err_valid = stub_reference_valid;
    force dut.reference_scrub_err_double = stub_reference_double;
    force dut.reference_scrub_err_addr = stub_reference_addr;
    force dut.static_scrub_lap = stub_laps[0];
    force dut.reference_scrub_lap = stub_laps[1];
    // the tables' own walks would correct the words that the operations are
    // meant to find in error
    force dut.u_symbol.scrub_en = 1'b0;
    force dut.u_reference.scrub_en = 1'b0;
    scrub_forced = 1;
  endtask

  task automatic release_scrub();
    scrub_forced = 0;
    release dut.static_scrub_err_valid;
    release dut.static_scrub_err_double;
    release dut.static_scrub_err_addr;
    release dut.reference_scrub_err_valid;
    release dut.reference_scrub_err_double;
    release dut.reference_scrub_err_addr;
    release dut.static_scrub_lap;
    release dut.reference_scrub_lap;
    release dut.u_symbol.scrub_en;
    release dut.u_reference.scrub_en;
  endtask

  // A table sees the hold from the queue's register and stops reporting in
  // the next cycle, which the stub does as well.
  always @(posedge clk) begin
    stub_static_valid <= 1'b0;
    stub_reference_valid <= 1'b0;
    stub_laps <= '0;
    if (rst_n && scrub_forced) begin
      if (dut.scrub_hold !== 1'b1) begin
        // both parts show the word's address, and a part without a
        // finding shows a clear double flag
        if ($urandom_range(0, 99) < scrub_percent) begin
          automatic logic [SYM_AW-1:0] where = SYM_AW'($urandom_range(0, SYMBOLS - 1));
          automatic logic [1:0] parts = 2'($urandom_range(1, 3));
          automatic logic [1:0] two = parts & 2'($urandom);
          stub_static_valid <= parts[0];
          stub_static_double <= two[0];
          stub_static_addr <= where;
          stub_reference_valid <= parts[1];
          stub_reference_double <= two[1];
          stub_reference_addr <= where;
          scrub_reports.push_back('{|two, 16'(where)});
        end
      end
      stub_laps <= {$urandom_range(0, 99) < lap_percent, ($urandom_range(0, 99) < lap_percent) || static_lap_once};
      static_lap_once = 0;
    end
  end

  always @(negedge clk) begin
    if (rst_n && scrub_forced) begin
      logic [1:0] seen_next;
      seen_next = laps_seen | stub_laps;
      laps_seen <= (&seen_next) ? 2'b00 : seen_next;
      if (ari_scrub_lap !== laps_expected)
        fail($sformatf("ari_scrub_lap %b, want %b", ari_scrub_lap, laps_expected));
      unit_laps += ari_scrub_lap;
      laps_expected <= &seen_next;
      hold_cycles += (dut.scrub_hold === 1'b1);
    end
  end

  task automatic scrub_findings(int operations);
    csr_scrub_en = 1'b1;
    force_scrub();
    idle_cycles(2);

    // a finding in every cycle beside back-to-back reads of words in error
    for (int n = 0; n < 4; n++) begin
      inject(8 + n, n % 2 == 1, 0);
      idle_cycles(1);
      inject(8 + n, n / 2 == 1, 1);
      idle_cycles(1);
    end
    scrub_percent = 100;
    for (int n = 0; n < 40; n++)
      if (ari_stall === 1'b1)
        idle_cycles(1);
      else
        read_symbol(8 + n % 4, op_time_p0 + 64'd3);
    scrub_percent = 0;
    idle_cycles(40);
    if (hold_cycles == 0)
      fail("scrub findings beside reads never raised the hold");
    for (int n = 0; n < 4; n++)
      write_symbol(8 + n, '0, op_time_p0 + 64'd3);

    // laps of one table only, then of both
    lap_percent = 0;
    static_lap_once = 1;
    idle_cycles(20);
    if (unit_laps != 0)
      fail("ari_scrub_lap pulsed with one table lapped");

    // scrub findings among the operation findings of random traffic
    scrub_percent = 10;
    lap_percent = 5;
    random_traffic(operations);
    scrub_percent = 0;
    lap_percent = 0;
    idle_cycles(60);
    $display("scrub: %0d unit laps, hold for %0d cycles", unit_laps, hold_cycles);
    if (unit_laps == 0)
      fail("ari_scrub_lap never pulsed");
    if (scrub_reports.size() != 0)
      fail($sformatf("%0d scrub reports never came", scrub_reports.size()));
    release_scrub();
    csr_scrub_en = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Words failing in one part or both, met by orders, table reads and one walk

  // faults of symbols 8 to 15, static part then reference part: 1 one bit, 2 two bits
  localparam int PART_FAULTS [8][2] = '{'{1, 1}, '{2, 2}, '{1, 2}, '{2, 1}, '{1, 0}, '{0, 1}, '{2, 0}, '{0, 2}};

  task automatic read_faulty_words(logic [63:0] now);
    for (int round = 0; round < 4; round++)
      for (int n = 0; n < 8; n++) begin
        step(order(8 + n, (round % 2 == 1) ? MARKET : LIMIT, 32'd2, (round % 2 == 1) ? 64'd0 : 64'd5000), now);
        read_symbol(8 + n, now);
      end
    idle_cycles(20);
  endtask

  task automatic part_errors();
    logic [63:0] t = 64'd130_000_000;
    int stall_before;
    int laps = 0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++)
      write_symbol(symbol, make_record(1, 4'd0, 4'd0, 16'd100, 1, 64'd5000), t);
    idle_cycles(2);
    for (int n = 0; n < 8; n++)
      for (int word = 0; word < 2; word++)
        if (PART_FAULTS[n][word] != 0) begin
          inject(8 + n, PART_FAULTS[n][word] == 2, word);
          idle_cycles(1);
        end

    stall_before = stall_seen;
    read_faulty_words(t);
    if (stall_seen != stall_before)
      fail("reads of words failing in both parts raised the stall");

    // One lap of the walks. Reference prices to clean symbols keep the
    // reference table busy in cycles in which the static table is free.
    for (int n = 0; n < 8; n++)
      if (PART_FAULTS[n][0] != 0 || PART_FAULTS[n][1] != 0)
        scrub_reports.push_back('{PART_FAULTS[n][0] == 2 || PART_FAULTS[n][1] == 2, 16'(8 + n)});
    csr_scrub_en = 1'b1;
    for (int n = 0; n < 4000 && laps == 0; n++) begin
      case (n % 3)
        0: step(reference(32 + n % 32, 64'd5000), t);
        1: step(order(40 + n % 16, LIMIT, 32'd1, 64'd5000, SUR_RSN_NONE), t);
        default: idle_cycles(1);
      endcase
      laps += (ari_scrub_lap === 1'b1);
    end
    csr_scrub_en = 1'b0;
    idle_cycles(20);
    if (laps == 0)
      fail("the walks never ended a lap");
    if (scrub_reports.size() != 0)
      fail($sformatf("%0d scrub reports never came", scrub_reports.size()));

    // Single-bit words were written back. Every part of a double-bit word
    // keeps its fault, also a single part beside a double one.
    for (int n = 0; n < 8; n++) begin
      automatic bit word_double = PART_FAULTS[n][0] == 2 || PART_FAULTS[n][1] == 2;
      for (int word = 0; word < 2; word++) begin
        automatic int want = word_double ? PART_FAULTS[n][word] : 0;
        logic [REFERENCE_W-1:0] data;
        logic single, double;
        if (word == 0)
          dut.u_symbol.peek(8 + n, data[STATIC_W-1:0], single, double);
        else
          dut.u_reference.peek(8 + n, data, single, double);
        if ({double, single} != 2'(want))
          fail($sformatf("symbol %0d part %0d reads single %b double %b after the walk, want fault %0d",
                         8 + n, word, single, double, want));
      end
    end
    for (int n = 0; n < 8; n++)
      if (PART_FAULTS[n][0] != 2 && PART_FAULTS[n][1] != 2) begin
        model_corrupt[8 + n][0] = 0;
        model_corrupt[8 + n][1] = 0;
      end
    read_faulty_words(t + 1);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    string scenario;
    int operations;
    if (!$value$plusargs("scenario=%s", scenario))
      scenario = "corners";
    if (!$value$plusargs("operations=%d", operations))
      operations = 20000;
    for (int n = 0; n < RING; n++)
      pending[n] = '{default: '0};
    for (int n = 0; n < SYMBOLS; n++) begin
      model_record[n] = '0;
      model_corrupt[n][0] = 0;
      model_corrupt[n][1] = 0;
    end

    idle_cycles(4);
    rst_n = 1'b1;
    while (!ari_init_done)
      idle_cycles(1);
    idle_cycles(2);

    if (scenario == "corners") begin
      multiplier_corners();
      collar_boundaries(200);
      stale_boundaries();
      market_bounds(300);
      record_values();
      record_checks();
      ecc_errors();
      reference_prices();
    end else if (scenario == "random") begin
      random_traffic(operations);
    end else if (scenario == "scrub") begin
      scrub_findings(operations);
    end else if (scenario == "parts") begin
      part_errors();
    end else begin
      fail($sformatf("unknown scenario %s", scenario));
    end

    if (reports.size() != 0)
      fail($sformatf("%0d ECC reports never came", reports.size()));
    $display("checked %0d notionals, %0d prices, %0d ECC reports, %0d reference prices; reasons seen:",
             notional_checks, price_checks, reports_seen, references_seen);
    for (int n = 0; n < 256; n++)
      if (reason_seen[n] != 0)
        $display("  %02h: %0d", n, reason_seen[n]);
    if (errors == 0)
      $display("TEST PASSED");
    else
      $error("%0d mismatches", errors);
    $finish;
  end

endmodule
