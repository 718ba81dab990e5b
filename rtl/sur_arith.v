// Price and size checks: symbol record, reference price, collar and notional
//
// A new or replace reads its symbol record at P0 from two tables at the same
// address: the static word (valid, lot, tick, collar) and the reference word
// (valid, price and the time it was set), which a REF_PRICE event writes at
// its launch without reading it. From P2 we form the market bound
// ref + ((ref * collar_bp + 8191) >> 13) and the collar compare
// |price - ref| * 10000 > ref * collar_bp on two small multipliers, and from
// P5 the notional quantity * price (or quantity * bound) on the 64x32 one.
// Every check ends in a flag, and the flags meet in one priority encoder at P9,
// where the notional and the price it used also leave for the order record.
// The two tables hold the parts of one SYMBOL word, so their scrub walks read
// together and every read or scrub read gives at most one ECC finding.
module sur_arith #(
    parameter SYMBOLS = 16384
) (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_desc_p0,
  op_time_p0,
  ctl_valid_p0,
  ctl_table_p0,
  ctl_write_p0,
  ctl_addr_p0,
  ctl_data_p0,
  csr_stale_ns,
  csr_scrub_en,
  map_limits_p5,
  ari_notional_p9,
  ari_price_p9,
  ari_fail_p10,
  ari_reason_p10,
  ari_dbe_p10,
  ari_init_done,
  ari_ctl_done,
  ari_ctl_rdata,
  ari_ctl_status,
  ari_ecc_valid,
  ari_ecc_double,
  ari_ecc_table,
  ari_ecc_addr,
  ari_stall,
  ari_scrub_lap
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  input [SUR_TIME_W-1:0] op_time_p0;
  input ctl_valid_p0;
  input [SUR_TID_W-1:0] ctl_table_p0;
  input ctl_write_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_CTL_DATA_W-1:0] ctl_data_p0;
  input [SUR_TIME_W-1:0] csr_stale_ns;
  input csr_scrub_en;
  input [SUR_LIM_W-1:0] map_limits_p5;
  output [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  output [SUR_PRICE_W-1:0] ari_price_p9;
  output ari_fail_p10;
  output [SUR_REASON_W-1:0] ari_reason_p10;
  output ari_dbe_p10;
  output ari_init_done;
  output ari_ctl_done;
  output [SUR_CTL_DATA_W-1:0] ari_ctl_rdata;
  output [3:0] ari_ctl_status;
  output ari_ecc_valid;
  output ari_ecc_double;
  output [SUR_TID_W-1:0] ari_ecc_table;
  output [15:0] ari_ecc_addr;
  output ari_stall;
  output ari_scrub_lap;

  localparam KEY_W = SUR_CTL_ADDR_W;
  localparam SYM_AW = (SYMBOLS > 1) ? $clog2(SYMBOLS) : 1;
  localparam [KEY_W:0] SYMBOL_END = SYMBOLS[KEY_W:0];

  // The collar side and the bound side both carry ref * 8192 + 8191, so the
  // compare needs no subtraction. 82 bits hold either sum with room to spare.
  localparam BOUND_SHIFT = 13;
  localparam SUM_W = 82;
  localparam BOUND_W = SUM_W - BOUND_SHIFT;
  localparam [14:0] COLLAR_SCALE = 15'd10000;
  localparam [SUR_PRICE_W-1:0] PRICE_MAX = {1'b0, {(SUR_PRICE_W - 1) {1'b1}}};
  localparam [SUR_PRICE_W-1:0] PRICE_MIN = {1'b1, {(SUR_PRICE_W - 1) {1'b0}}};
  localparam DIFFERENCE_W = SUR_PRICE_W + 1;
  localparam LOW_W = 32;
  localparam HIGH_W = DIFFERENCE_W - LOW_W;
  localparam PIECES_W = LOW_W + 1 + 2 * HIGH_W;

  // The record splits at the reference valid bit into its two words.
  localparam STATIC_W = SUR_SYM_REF_VALID;
  localparam REFERENCE_W = SUR_SYM_REC_W - STATIC_W;

  // ECC report queue: one finding per read and one per scrub read
  localparam REPORT_SOURCES = 1;
  localparam REPORT_SCRUBS = 1;
  localparam REPORT_STALL = 6;
  localparam REPORT_SCRUB_LEVEL = 2;
  localparam REPORT_NEED = REPORT_STALL + REPORT_SOURCES * (SUR_TBL_LATE + 1) + REPORT_SCRUB_LEVEL + 2 * REPORT_SCRUBS;
  localparam REPORT_DEPTH = 1 << $clog2(REPORT_NEED);

  // launch decode
  wire new_or_replace_p0;
  wire ctl_symbol_p0;
  wire reference_p0;
  wire [KEY_W-1:0] key_p0;
  wire key_known_p0;
  wire [SUR_SYM_REC_W-1:0] write_record_p0;
  wire [REFERENCE_W-1:0] write_reference_p0;
  wire static_access_p0;
  wire reference_access_p0;

  // per-stage flags, bit n for the operation at Pn
  reg [9:1] checked_at;
  reg [6:1] market_at;
  reg [2:1] key_known_at;
  reg [2:1] ctl_symbol_at;
  reg [2:1] ctl_write_at;
  reg [KEY_W-1:0] key_at[1:2];
  reg [2*SUR_RULE_CODE_W-1:0] rule_codes_at[1:2];
  reg [SUR_TIME_W-1:0] time_at[1:2];
  reg [SUR_TIME_W-1:0] stale_limit_at[1:3];
  reg [SUR_PRICE_W-1:0] price_at[1:4];
  reg [SUR_QTY_W-1:0] quantity_at[1:8];

  // symbol record at P2
  wire [STATIC_W-1:0] static_p2;
  wire [REFERENCE_W-1:0] reference_p2;
  wire [SUR_SYM_REC_W-1:0] record_p2;
  wire static_single_p2;
  wire static_double_p2;
  wire reference_single_p2;
  wire reference_double_p2;
  wire record_single_p2;
  wire record_double_p2;
  wire record_error_p2;
  wire static_init_done;
  wire reference_init_done;
  wire [SUR_PRICE_W-1:0] ref_price_p2;
  wire [SUR_TIME_W-1:0] ref_time_p2;
  wire [SUR_BP_W-1:0] collar_p2;

  // reference age and price distance
  reg [PIECES_W-1:0] age_pieces_p3;
  reg [PIECES_W-1:0] above_pieces_p3;
  reg [PIECES_W-1:0] below_pieces_p3;
  wire [DIFFERENCE_W-1:0] age_p3;
  wire unused_age_top;
  wire [SUR_PRICE_W:0] above_p3;
  wire [SUR_PRICE_W:0] below_p3;
  reg [SUR_PRICE_W-1:0] ref_price_p3;
  wire [SUR_PRICE_W:0] distance_p3;

  // multipliers
  wire [SUM_W-1:0] bound_sum_p4;
  reg [SUM_W-1:0] bound_sum_p5;
  reg [SUM_W-1:0] bound_sum_p6;
  wire [SUM_W-1:0] collar_sum_p6;
  wire [BOUND_W-1:0] bound_p4;
  wire bound_fits_p4;
  wire [SUR_PRICE_W-1:0] bound_clamped_p4;
  wire [SUR_PRICE_W-1:0] operand_p4;
  reg [SUR_PRICE_W-1:0] operand_at[5:9];
  wire [SUR_PRODUCT_W-1:0] product_p8;
  reg [SUR_NOTIONAL_W-1:0] notional_p9;

  // check flags
  reg [9:3] ecc_at;
  reg [9:3] unknown_at;
  reg [9:3] rule_at;
  reg [9:3] missing_at;
  reg [9:4] stale_at;
  reg [9:7] collar_at;
  reg [9:6] quantity_over_at;
  reg [8:5] bound_high_at;
  reg [SUR_NOTIONAL_W-1:0] notional_limit_at[6:8];
  wire range_p8;
  reg range_at9;
  reg notional_over_at9;
  reg [SUR_REASON_W-1:0] reason_p9;
  reg fail_q;
  reg [SUR_REASON_W-1:0] reason_q;
  reg dbe_q;

  // control results and reports
  reg ctl_done_q;
  reg [SUR_SYM_REC_W-1:0] ctl_rdata_q;
  reg [3:0] ctl_status_q;
  wire [REPORT_SOURCES-1:0] report_push;
  wire [REPORT_SOURCES*SUR_ER_W-1:0] report_data;
  wire [REPORT_SCRUBS-1:0] scrub_push;
  wire [REPORT_SCRUBS*SUR_ER_W-1:0] scrub_data;
  wire scrub_hold;
  wire report_valid;
  wire [SUR_ER_W-1:0] report;
  wire unused_report_lost;

  // scrub walk of both tables
  wire static_scrub_ready;
  wire static_scrub_single;
  wire static_scrub_double;
  wire static_scrub_lap;
  wire static_scrub_err_valid;
  wire [SYM_AW-1:0] static_scrub_err_addr;
  wire static_scrub_err_double;
  wire reference_scrub_ready;
  wire reference_scrub_single;
  wire reference_scrub_double;
  wire word_scrub_single;
  wire word_scrub_double;
  wire reference_scrub_lap;
  wire reference_scrub_err_valid;
  wire [SYM_AW-1:0] reference_scrub_err_addr;
  wire reference_scrub_err_double;
  wire unused_all_seen;
  wire [SYM_AW-1:0] unused_reference_scrub_addr;

  wire [SUR_DESC_KEEP_W-SUR_D_PRICE-SUR_PRICE_W-1:0] unused_desc_high;
  wire [SUR_D_ORD_TYPE-1:0] unused_desc_low;
  wire [SUR_D_SYMBOL-SUR_D_SEQ-1:0] unused_desc_middle;
  wire [SUR_CTL_DATA_W-SUR_SYM_REF_TIME-1:0] unused_ctl_data;
  wire [SUR_LIM_W-SUR_LIM_MAX_NOTIONAL-SUR_NOTIONAL_W-1:0] unused_limits;

  // launch decode
  assign new_or_replace_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW) | (op_kind_p0 == SUR_OP_REPLACE));
  assign ctl_symbol_p0 = ctl_valid_p0 & (ctl_table_p0 == SUR_TID_SYMBOL);
  assign reference_p0 = op_valid_p0 & (op_kind_p0 == SUR_OP_EV_REF_PRICE);
  assign key_p0             = new_or_replace_p0 ? op_desc_p0[SUR_D_SYMBOL+:SUR_SYM_FIELD_W] :
                              reference_p0 ? op_desc_p0[SUR_E_SYMBOL+:SUR_SYM_FIELD_W] : ctl_addr_p0;
  assign key_known_p0 = ({1'b0, key_p0} < SYMBOL_END);

  // A symbol write and a reference price both stamp the reference with their
  // own launch time.
  assign write_record_p0 = {op_time_p0, ctl_data_p0[SUR_SYM_REF_TIME-1:0]};
  assign write_reference_p0 = reference_p0 ? {op_time_p0, op_desc_p0[SUR_E_PRICE+:SUR_PRICE_W], 1'b1} :
                                             write_record_p0[SUR_SYM_REC_W-1:STATIC_W];

  assign unused_desc_high = op_desc_p0[SUR_DESC_KEEP_W-1:SUR_D_PRICE+SUR_PRICE_W];
  assign unused_desc_low = op_desc_p0[SUR_D_ORD_TYPE-1:0];
  assign unused_desc_middle = op_desc_p0[SUR_D_SYMBOL-1:SUR_D_SEQ];
  assign unused_ctl_data = ctl_data_p0[SUR_CTL_DATA_W-1:SUR_SYM_REF_TIME];
  assign unused_limits = map_limits_p5[SUR_LIM_W-1:SUR_LIM_MAX_NOTIONAL+SUR_NOTIONAL_W];

  // stage flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_at    <= 9'd0;
      market_at     <= 6'd0;
      key_known_at  <= 2'd0;
      ctl_symbol_at <= 2'd0;
      ctl_write_at  <= 2'd0;
    end else begin
      checked_at    <= {checked_at[8:1], new_or_replace_p0};
      market_at     <= {market_at[5:1], op_desc_p0[SUR_D_ORD_TYPE+:8] == SUR_ORD_MARKET};
      key_known_at  <= {key_known_at[1], key_known_p0};
      ctl_symbol_at <= {ctl_symbol_at[1], ctl_symbol_p0};
      ctl_write_at  <= {ctl_write_at[1], ctl_write_p0};
    end
  end

  // operand pipe
  integer stage;

  always @(posedge clk) begin
    key_at[1]         <= key_p0;
    key_at[2]         <= key_at[1];
    rule_codes_at[1]  <= op_desc_p0[SUR_D_LOT_CODE+:2*SUR_RULE_CODE_W];
    rule_codes_at[2]  <= rule_codes_at[1];
    time_at[1]        <= op_time_p0;
    time_at[2]        <= time_at[1];
    stale_limit_at[1] <= csr_stale_ns;
    stale_limit_at[2] <= stale_limit_at[1];
    stale_limit_at[3] <= stale_limit_at[2];
    price_at[1]       <= op_desc_p0[SUR_D_PRICE+:SUR_PRICE_W];
    for (stage = 2; stage <= 4; stage = stage + 1) price_at[stage] <= price_at[stage-1];
    quantity_at[1] <= op_desc_p0[SUR_D_QTY+:SUR_QTY_W];
    for (stage = 2; stage <= 8; stage = stage + 1) quantity_at[stage] <= quantity_at[stage-1];
  end

  // symbol tables, P0
  assign static_access_p0    = (new_or_replace_p0 | ctl_symbol_p0) & key_known_p0;
  assign reference_access_p0 = (new_or_replace_p0 | ctl_symbol_p0 | reference_p0) & key_known_p0;

  // The reference table sees every access of the static table, so in a cycle
  // in which it is idle the static table is idle as well. Its join therefore
  // takes the static walk's registers alone, which keeps the access decode off
  // the scrub enable of the larger table.
  sur_rec_ram #(
      .DEPTH (SYMBOLS),
      .DATA_W(STATIC_W)
  ) u_symbol (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (static_access_p0),
      .we               (ctl_symbol_p0 & ctl_write_p0),
      .addr             (key_p0[SYM_AW-1:0]),
      .wdata            (write_record_p0[STATIC_W-1:0]),
      .rd_data          (static_p2),
      .rd_single        (static_single_p2),
      .rd_double        (static_double_p2),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_join       (reference_scrub_ready & ~reference_access_p0),
      .scrub_ready      (static_scrub_ready),
      .scrub_part_single(static_scrub_single),
      .scrub_part_double(static_scrub_double),
      .scrub_word_single(word_scrub_single),
      .scrub_word_double(word_scrub_double),
      .scrub_lap        (static_scrub_lap),
      .scrub_err_valid  (static_scrub_err_valid),
      .scrub_err_addr   (static_scrub_err_addr),
      .scrub_err_double (static_scrub_err_double),
      .init_done        (static_init_done)
  );

  sur_rec_ram #(
      .DEPTH (SYMBOLS),
      .DATA_W(REFERENCE_W)
  ) u_reference (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (reference_access_p0),
      .we               ((ctl_symbol_p0 & ctl_write_p0) | reference_p0),
      .addr             (key_p0[SYM_AW-1:0]),
      .wdata            (write_reference_p0),
      .rd_data          (reference_p2),
      .rd_single        (reference_single_p2),
      .rd_double        (reference_double_p2),
      .scrub_en         (csr_scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_join       (static_scrub_ready),
      .scrub_ready      (reference_scrub_ready),
      .scrub_part_single(reference_scrub_single),
      .scrub_part_double(reference_scrub_double),
      .scrub_word_single(word_scrub_single),
      .scrub_word_double(word_scrub_double),
      .scrub_lap        (reference_scrub_lap),
      .scrub_err_valid  (reference_scrub_err_valid),
      .scrub_err_addr   (reference_scrub_err_addr),
      .scrub_err_double (reference_scrub_err_double),
      .init_done        (reference_init_done)
  );

  // Both parts decode their scrub read in the same cycle, and the word flags
  // decide both write-backs, so no part of a double word is written back.
  assign word_scrub_double = static_scrub_double | reference_scrub_double;
  assign word_scrub_single = (static_scrub_single | reference_scrub_single) & ~word_scrub_double;

  assign record_p2         = {reference_p2, static_p2};
  assign record_single_p2  = (static_single_p2 | reference_single_p2) & ~record_double_p2;
  assign record_double_p2  = static_double_p2 | reference_double_p2;
  assign record_error_p2   = static_single_p2 | reference_single_p2 | record_double_p2;

  assign ref_price_p2      = record_p2[SUR_SYM_REF_PRICE+:SUR_PRICE_W];
  assign collar_p2         = record_p2[SUR_SYM_COLLAR+:SUR_BP_W];

  // record checks, P2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_at[3]     <= 1'b0;
      unknown_at[3] <= 1'b0;
      rule_at[3]    <= 1'b0;
      missing_at[3] <= 1'b0;
    end else begin
      ecc_at[3] <= checked_at[2] & record_double_p2;
      unknown_at[3] <= checked_at[2] & ~(key_known_at[2] & record_p2[SUR_SYM_VALID]);
      rule_at[3] <= checked_at[2]
                  & (rule_codes_at[2] != {record_p2[SUR_SYM_TICK +: SUR_RULE_CODE_W],
                                          record_p2[SUR_SYM_LOT +: SUR_RULE_CODE_W]});
      missing_at[3] <= checked_at[2] & (~record_p2[SUR_SYM_REF_VALID] | ref_price_p2[SUR_PRICE_W-1] | ~|ref_price_p2);
    end
  end

  // We split each subtract at bit 32, register the low half with its borrow
  // and the high half for both borrows, and pick the high half at P3. Neither
  // a full-width carry chain nor a borrow select behind the low half meets the
  // clock. The complement add gives the difference less one.
  function [PIECES_W-1:0] pieces;
    input [DIFFERENCE_W-1:0] minuend;
    input [DIFFERENCE_W-1:0] subtrahend;
    reg [LOW_W:0] low;
    reg [HIGH_W-1:0] high;
    reg [HIGH_W-1:0] high_borrow;
    begin
      low         = {1'b0, minuend[LOW_W-1:0]} - {1'b0, subtrahend[LOW_W-1:0]};
      high        = minuend[DIFFERENCE_W-1:LOW_W] - subtrahend[DIFFERENCE_W-1:LOW_W];
      high_borrow = minuend[DIFFERENCE_W-1:LOW_W] + ~subtrahend[DIFFERENCE_W-1:LOW_W];
      pieces      = {high_borrow, high, low};
    end
  endfunction

  function [DIFFERENCE_W-1:0] difference;
    input [PIECES_W-1:0] parts;
    begin
      difference = {parts[LOW_W] ? parts[PIECES_W-1-:HIGH_W] : parts[LOW_W+1+:HIGH_W], parts[LOW_W-1:0]};
    end
  endfunction

  assign ref_time_p2 = record_p2[SUR_SYM_REF_TIME+:SUR_TIME_W];

  always @(posedge clk) begin
    age_pieces_p3 <= pieces(
        {{(DIFFERENCE_W - SUR_TIME_W) {1'b0}}, time_at[2]}, {{(DIFFERENCE_W - SUR_TIME_W) {1'b0}}, ref_time_p2}
    );
    above_pieces_p3 <= pieces({price_at[2][SUR_PRICE_W-1], price_at[2]}, {ref_price_p2[SUR_PRICE_W-1], ref_price_p2});
    below_pieces_p3 <= pieces({ref_price_p2[SUR_PRICE_W-1], ref_price_p2}, {price_at[2][SUR_PRICE_W-1], price_at[2]});
    ref_price_p3 <= ref_price_p2;
  end

  assign age_p3         = difference(age_pieces_p3);
  assign unused_age_top = age_p3[DIFFERENCE_W-1];
  assign above_p3       = difference(above_pieces_p3);
  assign below_p3       = difference(below_pieces_p3);

  // market bound sum, P2 to P4: ref * (collar + 8192) + 8191
  sur_mul #(
      .A_W       (SUR_PRICE_W),
      .B_W       (SUR_BP_W + 1),
      .P_W       (SUM_W),
      .REGISTERED(0)
  ) u_bound_mul (
      .clk(clk),
      .a(ref_price_p2),
      .b({1'b0, collar_p2}),
      .addend({{(SUM_W - SUR_PRICE_W - BOUND_SHIFT) {ref_price_p2[SUR_PRICE_W-1]}}, ref_price_p2, {BOUND_SHIFT{1'b1}}}),
      .product(bound_sum_p4)
  );

  // collar sum, P3 to P6: |price - ref| * 10000 + ref * 8192 + 8191
  assign distance_p3 = above_p3[SUR_PRICE_W] ? below_p3 : above_p3;

  sur_mul #(
      .A_W(SUR_PRICE_W + 2),
      .B_W(15),
      .P_W(SUM_W)
  ) u_collar_mul (
      .clk(clk),
      .a({1'b0, distance_p3}),
      .b(COLLAR_SCALE),
      .addend({{(SUM_W - SUR_PRICE_W - BOUND_SHIFT) {ref_price_p3[SUR_PRICE_W-1]}}, ref_price_p3, {BOUND_SHIFT{1'b1}}}),
      .product(collar_sum_p6)
  );

  // stale reference, P3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_at[4] <= 1'b0;
    else stale_at[4] <= checked_at[3] & (age_p3[SUR_TIME_W-1:0] > stale_limit_at[3]);
  end

  // Notional operand, P4. A bound beyond the signed 64-bit range is clamped,
  // and a clamp at the top marks the notional as out of range by itself. The
  // bound leaves its multiplier without a register, so that the clamp and the
  // operand select fit in the third cycle of that multiplier and the notional
  // multiplier starts from a register at P5.
  assign bound_p4 = bound_sum_p4[SUM_W-1:BOUND_SHIFT];
  assign bound_fits_p4 = (bound_p4[BOUND_W-1:SUR_PRICE_W-1] == {(BOUND_W - SUR_PRICE_W + 1){1'b0}})
                       | (bound_p4[BOUND_W-1:SUR_PRICE_W-1] == {(BOUND_W - SUR_PRICE_W + 1){1'b1}});
  assign bound_clamped_p4 = bound_fits_p4 ? bound_p4[SUR_PRICE_W-1:0] : bound_p4[BOUND_W-1] ? PRICE_MIN : PRICE_MAX;

  assign operand_p4 = market_at[4] ? bound_clamped_p4 : price_at[4];

  always @(posedge clk) begin
    bound_sum_p5         <= bound_sum_p4;
    bound_sum_p6         <= bound_sum_p5;
    notional_limit_at[6] <= map_limits_p5[SUR_LIM_MAX_NOTIONAL+:SUR_NOTIONAL_W];
    notional_limit_at[7] <= notional_limit_at[6];
    notional_limit_at[8] <= notional_limit_at[7];
  end

  // price of the notional, for the order record
  always @(posedge clk) begin
    operand_at[5] <= operand_p4;
    for (stage = 6; stage <= 9; stage = stage + 1) operand_at[stage] <= operand_at[stage-1];
  end

  // notional, P5 to P8
  sur_mul #(
      .A_W(SUR_PRICE_W),
      .B_W(SUR_QTY_W),
      .P_W(SUR_PRODUCT_W)
  ) u_notional_mul (
      .clk    (clk),
      .a      (operand_at[5]),
      .b      (quantity_at[5]),
      .addend ({SUR_PRODUCT_W{1'b0}}),
      .product(product_p8)
  );

  // limit, collar and bound flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_at[9:4]      <= 6'd0;
      unknown_at[9:4]  <= 6'd0;
      rule_at[9:4]     <= 6'd0;
      missing_at[9:4]  <= 6'd0;
      stale_at[9:5]    <= 5'd0;
      quantity_over_at <= 4'd0;
      bound_high_at    <= 4'd0;
      collar_at        <= 3'd0;
    end else begin
      ecc_at[9:4]           <= ecc_at[8:3];
      unknown_at[9:4]       <= unknown_at[8:3];
      rule_at[9:4]          <= rule_at[8:3];
      missing_at[9:4]       <= missing_at[8:3];
      stale_at[9:5]         <= stale_at[8:4];
      quantity_over_at[6]   <= checked_at[5] & (quantity_at[5] > map_limits_p5[SUR_LIM_MAX_QTY+:SUR_QTY_W]);
      quantity_over_at[9:7] <= quantity_over_at[8:6];
      bound_high_at[5]      <= market_at[4] & ~bound_fits_p4 & ~bound_p4[BOUND_W-1];
      bound_high_at[8:6]    <= bound_high_at[7:5];
      collar_at[7]          <= checked_at[6] & ~market_at[6] & ($signed(collar_sum_p6) > $signed(bound_sum_p6));
      collar_at[9:8]        <= collar_at[8:7];
    end
  end

  // Notional range and limit, P8. A notional out of range reads as 2^63 from
  // here on, which every later check sees as over its limit.
  assign range_p8 = (~product_p8[SUR_PRODUCT_W-1] & (|product_p8[SUR_PRODUCT_W-2:SUR_NOTIONAL_MAX_LOG2]))
                  | (bound_high_at[8] & ~quantity_at[8][SUR_QTY_W-1] & (|quantity_at[8]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_at9         <= 1'b0;
      notional_over_at9 <= 1'b0;
    end else begin
      range_at9         <= range_p8;
      notional_over_at9 <= ~product_p8[SUR_PRODUCT_W-1] & (product_p8[SUR_NOTIONAL_W-1:0] > notional_limit_at[8]);
    end
  end

  always @(posedge clk) begin
    notional_p9 <= range_p8 ? {1'b1, {(SUR_NOTIONAL_W - 1) {1'b0}}} : product_p8[SUR_NOTIONAL_W-1:0];
  end

  always @* begin
    reason_p9 = SUR_RSN_NONE;
    if (checked_at[9]) begin
      if (ecc_at[9]) reason_p9 = SUR_RSN_ECC;
      else if (unknown_at[9]) reason_p9 = SUR_RSN_SYMBOL_UNKNOWN;
      else if (rule_at[9]) reason_p9 = SUR_RSN_SYMBOL_RULE;
      else if (missing_at[9]) reason_p9 = SUR_RSN_REF_MISSING;
      else if (stale_at[9]) reason_p9 = SUR_RSN_REF_STALE;
      else if (collar_at[9]) reason_p9 = SUR_RSN_COLLAR;
      else if (quantity_over_at[9]) reason_p9 = SUR_RSN_QTY_LIMIT;
      else if (range_at9) reason_p9 = SUR_RSN_NOTIONAL_RANGE;
      else if (notional_over_at9) reason_p9 = SUR_RSN_NOTIONAL_LIMIT;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q   <= 1'b0;
      reason_q <= SUR_RSN_NONE;
      dbe_q    <= 1'b0;
    end else begin
      fail_q   <= (reason_p9 != SUR_RSN_NONE);
      reason_q <= reason_p9;
      dbe_q    <= checked_at[9] & ecc_at[9];
    end
  end

  // control results, P2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_done_q   <= 1'b0;
      ctl_rdata_q  <= {SUR_SYM_REC_W{1'b0}};
      ctl_status_q <= 4'd0;
    end else begin
      ctl_done_q   <= ctl_symbol_at[2];
      ctl_rdata_q  <= (ctl_write_at[2] | ~key_known_at[2]) ? {SUR_SYM_REC_W{1'b0}} : record_p2;
      ctl_status_q <= {~key_known_at[2], 1'b0, record_single_p2, record_double_p2};
    end
  end

  // ECC reports, one per SYMBOL word in error whichever parts failed. The
  // scrub findings of the two parts arrive in the same cycle with the same
  // address, and a part without one shows a clear double flag.
  assign report_push = record_error_p2;
  assign report_data = {key_at[2], SUR_TID_SYMBOL, record_double_p2};

  assign scrub_push = static_scrub_err_valid | reference_scrub_err_valid;
  assign scrub_data = {
    {(16 - SYM_AW) {1'b0}}, static_scrub_err_addr, SUR_TID_SYMBOL, static_scrub_err_double | reference_scrub_err_double
  };
  assign unused_reference_scrub_addr = reference_scrub_err_addr;

  sur_ecc_q #(
      .SOURCES    (REPORT_SOURCES),
      .SCRUBS     (REPORT_SCRUBS),
      .DEPTH      (REPORT_DEPTH),
      .STALL_LEVEL(REPORT_STALL),
      .SCRUB_LEVEL(REPORT_SCRUB_LEVEL)
  ) u_reports (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (report_push),
      .push_data (report_data),
      .scrub_push(scrub_push),
      .scrub_data(scrub_data),
      .scrub_hold(scrub_hold),
      .out_valid (report_valid),
      .out_data  (report),
      .stall     (ari_stall),
      .lost      (unused_report_lost)
  );

  // scrub lap once both tables have ended a walk
  sur_lap_join #(
      .WIDTH(2)
  ) u_lap_join (
      .clk     (clk),
      .rst_n   (rst_n),
      .lap_in  ({reference_scrub_lap, static_scrub_lap}),
      .all_seen(unused_all_seen),
      .lap_out (ari_scrub_lap)
  );

  // outputs
  assign ari_notional_p9 = notional_p9;
  assign ari_price_p9    = operand_at[9];
  assign ari_fail_p10    = fail_q;
  assign ari_reason_p10  = reason_q;
  assign ari_dbe_p10     = dbe_q;
  assign ari_init_done   = static_init_done & reference_init_done;
  assign ari_ctl_done    = ctl_done_q;
  assign ari_ctl_rdata   = {{(SUR_CTL_DATA_W - SUR_SYM_REC_W) {1'b0}}, ctl_rdata_q};
  assign ari_ctl_status  = ctl_status_q;
  assign ari_ecc_valid   = report_valid;
  assign ari_ecc_double  = report_valid & report[SUR_ER_DOUBLE];
  assign ari_ecc_table   = report[SUR_ER_TABLE+:SUR_TID_W];
  assign ari_ecc_addr    = report[SUR_ER_ADDR+:16];

`ifndef SYNTHESIS
  // Read-back of a SYMBOL record for testbenches, on a quiet table
  task peek_symbol;
    input integer symbol;
    output [SUR_SYM_REC_W-1:0] record;
    reg [STATIC_W-1:0] static_part;
    reg [REFERENCE_W-1:0] reference_part;
    begin
      u_symbol.peek_data(symbol, static_part);
      u_reference.peek_data(symbol, reference_part);
      record = {reference_part, static_part};
    end
  endtask
`endif

endmodule
