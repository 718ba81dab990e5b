// Sanitizer unit test: random and directed packets against a model of the ingress rules
module tb_sur_ing;

`include "sur_defs.vh"

  import "DPI-C" function int unsigned sur_crc32_bytes(input bit [511:0] data, input int len);

  localparam int CYCLE_LIMIT = 2_000_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              s_ord_tvalid;
  logic                              s_ord_tready;
  logic [255:0]                      s_ord_tdata;
  logic                              s_ord_tlast;
  logic [4:0]                        s_ord_tuser;
  logic                              evt_order_hold;
  logic                              vdt_credit_ok;
  logic                              csr_seq_we;
  logic [SUR_SESSION_W-1:0]          csr_seq_session;
  logic [SUR_SEQ_W-1:0]              csr_seq_value;
  logic                              ing_valid_c2;
  logic [SUR_OP_W-1:0]               ing_kind_c2;
  logic [SUR_REASON_W-1:0]           ing_reason_c2;
  logic [SUR_SESSION_W-1:0]          ing_session_c2;
  logic [SUR_DESC_KEEP_W-1:0]        ing_desc_c2;
  logic [SUR_SETS_W-1:0]             ing_sets_c2;
  logic                              ing_busy;
  logic [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;

  sur_ing dut (
    .clk            (clk),
    .rst_n          (rst_n),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [255:0] data;
    logic         last;
    logic [4:0]   user;
  } beat_t;

  typedef enum int {
    PK_GOOD, PK_FIELD, PK_SEQUENCE, PK_CRC, PK_TUSER, PK_MISMATCH, PK_TRUNCATED,
    PK_TOO_LONG, PK_GARBAGE
  } packet_class_t;

  beat_t           stimulus[$];
  logic [31:0]     planned_seq[SUR_SESSIONS];
  int unsigned     cycle;
  int unsigned     packets_sent;
  int unsigned     packets_checked;
  int unsigned     errors;
  int unsigned     reason_seen[256];
  int unsigned     kind_seen[32];
  int unsigned     side_passed[4];

  // flow control and software writes, set per phase
  int unsigned     gap_percent;
  int unsigned     hold_percent;
  int unsigned     credit_percent;
  int unsigned     csr_percent;
  bit              csr_on_check;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic bit [511:0] seal(bit [511:0] desc);
    bit [31:0] crc;
    crc = sur_crc32_bytes(desc, SUR_D_CRC_BYTES);
    desc[SUR_D_CRC +: 32] = crc;
    return desc;
  endfunction

  function automatic longint unsigned lot_size(int code);
    case (code)
      0: return 1;
      1: return 10;
      2: return 100;
      default: return 1000;
    endcase
  endfunction

  function automatic longint unsigned tick_size(int code);
    case (code)
      0: return 1;
      1: return 100;
      2: return 10_000;
      3: return 50_000;
      default: return 100_000;
    endcase
  endfunction

  function automatic bit [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  // a descriptor that passes every field check
  function automatic bit [511:0] good_fields(int session);
    bit [511:0] desc;
    int         msg;
    int         order_type;
    int         lot;
    int         tick;
    longint     multiplier;
    longint     price;

    desc = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    msg        = $urandom_range(1, 3);
    order_type = $urandom_range(1, 2);
    lot        = $urandom_range(0, 3);
    tick       = $urandom_range(0, 4);
    desc[SUR_D_MSG +: 8]        = msg[7:0];
    desc[SUR_D_SIDE +: 8]       = 8'($urandom_range(1, 3));
    desc[SUR_D_ORD_TYPE +: 8]   = order_type[7:0];
    desc[SUR_D_LOT_CODE +: 4]   = lot[3:0];
    desc[SUR_D_TICK_CODE +: 4]  = tick[3:0];
    desc[SUR_D_SEQ +: 32]       = planned_seq[session];
    multiplier = longint'($urandom_range(1, 1000));
    if ($urandom_range(0, 3) == 0)
      multiplier = longint'($urandom) % (longint'(32'h7FFF_FFFF) / longint'(lot_size(lot))) + 1;
    desc[SUR_D_QTY +: 32] = 32'(multiplier * longint'(lot_size(lot)));
    if (order_type == 1) begin
      multiplier = longint'($urandom_range(1, 100000));
      if ($urandom_range(0, 3) == 0)
        multiplier = longint'({$urandom, $urandom} >> 20) + 1;
      price = multiplier * longint'(tick_size(tick));
    end else begin
      price = 0;
    end
    desc[SUR_D_PRICE +: 64] = price;
    return desc;
  endfunction

  // break one field, or two, for the field checks
  function automatic bit [511:0] break_field(bit [511:0] desc);
    int picks;
    picks = $urandom_range(1, 2);
    repeat (picks) begin
      case ($urandom_range(0, 15))
        0:  desc[SUR_D_MSG +: 8] = ($urandom_range(0, 1) == 0) ? 8'd0 : 8'($urandom_range(4, 255));
        1:  desc[SUR_D_SIDE +: 8] = ($urandom_range(0, 1) == 0) ? 8'd0 : 8'($urandom_range(4, 255));
        2:  desc[SUR_D_ORD_TYPE +: 8] = ($urandom_range(0, 1) == 0) ? 8'd0 : 8'($urandom_range(3, 255));
        3:  desc[SUR_D_QTY +: 32] = 32'd0;
        4:  desc[SUR_D_QTY +: 32] = desc[SUR_D_QTY +: 32] | 32'h8000_0000;
        5:  desc[SUR_D_LOT_CODE +: 4] = 4'($urandom_range(4, 15));
        6:  desc[SUR_D_QTY +: 32] = desc[SUR_D_QTY +: 32] + 32'($urandom_range(1, 999));
        7:  desc[SUR_D_TICK_CODE +: 4] = 4'($urandom_range(5, 15));
        8:  desc[SUR_D_PRICE +: 64] = desc[SUR_D_PRICE +: 64] + 64'($urandom_range(1, 99_999));
        9:  desc[SUR_D_PRICE +: 64] = -desc[SUR_D_PRICE +: 64];
        10: desc[SUR_D_PRICE +: 64] = 64'd0;
        11: desc[SUR_D_PRICE +: 64] = random64();
        12: desc[SUR_D_QTY +: 32] = $urandom;
        // keep the power-of-two part, miss only the power-of-five part
        13: desc[SUR_D_QTY +: 32] = desc[SUR_D_QTY +: 32] +
                                    32'(lot_size(desc[SUR_D_LOT_CODE +: 4]) / 5 * $urandom_range(1, 4));
        14: desc[SUR_D_PRICE +: 64] = desc[SUR_D_PRICE +: 64] +
                                      64'(tick_size(desc[SUR_D_TICK_CODE +: 4]) / 5 * $urandom_range(1, 4));
        default: begin
          desc[SUR_D_ORD_TYPE +: 8] = SUR_ORD_MARKET;
          desc[SUR_D_PRICE +: 64]   = 64'($urandom_range(1, 1000)) * 64'd100_000;
        end
      endcase
    end
    return desc;
  endfunction

  task automatic queue_packet(bit [511:0] desc, int session, int beats, bit error_1, bit error_2,
                              int session_2);
    beat_t beat;
    for (int index = 0; index < beats; index++) begin
      beat.data = (index < 2) ? desc[256*index +: 256] : {$urandom, $urandom, $urandom, $urandom,
                                                          $urandom, $urandom, $urandom, $urandom};
      beat.last = (index == beats - 1);
      beat.user = {(index == 0) ? error_1 : (index == 1) ? error_2 : 1'($urandom_range(0, 1)),
                   (index == 0) ? 4'(session) : 4'(session_2)};
      stimulus.push_back(beat);
    end
    packets_sent++;
  endtask

  task automatic queue_random_packet(packet_class_t kind);
    bit [511:0] desc;
    int         session;
    int         beats;
    session = $urandom_range(0, SUR_SESSIONS - 1);
    desc    = good_fields(session);
    case (kind)
      PK_GOOD: begin
        planned_seq[session]++;
        queue_packet(seal(desc), session, 2, 0, 0, session);
      end
      PK_FIELD: begin
        planned_seq[session]++;
        queue_packet(seal(break_field(desc)), session, 2, 0, 0, session);
      end
      PK_SEQUENCE: begin
        desc[SUR_D_SEQ +: 32] = planned_seq[session] + 32'($urandom_range(1, 5)) *
                                (($urandom_range(0, 1) == 0) ? 32'd1 : -32'd1);
        queue_packet(seal(desc), session, 2, 0, 0, session);
      end
      PK_CRC: begin
        desc = seal(desc);
        desc[$urandom_range(0, 8 * (SUR_D_CRC_BYTES + 4) - 1)] ^= 1'b1;
        queue_packet(desc, session, 2, 0, 0, session);
      end
      PK_TUSER: begin
        if ($urandom_range(0, 1) == 0)
          queue_packet(seal(desc), session, 2, 1, 0, session);
        else
          queue_packet(seal(desc), session, 2, 0, 1, session);
      end
      PK_MISMATCH: begin
        queue_packet(seal(desc), session, 2, 0, 0, (session + $urandom_range(1, 15)) % 16);
      end
      PK_TRUNCATED: begin
        queue_packet(seal(desc), session, 1, $urandom_range(0, 1), 0, session);
        // a valid descriptor follows at once
        if ($urandom_range(0, 1) == 0)
          queue_random_packet(PK_GOOD);
      end
      PK_TOO_LONG: begin
        queue_packet(seal(desc), session, $urandom_range(3, 6), $urandom_range(0, 1),
                     $urandom_range(0, 1), session);
      end
      default: begin
        for (int index = 0; index < 16; index++)
          desc[32*index +: 32] = $urandom;
        if ($urandom_range(0, 1) == 0)
          desc = seal(desc);
        beats = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 2;
        queue_packet(desc, session, beats, $urandom_range(0, 7) == 0, $urandom_range(0, 7) == 0,
                     ($urandom_range(0, 7) == 0) ? $urandom_range(0, 15) : session);
      end
    endcase
  endtask

  function automatic packet_class_t pick_class();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < 45) return PK_GOOD;
    if (roll < 65) return PK_FIELD;
    if (roll < 70) return PK_SEQUENCE;
    if (roll < 75) return PK_CRC;
    if (roll < 79) return PK_TUSER;
    if (roll < 82) return PK_MISMATCH;
    if (roll < 88) return PK_TRUNCATED;
    if (roll < 92) return PK_TOO_LONG;
    return PK_GARBAGE;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the sanitizer
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned                cycle;
    logic [SUR_OP_W-1:0]        kind;
    logic [SUR_REASON_W-1:0]    reason;
    logic [SUR_SESSION_W-1:0]   session;
    logic [SUR_DESC_KEEP_W-1:0] desc;
    logic [SUR_SETS_W-1:0]      sets;
  } verdict_t;

  logic [31:0] model_seq[SUR_SESSIONS];
  beat_t       partial[$];
  beat_t       finished[$];
  bit          finished_valid;
  verdict_t    expected[$];

  `include "sur_hash_ref.svh"

  function automatic logic [SUR_SETS_W-1:0] order_sets(logic [SUR_SESSION_W-1:0] session,
                                                       logic [SUR_DESC_KEEP_W-1:0] desc);
    return order_sets_ref(session, desc[SUR_D_CLORDID+:SUR_CLORDID_W], desc[SUR_D_ORIG_ID+:SUR_CLORDID_W]);
  endfunction

  function automatic void check_hash_example();
    if (!index_example_ok(SUR_INDEX_SET_W))
      fail("the hash of the specification's example key is off");
  endfunction

  function automatic verdict_t judge(beat_t beats[$]);
    verdict_t    verdict;
    bit [511:0]  desc;
    int          session;
    bit          user_error;
    bit [31:0]   crc;
    int          msg;
    int          side;
    int          order_type;
    int          lot;
    int          tick;
    longint unsigned qty;
    longint      price;
    bit          entry;

    desc = '0;
    desc[255:0] = beats[0].data;
    if (beats.size() > 1)
      desc[511:256] = beats[1].data;
    session = beats[0].user[3:0];
    verdict.session = session[3:0];
    verdict.desc    = (beats.size() > 1) ? desc[SUR_DESC_KEEP_W-1:0] : {64'd0, beats[0].data};
    verdict.reason  = SUR_RSN_NONE;
    verdict.sets    = order_sets(verdict.session, verdict.desc);

    user_error = 0;
    foreach (beats[index])
      if (index < 2 && beats[index].user[4])
        user_error = 1;
    if (beats.size() > 1 && beats[1].user[3:0] != beats[0].user[3:0])
      user_error = 1;
    crc = sur_crc32_bytes(desc, SUR_D_CRC_BYTES);

    msg        = desc[SUR_D_MSG +: 8];
    side       = desc[SUR_D_SIDE +: 8];
    order_type = desc[SUR_D_ORD_TYPE +: 8];
    lot        = desc[SUR_D_LOT_CODE +: 4];
    tick       = desc[SUR_D_TICK_CODE +: 4];
    qty        = desc[SUR_D_QTY +: 32];
    price      = desc[SUR_D_PRICE +: 64];
    entry      = (msg == 1 || msg == 3);

    if (beats.size() == 1)
      verdict.reason = SUR_RSN_TRUNCATED;
    else if (beats.size() > 2)
      verdict.reason = SUR_RSN_TOO_LONG;
    else if (user_error)
      verdict.reason = SUR_RSN_TUSER_ERROR;
    else if (crc != desc[SUR_D_CRC +: 32])
      verdict.reason = SUR_RSN_CRC;
    else if (desc[SUR_D_SEQ +: 32] != model_seq[session])
      verdict.reason = SUR_RSN_SEQUENCE;
    else begin
      model_seq[session]++;
      if (msg < 1 || msg > 3)
        verdict.reason = SUR_RSN_MSG_TYPE;
      else if (side < 1 || side > 3)
        verdict.reason = SUR_RSN_SIDE;
      else if (entry && order_type != 1 && order_type != 2)
        verdict.reason = SUR_RSN_ORDER_TYPE;
      else if (entry && qty == 0)
        verdict.reason = SUR_RSN_QTY_ZERO;
      else if (entry && qty >= 64'h8000_0000)
        verdict.reason = SUR_RSN_QTY_RANGE;
      else if (entry && (lot > 3 || qty % lot_size(lot) != 0))
        verdict.reason = SUR_RSN_LOT;
      else if (entry && (tick > 4 || (order_type == 1 && price > 0 &&
                                      longint'(price) % longint'(tick_size(tick)) != 0)))
        verdict.reason = SUR_RSN_TICK;
      else if (entry && ((order_type == 1 && price <= 0) || (order_type == 2 && price != 0)))
        verdict.reason = SUR_RSN_PRICE;
    end

    if (verdict.reason != SUR_RSN_NONE)
      verdict.kind = SUR_OP_BAD;
    else if (msg == 1)
      verdict.kind = SUR_OP_NEW;
    else if (msg == 2)
      verdict.kind = SUR_OP_CANCEL;
    else
      verdict.kind = SUR_OP_REPLACE;
    return verdict;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------

  bit            accepted;
  int            csr_pending_session;
  int unsigned   to_generate;
  bit            random_classes;

  always @(negedge clk) begin
    if (rst_n) begin
      while (to_generate > 0 && stimulus.size() < 8) begin
        queue_random_packet(random_classes ? pick_class() : PK_GOOD);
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
          s_ord_tdata  <= {8{$urandom}};
          s_ord_tlast  <= 1'($urandom_range(0, 1));
          s_ord_tuser  <= 5'($urandom);
        end
      end
      evt_order_hold <= ($urandom_range(0, 99) < hold_percent);
      vdt_credit_ok  <= ($urandom_range(0, 99) >= credit_percent);

      // software write, sometimes aimed at the session checked in the next cycle
      csr_seq_we <= 1'b0;
      if (csr_pending_session >= 0) begin
        csr_seq_we      <= 1'b1;
        csr_seq_session <= 4'(csr_pending_session);
        csr_seq_value   <= ($urandom_range(0, 1) == 0) ? model_seq[csr_pending_session]
                                                       : model_seq[csr_pending_session] + 32'd7;
      end else if ($urandom_range(0, 999) < csr_percent) begin
        csr_seq_we      <= 1'b1;
        csr_seq_session <= 4'($urandom);
        csr_seq_value   <= $urandom;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor and checks
  // ---------------------------------------------------------------------------

  function automatic string describe(verdict_t verdict);
    return $sformatf("kind %0d reason %0d session %0d", verdict.kind, verdict.reason, verdict.session);
  endfunction

  always @(posedge clk) begin
    verdict_t verdict;
    bit       busy_expected;

    if (!rst_n) begin
      accepted <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > CYCLE_LIMIT) begin
        fail($sformatf("watchdog: %0d cycles", cycle));
        $finish;
      end

      // outputs of this cycle
      if (s_ord_tready !== (!evt_order_hold && vdt_credit_ok))
        fail($sformatf("cycle %0d: tready %b with hold %b credit %b", cycle, s_ord_tready, evt_order_hold,
               vdt_credit_ok));
      busy_expected = (partial.size() > 0) || finished_valid || (s_ord_tvalid && s_ord_tready && s_ord_tlast);
      if (ing_busy !== busy_expected)
        fail($sformatf("cycle %0d: ing_busy %b, expected %b", cycle, ing_busy, busy_expected));
      for (int session = 0; session < SUR_SESSIONS; session++)
        if (ing_seq_expect[32*session +: 32] !== model_seq[session])
          fail($sformatf("cycle %0d: session %0d expects %h, model %h", cycle, session,
                 ing_seq_expect[32*session +: 32], model_seq[session]));

      if (expected.size() > 0 && expected[0].cycle == cycle) begin
        verdict = expected.pop_front();
        if (ing_valid_c2 !== 1'b1)
          fail($sformatf("cycle %0d: no launch, expected %s", cycle, describe(verdict)));
        else if (ing_kind_c2 !== verdict.kind || ing_reason_c2 !== verdict.reason ||
                 ing_session_c2 !== verdict.session || ing_desc_c2 !== verdict.desc)
          fail($sformatf("cycle %0d: launch kind %0d reason %0d session %0d desc %h, expected %s desc %h",
                 cycle, ing_kind_c2, ing_reason_c2, ing_session_c2, ing_desc_c2, describe(verdict),
                 verdict.desc));
        else if (ing_sets_c2 !== verdict.sets)
          fail($sformatf("cycle %0d: index sets %h, expected %h for %s", cycle, ing_sets_c2, verdict.sets,
                 describe(verdict)));
        reason_seen[verdict.reason]++;
        kind_seen[verdict.kind]++;
        if (verdict.kind != SUR_OP_BAD)
          side_passed[verdict.desc[SUR_D_SIDE +: 2]]++;
        packets_checked++;
      end else if (ing_valid_c2 !== 1'b0) begin
        fail($sformatf("cycle %0d: unexpected launch %0d reason %0d", cycle, ing_kind_c2, ing_reason_c2));
      end

      // c1: the model checks the packet whose last beat came in the cycle before,
      // then applies this cycle's software write
      if (finished_valid) begin
        verdict = judge(finished);
        verdict.cycle = cycle + 1;
        expected.push_back(verdict);
      end
      if (csr_seq_we) begin
        model_seq[csr_seq_session]   = csr_seq_value;
        planned_seq[csr_seq_session] = csr_seq_value;
      end

      // c0: beats of this cycle
      finished_valid = 1'b0;
      csr_pending_session = -1;
      accepted <= s_ord_tvalid && s_ord_tready;
      if (s_ord_tvalid && s_ord_tready) begin
        partial.push_back('{s_ord_tdata, s_ord_tlast, s_ord_tuser});
        if (s_ord_tlast) begin
          finished = partial;
          partial.delete();
          finished_valid = 1'b1;
          if (csr_on_check && $urandom_range(0, 9) == 0)
            csr_pending_session = finished[0].user[3:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic drain();
    int unsigned start;
    start = cycle;
    while ((to_generate > 0 || stimulus.size() > 0 || expected.size() > 0 || partial.size() > 0 ||
            s_ord_tvalid || finished_valid) &&
           cycle < start + 200_000)
      @(posedge clk);
    repeat (4) @(posedge clk);
    if (stimulus.size() > 0 || expected.size() > 0)
      fail($sformatf("drain: %0d beats and %0d verdicts left", stimulus.size(), expected.size()));
  endtask

  logic [SUR_SESSION_W-1:0] forced_session;
  logic [SUR_SEQ_W-1:0]     forced_value;

  task automatic csr_write(int session, bit [31:0] value);
    @(negedge clk);
    forced_session = 4'(session);
    forced_value   = value;
    force csr_seq_we = 1'b1;
    force csr_seq_session = forced_session;
    force csr_seq_value = forced_value;
    @(negedge clk);
    release csr_seq_we;
    release csr_seq_session;
    release csr_seq_value;
  endtask

  int unsigned packets;
  int unsigned start_cycle;
  int unsigned start_packets;

  initial begin
    if (!$value$plusargs("packets=%d", packets))
      packets = 20_000;
    check_hash_example();
    for (int session = 0; session < SUR_SESSIONS; session++) begin
      planned_seq[session] = 1;
      model_seq[session]   = 1;
    end
    csr_pending_session = -1;
    cycle          = 0;
    s_ord_tvalid   = 1'b0;
    s_ord_tdata    = '0;
    s_ord_tlast    = 1'b0;
    s_ord_tuser    = '0;
    evt_order_hold = 1'b1;
    vdt_credit_ok  = 1'b0;
    csr_seq_we     = 1'b0;
    csr_seq_session = '0;
    csr_seq_value  = '0;
    gap_percent    = 0;
    hold_percent   = 0;
    credit_percent = 0;
    csr_percent    = 0;
    csr_on_check   = 0;
    to_generate    = 0;
    random_classes = 0;
    errors         = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the launch flops start cleared
    if (ing_valid_c2 !== 1'b0 || ing_kind_c2 !== SUR_OP_NONE || ing_reason_c2 !== SUR_RSN_NONE
        || ing_session_c2 !== '0 || ing_desc_c2 !== '0 || ing_sets_c2 !== '0)
      fail($sformatf("after reset: valid %b kind %0d reason %0d session %0d, descriptor or sets not zero",
                     ing_valid_c2, ing_kind_c2, ing_reason_c2, ing_session_c2));

    // sequence wrap on session 3
    csr_write(3, 32'hFFFF_FFFF);
    begin
      bit [511:0] desc;
      desc = good_fields(3);
      planned_seq[3]++;
      queue_packet(seal(desc), 3, 2, 0, 0, 3);
      desc = good_fields(3);
      planned_seq[3]++;
      queue_packet(seal(desc), 3, 2, 0, 0, 3);
    end
    drain();
    if (model_seq[3] !== 32'd1 || ing_seq_expect[3*32 +: 32] !== 32'd1)
      fail($sformatf("sequence wrap: session 3 expects %h", ing_seq_expect[3*32 +: 32]));

    // back-to-back packets, one every two cycles, with truncated ones mixed in
    start_cycle   = cycle;
    start_packets = packets_checked;
    random_classes = 0;
    to_generate    = packets / 4;
    drain();
    if (packets_checked - start_packets != packets / 4)
      fail($sformatf("back-to-back: %0d of %0d packets", packets_checked - start_packets, packets / 4));
    else if (cycle - start_cycle > 2 * (packets / 4) + 16)
      fail($sformatf("back-to-back: %0d packets took %0d cycles", packets / 4, cycle - start_cycle));

    random_classes = 1;
    to_generate    = packets / 4;
    drain();

    // random gaps, hold and credit, software writes, some on the session being checked
    gap_percent    = 20;
    hold_percent   = 15;
    credit_percent = 10;
    csr_percent    = 5;
    csr_on_check   = 1;
    to_generate    = packets / 2;
    drain();

    for (int code = SUR_RSN_TRUNCATED; code <= SUR_RSN_PRICE; code++)
      if (reason_seen[code] == 0)
        fail($sformatf("reason %0d never seen", code));
    for (int kind = SUR_OP_NEW; kind <= SUR_OP_BAD; kind++)
      if (kind_seen[kind] == 0)
        fail($sformatf("kind %0d never seen", kind));
    for (int side = SUR_SIDE_BUY; side <= SUR_SIDE_SHORT; side++)
      if (side_passed[side] == 0)
        fail($sformatf("no packet with side %0d passed", side));
    $display("packets sent %0d, verdicts checked %0d, accepted %0d, cycles %0d", packets_sent,
             packets_checked, reason_seen[0], cycle);
    for (int code = 0; code <= SUR_RSN_PRICE; code++)
      $display("  reason %2d: %0d", code, reason_seen[code]);
    if (packets_checked != packets_sent)
      fail($sformatf("%0d packets sent, %0d verdicts", packets_sent, packets_checked));
    if (errors == 0)
      $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
