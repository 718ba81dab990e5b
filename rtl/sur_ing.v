// Order ingress and sanitizer
//
// We assemble each packet from its beats (tlast to tlast), run the CRC over beat
// 1 as it arrives and over beat 2 in c0, and finish every descriptor check in c1
// from registered fields. The lot and tick residues start in c0 from the held
// first beat. The order leaves on the ing_*_c2 flops in c2 with one reason code,
// and the per-session sequence numbers advance at the end of c1.
module sur_ing (
  clk,
  rst_n,
  s_ord_tvalid,
  s_ord_tready,
  s_ord_tdata,
  s_ord_tlast,
  s_ord_tuser,
  evt_order_hold,
  vdt_credit_ok,
  csr_seq_we,
  csr_seq_session,
  csr_seq_value,
  ing_valid_c2,
  ing_kind_c2,
  ing_reason_c2,
  ing_session_c2,
  ing_desc_c2,
  ing_sets_c2,
  ing_busy,
  ing_seq_expect
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input s_ord_tvalid;
  output s_ord_tready;
  input [255:0] s_ord_tdata;
  input s_ord_tlast;
  input [4:0] s_ord_tuser;
  input evt_order_hold;
  input vdt_credit_ok;
  input csr_seq_we;
  input [SUR_SESSION_W-1:0] csr_seq_session;
  input [SUR_SEQ_W-1:0] csr_seq_value;
  output ing_valid_c2;
  output [SUR_OP_W-1:0] ing_kind_c2;
  output [SUR_REASON_W-1:0] ing_reason_c2;
  output [SUR_SESSION_W-1:0] ing_session_c2;
  output [SUR_DESC_KEEP_W-1:0] ing_desc_c2;
  output [SUR_SETS_W-1:0] ing_sets_c2;
  output ing_busy;
  output [SUR_SESSIONS*SUR_SEQ_W-1:0] ing_seq_expect;

  localparam BEAT_W = 256;
  localparam HIGH_W = SUR_DESC_KEEP_W - BEAT_W;
  localparam CRC_BEAT2_W = 8 * SUR_D_CRC_BYTES - BEAT_W;

  localparam [1:0] FRAME_IDLE = 2'd0;
  localparam [1:0] FRAME_BEAT2 = 2'd1;
  localparam [1:0] FRAME_DRAIN = 2'd2;

  localparam RESIDUE_W = 16;
  localparam HALF_PRICE_W = SUR_PRICE_W / 2;

  // 10^k and the tick sizes split into a power of two and a power of five
  localparam MOD_5 = 5;
  localparam MOD_25 = 25;
  localparam MOD_125 = 125;
  localparam MOD_625 = 625;
  localparam MOD_3125 = 3125;

  // ---------------------------------------------------------------------------
  // Beat assembly
  // ---------------------------------------------------------------------------

  wire                     beat_fire;
  wire                     packet_end;

  reg  [              1:0] frame_state;
  reg  [       BEAT_W-1:0] first_data;
  reg  [SUR_SESSION_W-1:0] first_session;
  reg                      first_error;
  reg  [             31:0] first_crc;
  reg  [       HIGH_W-1:0] drain_high;

  wire [             31:0] crc_beat1;
  wire [             31:0] crc_beat2;

  assign s_ord_tready = !evt_order_hold && vdt_credit_ok;
  assign beat_fire    = s_ord_tvalid && s_ord_tready;
  assign packet_end   = beat_fire && s_ord_tlast;

  sur_crc32 #(
      .BYTES(BEAT_W / 8)
  ) u_crc_beat1 (
      .crc_in (32'hFFFF_FFFF),
      .data   (s_ord_tdata),
      .crc_out(crc_beat1)
  );

  sur_crc32 #(
      .BYTES(CRC_BEAT2_W / 8)
  ) u_crc_beat2 (
      .crc_in (first_crc),
      .data   (s_ord_tdata[CRC_BEAT2_W-1:0]),
      .crc_out(crc_beat2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state   <= FRAME_IDLE;
      first_data    <= {BEAT_W{1'b0}};
      first_session <= {SUR_SESSION_W{1'b0}};
      first_error   <= 1'b0;
      first_crc     <= 32'd0;
      drain_high    <= {HIGH_W{1'b0}};
    end else if (beat_fire) begin
      case (frame_state)
        FRAME_IDLE: begin
          if (!s_ord_tlast) begin
            frame_state   <= FRAME_BEAT2;
            first_data    <= s_ord_tdata;
            first_session <= s_ord_tuser[SUR_SESSION_W-1:0];
            first_error   <= s_ord_tuser[SUR_SESSION_W];
            first_crc     <= crc_beat1;
          end
        end
        FRAME_BEAT2: begin
          if (s_ord_tlast) begin
            frame_state <= FRAME_IDLE;
          end else begin
            frame_state <= FRAME_DRAIN;
            drain_high  <= s_ord_tdata[HIGH_W-1:0];
          end
        end
        default: begin
          if (s_ord_tlast) frame_state <= FRAME_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // c0: lot and tick residues from the held first beat
  // ---------------------------------------------------------------------------

  wire [  SUR_QTY_W-1:0] first_qty;
  wire [SUR_PRICE_W-1:0] first_price;
  wire [  RESIDUE_W-1:0] qty_sum_5;
  wire [  RESIDUE_W-1:0] qty_sum_25;
  wire [  RESIDUE_W-1:0] qty_sum_125;
  wire [  RESIDUE_W-1:0] price_sum_25_low;
  wire [  RESIDUE_W-1:0] price_sum_25_high;
  wire [  RESIDUE_W-1:0] price_sum_625_low;
  wire [  RESIDUE_W-1:0] price_sum_625_high;
  wire [  RESIDUE_W-1:0] price_sum_3125_low;
  wire [  RESIDUE_W-1:0] price_sum_3125_high;

  assign first_qty   = first_data[SUR_D_QTY+:SUR_QTY_W];
  assign first_price = first_data[SUR_D_PRICE+:SUR_PRICE_W];

  sur_ing_residue #(
      .VALUE_W(SUR_QTY_W),
      .MODULUS(MOD_5),
      .SUM_W  (RESIDUE_W)
  ) u_qty_5 (
      .value(first_qty),
      .sum  (qty_sum_5)
  );

  sur_ing_residue #(
      .VALUE_W(SUR_QTY_W),
      .MODULUS(MOD_25),
      .SUM_W  (RESIDUE_W)
  ) u_qty_25 (
      .value(first_qty),
      .sum  (qty_sum_25)
  );

  sur_ing_residue #(
      .VALUE_W(SUR_QTY_W),
      .MODULUS(MOD_125),
      .SUM_W  (RESIDUE_W)
  ) u_qty_125 (
      .value(first_qty),
      .sum  (qty_sum_125)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_25),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(0)
  ) u_price_25_low (
      .value(first_price[HALF_PRICE_W-1:0]),
      .sum  (price_sum_25_low)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_25),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(HALF_PRICE_W / 4)
  ) u_price_25_high (
      .value(first_price[SUR_PRICE_W-1:HALF_PRICE_W]),
      .sum  (price_sum_25_high)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_625),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(0)
  ) u_price_625_low (
      .value(first_price[HALF_PRICE_W-1:0]),
      .sum  (price_sum_625_low)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_625),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(HALF_PRICE_W / 4)
  ) u_price_625_high (
      .value(first_price[SUR_PRICE_W-1:HALF_PRICE_W]),
      .sum  (price_sum_625_high)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_3125),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(0)
  ) u_price_3125_low (
      .value(first_price[HALF_PRICE_W-1:0]),
      .sum  (price_sum_3125_low)
  );

  sur_ing_residue #(
      .VALUE_W     (HALF_PRICE_W),
      .MODULUS     (MOD_3125),
      .SUM_W       (RESIDUE_W),
      .FIRST_NIBBLE(HALF_PRICE_W / 4)
  ) u_price_3125_high (
      .value(first_price[SUR_PRICE_W-1:HALF_PRICE_W]),
      .sum  (price_sum_3125_high)
  );

  // ---------------------------------------------------------------------------
  // c1 registers
  // ---------------------------------------------------------------------------

  reg                        c1_valid;
  reg                        c1_truncated;
  reg                        c1_too_long;
  reg                        c1_tuser_error;
  reg  [  SUR_SESSION_W-1:0] c1_session;
  reg  [SUR_DESC_KEEP_W-1:0] c1_desc;
  reg  [               31:0] c1_crc;
  reg  [               31:0] c1_crc_field;
  reg  [      RESIDUE_W-1:0] c1_qty_sum_5;
  reg  [      RESIDUE_W-1:0] c1_qty_sum_25;
  reg  [      RESIDUE_W-1:0] c1_qty_sum_125;
  reg  [      RESIDUE_W-1:0] c1_price_sum_25_low;
  reg  [      RESIDUE_W-1:0] c1_price_sum_25_high;
  reg  [      RESIDUE_W-1:0] c1_price_sum_625_low;
  reg  [      RESIDUE_W-1:0] c1_price_sum_625_high;
  reg  [      RESIDUE_W-1:0] c1_price_sum_3125_low;
  reg  [      RESIDUE_W-1:0] c1_price_sum_3125_high;

  wire                       frame_idle;
  wire                       frame_beat2;
  wire [  SUR_SESSION_W-1:0] beat_session;
  wire                       beat_error;

  assign frame_idle   = (frame_state == FRAME_IDLE);
  assign frame_beat2  = (frame_state == FRAME_BEAT2);
  assign beat_session = s_ord_tuser[SUR_SESSION_W-1:0];
  assign beat_error   = s_ord_tuser[SUR_SESSION_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= packet_end;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_truncated           <= 1'b0;
      c1_too_long            <= 1'b0;
      c1_tuser_error         <= 1'b0;
      c1_session             <= {SUR_SESSION_W{1'b0}};
      c1_desc                <= {SUR_DESC_KEEP_W{1'b0}};
      c1_crc                 <= 32'd0;
      c1_crc_field           <= 32'd0;
      c1_qty_sum_5           <= {RESIDUE_W{1'b0}};
      c1_qty_sum_25          <= {RESIDUE_W{1'b0}};
      c1_qty_sum_125         <= {RESIDUE_W{1'b0}};
      c1_price_sum_25_low    <= {RESIDUE_W{1'b0}};
      c1_price_sum_25_high   <= {RESIDUE_W{1'b0}};
      c1_price_sum_625_low   <= {RESIDUE_W{1'b0}};
      c1_price_sum_625_high  <= {RESIDUE_W{1'b0}};
      c1_price_sum_3125_low  <= {RESIDUE_W{1'b0}};
      c1_price_sum_3125_high <= {RESIDUE_W{1'b0}};
    end else if (packet_end) begin
      c1_truncated   <= frame_idle;
      c1_too_long    <= !frame_idle && !frame_beat2;
      c1_session     <= frame_idle ? beat_session : first_session;
      c1_tuser_error <= frame_idle ? beat_error : (first_error || beat_error || (beat_session != first_session));
      if (frame_idle) c1_desc <= {{HIGH_W{1'b0}}, s_ord_tdata};
      else if (frame_beat2) c1_desc <= {s_ord_tdata[HIGH_W-1:0], first_data};
      else c1_desc <= {drain_high, first_data};
      c1_crc                 <= ~crc_beat2;
      c1_crc_field           <= s_ord_tdata[BEAT_W-1-:32];
      c1_qty_sum_5           <= qty_sum_5;
      c1_qty_sum_25          <= qty_sum_25;
      c1_qty_sum_125         <= qty_sum_125;
      c1_price_sum_25_low    <= price_sum_25_low;
      c1_price_sum_25_high   <= price_sum_25_high;
      c1_price_sum_625_low   <= price_sum_625_low;
      c1_price_sum_625_high  <= price_sum_625_high;
      c1_price_sum_3125_low  <= price_sum_3125_low;
      c1_price_sum_3125_high <= price_sum_3125_high;
    end
  end

  // ---------------------------------------------------------------------------
  // c1: descriptor checks
  // ---------------------------------------------------------------------------

  // A residue sum of n table entries is below n * modulus, so it is a multiple
  // exactly when it equals one of the first n multiples.
  function multiple_of;
    input [RESIDUE_W-1:0] sum;
    input integer modulus;
    input integer terms;
    integer wide;
    integer k;
    begin
      wide        = {{(32 - RESIDUE_W) {1'b0}}, sum};
      multiple_of = 1'b0;
      for (k = 0; k < terms; k = k + 1) if (wide == k * modulus) multiple_of = 1'b1;
    end
  endfunction

  localparam QTY_TERMS = (SUR_QTY_W + 3) / 4;
  localparam PRICE_TERMS = (SUR_PRICE_W + 3) / 4;

  wire [            7:0] msg;
  wire [            7:0] side;
  wire [            7:0] order_type;
  wire [            3:0] lot_code;
  wire [            3:0] tick_code;
  wire [  SUR_SEQ_W-1:0] seq;
  wire [  SUR_QTY_W-1:0] qty;
  wire [SUR_PRICE_W-1:0] price;

  assign msg        = c1_desc[SUR_D_MSG+:8];
  assign side       = c1_desc[SUR_D_SIDE+:8];
  assign order_type = c1_desc[SUR_D_ORD_TYPE+:8];
  assign lot_code   = c1_desc[SUR_D_LOT_CODE+:SUR_RULE_CODE_W];
  assign tick_code  = c1_desc[SUR_D_TICK_CODE+:SUR_RULE_CODE_W];
  assign seq        = c1_desc[SUR_D_SEQ+:SUR_SEQ_W];
  assign qty        = c1_desc[SUR_D_QTY+:SUR_QTY_W];
  assign price      = c1_desc[SUR_D_PRICE+:SUR_PRICE_W];

  wire is_new;
  wire is_cancel;
  wire is_replace;
  wire is_entry;
  wire is_limit;
  wire is_market;
  wire price_zero;
  wire price_positive;

  assign is_new         = (msg == SUR_MSG_NEW);
  assign is_cancel      = (msg == SUR_MSG_CANCEL);
  assign is_replace     = (msg == SUR_MSG_REPLACE);
  assign is_entry       = is_new || is_replace;
  assign is_limit       = (order_type == SUR_ORD_LIMIT);
  assign is_market      = (order_type == SUR_ORD_MARKET);
  assign price_zero     = (price == {SUR_PRICE_W{1'b0}});
  assign price_positive = !price[SUR_PRICE_W-1] && !price_zero;

  // the price residues come in two halves, added here
  wire [RESIDUE_W-1:0] price_sum_25;
  wire [RESIDUE_W-1:0] price_sum_625;
  wire [RESIDUE_W-1:0] price_sum_3125;

  assign price_sum_25   = c1_price_sum_25_low + c1_price_sum_25_high;
  assign price_sum_625  = c1_price_sum_625_low + c1_price_sum_625_high;
  assign price_sum_3125 = c1_price_sum_3125_low + c1_price_sum_3125_high;

  // lot and tick multiples
  wire tick_code_bad;
  reg  lot_multiple;
  reg  tick_multiple;

  assign tick_code_bad = (tick_code >= SUR_TICK_CODES);

  always @* begin
    case (lot_code)
      4'd0:    lot_multiple = 1'b1;
      4'd1:    lot_multiple = !qty[0] && multiple_of(c1_qty_sum_5, MOD_5, QTY_TERMS);
      4'd2:    lot_multiple = (qty[1:0] == 2'd0) && multiple_of(c1_qty_sum_25, MOD_25, QTY_TERMS);
      4'd3:    lot_multiple = (qty[2:0] == 3'd0) && multiple_of(c1_qty_sum_125, MOD_125, QTY_TERMS);
      default: lot_multiple = 1'b0;
    endcase
  end

  always @* begin
    case (tick_code)
      4'd0:    tick_multiple = 1'b1;
      4'd1:    tick_multiple = (price[1:0] == 2'd0) && multiple_of(price_sum_25, MOD_25, PRICE_TERMS);
      4'd2:    tick_multiple = (price[3:0] == 4'd0) && multiple_of(price_sum_625, MOD_625, PRICE_TERMS);
      4'd3:    tick_multiple = (price[3:0] == 4'd0) && multiple_of(price_sum_3125, MOD_3125, PRICE_TERMS);
      4'd4:    tick_multiple = (price[4:0] == 5'd0) && multiple_of(price_sum_3125, MOD_3125, PRICE_TERMS);
      default: tick_multiple = 1'b0;
    endcase
  end

  // sequence numbers
  wire [SUR_SESSIONS*SUR_SEQ_W-1:0] seq_expect;
  wire [             SUR_SEQ_W-1:0] seq_current;
  wire                              frame_ok;
  wire                              seq_match;
  wire                              seq_advance;

  assign seq_current = seq_expect[c1_session*SUR_SEQ_W+:SUR_SEQ_W];
  assign frame_ok    = !c1_truncated && !c1_too_long && !c1_tuser_error && (c1_crc == c1_crc_field);
  assign seq_match   = (seq == seq_current);
  assign seq_advance = c1_valid && frame_ok && seq_match;

  // failed checks by reason code
  wire [SUR_RSN_PRICE:SUR_RSN_TRUNCATED] failed;

  assign failed[SUR_RSN_TRUNCATED]   = c1_truncated;
  assign failed[SUR_RSN_TOO_LONG]    = c1_too_long;
  assign failed[SUR_RSN_TUSER_ERROR] = c1_tuser_error;
  assign failed[SUR_RSN_CRC]         = (c1_crc != c1_crc_field);
  assign failed[SUR_RSN_SEQUENCE]    = !seq_match;
  assign failed[SUR_RSN_MSG_TYPE]    = !(is_new || is_cancel || is_replace);
  assign failed[SUR_RSN_SIDE]        = !(side == SUR_SIDE_BUY || side == SUR_SIDE_SELL || side == SUR_SIDE_SHORT);
  assign failed[SUR_RSN_ORDER_TYPE]  = is_entry && !(is_limit || is_market);
  assign failed[SUR_RSN_QTY_ZERO]    = is_entry && (qty == {SUR_QTY_W{1'b0}});
  assign failed[SUR_RSN_QTY_RANGE]   = is_entry && qty[SUR_QTY_W-1];
  assign failed[SUR_RSN_LOT]         = is_entry && !lot_multiple;
  assign failed[SUR_RSN_TICK]        = is_entry && (tick_code_bad || (is_limit && price_positive && !tick_multiple));
  assign failed[SUR_RSN_PRICE]       = is_entry && ((is_limit && !price_positive) || (is_market && !price_zero));

  // lowest code wins
  localparam integer FIRST_CHECK = {{(32 - SUR_REASON_W) {1'b0}}, SUR_RSN_TRUNCATED};
  localparam integer LAST_CHECK = {{(32 - SUR_REASON_W) {1'b0}}, SUR_RSN_PRICE};

  reg     [SUR_REASON_W-1:0] reason;
  integer                    code;

  always @* begin
    reason = SUR_RSN_NONE;
    for (code = LAST_CHECK; code >= FIRST_CHECK; code = code - 1) if (failed[code]) reason = code[SUR_REASON_W-1:0];
  end

  reg [SUR_OP_W-1:0] kind;

  always @* begin
    if (reason != SUR_RSN_NONE) kind = SUR_OP_BAD;
    else if (is_new) kind = SUR_OP_NEW;
    else if (is_cancel) kind = SUR_OP_CANCEL;
    else kind = SUR_OP_REPLACE;
  end

  // expected sequence numbers, software write wins over the advance
  genvar session;

  generate
    for (session = 0; session < SUR_SESSIONS; session = session + 1) begin : sessions
      reg [SUR_SEQ_W-1:0] expected;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) expected <= {{(SUR_SEQ_W - 1) {1'b0}}, 1'b1};
        else if (csr_seq_we && csr_seq_session == session) expected <= csr_seq_value;
        else if (seq_advance && c1_session == session) expected <= seq + 1'b1;
      end

      assign seq_expect[session*SUR_SEQ_W+:SUR_SEQ_W] = expected;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // c2: launch
  // ---------------------------------------------------------------------------

  reg                        c2_valid;
  reg  [       SUR_OP_W-1:0] c2_kind;
  reg  [   SUR_REASON_W-1:0] c2_reason;
  reg  [  SUR_SESSION_W-1:0] c2_session;
  reg  [SUR_DESC_KEEP_W-1:0] c2_desc;
  reg  [     SUR_SETS_W-1:0] c2_sets;
  wire [     SUR_SETS_W-1:0] c1_sets;

  // The index sets leave with the order, so that no hash sits between the
  // launch mux and the index reads of sur_wot at P0.
  sur_hash #(
      .KEY_W(SUR_SESSION_W + SUR_CLORDID_W),
      .SET_W(SUR_INDEX_SET_W)
  ) u_hash_client (
      .key ({c1_session, c1_desc[SUR_D_CLORDID+:SUR_CLORDID_W]}),
      .set0(c1_sets[SUR_SETS_CLIENT+:SUR_INDEX_SET_W]),
      .set1(c1_sets[SUR_SETS_CLIENT+SUR_INDEX_SET_W+:SUR_INDEX_SET_W])
  );

  sur_hash #(
      .KEY_W(SUR_SESSION_W + SUR_CLORDID_W),
      .SET_W(SUR_INDEX_SET_W)
  ) u_hash_orig (
      .key ({c1_session, c1_desc[SUR_D_ORIG_ID+:SUR_CLORDID_W]}),
      .set0(c1_sets[SUR_SETS_ORIG+:SUR_INDEX_SET_W]),
      .set1(c1_sets[SUR_SETS_ORIG+SUR_INDEX_SET_W+:SUR_INDEX_SET_W])
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) c2_valid <= 1'b0;
    else c2_valid <= c1_valid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_kind    <= SUR_OP_NONE;
      c2_reason  <= SUR_RSN_NONE;
      c2_session <= {SUR_SESSION_W{1'b0}};
      c2_desc    <= {SUR_DESC_KEEP_W{1'b0}};
      c2_sets    <= {SUR_SETS_W{1'b0}};
    end else if (c1_valid) begin
      c2_kind    <= kind;
      c2_reason  <= reason;
      c2_session <= c1_session;
      c2_desc    <= c1_desc;
      c2_sets    <= c1_sets;
    end
  end

  assign ing_valid_c2   = c2_valid;
  assign ing_kind_c2    = c2_kind;
  assign ing_reason_c2  = c2_reason;
  assign ing_session_c2 = c2_session;
  assign ing_desc_c2    = c2_desc;
  assign ing_sets_c2    = c2_sets;
  assign ing_busy       = !frame_idle || packet_end || c1_valid;
  assign ing_seq_expect = seq_expect;

endmodule
