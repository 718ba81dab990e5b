// Account exposure accumulators of sur_exp
//
// Each account has one exposure record (open buy, open sell, credit use,
// working count and working group) in a sur_tbl. The record read for an
// operation arrives at P8, where the writes still in flight are merged in. At
// P9 we take the record without and with the operation one ahead, whose
// result is that operation's own registered record, and work out the checks
// and the new record on both. Each is done for either commit of the operation
// two ahead, so vdt_commit_p11 only has to pick among finished results. An
// EXPOSURE write is an operation whose new record is write_data, so the
// operations behind it see it through the same forwarding.
module sur_exp_acc (
  clk,
  rst_n,
  read_valid,
  read_reserve,
  read_event,
  read_fill,
  read_set,
  read_account,
  read_buy,
  read_sell,
  read_write,
  write_data,
  group_p5,
  max_buy_p5,
  max_sell_p5,
  credit_limit_p5,
  max_working_p5,
  notional_p9,
  close_p9,
  reserved_p9,
  amount_p9,
  credit_p9,
  credit_high_p9,
  commit_p11,
  own_reason_p9,
  chain_reason_p9,
  own_double_p9,
  chain_double_p9,
  record_p11,
  double_p11,
  single_p11,
  scrub_en,
  scrub_hold,
  scrub_lap,
  err_valid,
  err_addr,
  err_double,
  err_scrub,
  stall_req,
  init_done
);

  parameter ACCOUNTS = 16384;

  `include "sur_defs.vh"

  localparam AW = $clog2(ACCOUNTS);
  localparam READ_STAGE = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam DATA_STAGE = SUR_P_FORWARD - 1;
  localparam HISTORY = SUR_TBL_RD_LAT;
  localparam FIRST_STAGE = READ_STAGE + 1;

  // pipeline record. R_RESERVE marks an operation that writes its record when
  // it commits (an order, a report with an effect or an EXPOSURE write), and
  // R_ORDER the order.
  localparam R_VALID = 0;
  localparam R_RESERVE = 1;
  localparam R_ORDER = 2;
  localparam R_EVENT = 3;
  localparam R_FILL = 4;
  localparam R_SET = 5;
  localparam R_BUY = 6;
  localparam R_SELL = 7;
  localparam R_WRITE = 8;
  localparam R_ACCOUNT = 9;
  localparam REC_W = R_ACCOUNT + AW;

  // limits carried from P5 to P9
  localparam L_BUY = 0;
  localparam L_SELL = L_BUY + SUR_NOTIONAL_W;
  localparam L_CREDIT = L_SELL + SUR_NOTIONAL_W;
  localparam L_WORKING = L_CREDIT + SUR_NOTIONAL_W;
  localparam L_GROUP = L_WORKING + SUR_COUNT_W;
  localparam LIM_W = L_GROUP + SUR_GROUP_W;

  // Limit sums are taken in this many bits, signed. Five 64-bit terms fit,
  // so no sum can wrap.
  localparam SUM_W = SUR_NOTIONAL_W + 4;

  input clk;
  input rst_n;
  input read_valid;
  input read_reserve;
  input read_event;
  input read_fill;
  input read_set;
  input [AW-1:0] read_account;
  input read_buy;
  input read_sell;
  input read_write;
  input [SUR_EXP_W-1:0] write_data;
  input [SUR_GROUP_W-1:0] group_p5;
  input [SUR_NOTIONAL_W-1:0] max_buy_p5;
  input [SUR_NOTIONAL_W-1:0] max_sell_p5;
  input [SUR_NOTIONAL_W-1:0] credit_limit_p5;
  input [SUR_COUNT_W-1:0] max_working_p5;
  input [SUR_NOTIONAL_W-1:0] notional_p9;
  input [1:0] close_p9;
  input [2*SUR_NOTIONAL_W-1:0] reserved_p9;
  input [SUR_NOTIONAL_W-1:0] amount_p9;
  input [SUR_NOTIONAL_W-1:0] credit_p9;
  input credit_high_p9;
  input commit_p11;
  output [SUR_REASON_W-1:0] own_reason_p9;
  output [SUR_REASON_W-1:0] chain_reason_p9;
  output own_double_p9;
  output chain_double_p9;
  output [SUR_EXP_W-1:0] record_p11;
  output double_p11;
  output single_p11;
  input scrub_en;
  input scrub_hold;
  output scrub_lap;
  output err_valid;
  output [AW-1:0] err_addr;
  output err_double;
  output err_scrub;
  output stall_req;
  output init_done;

  function signed [SUM_W-1:0] widen;
    input [SUR_NOTIONAL_W-1:0] value;
    begin
      widen = $signed({{(SUM_W - SUR_NOTIONAL_W) {1'b0}}, value});
    end
  endfunction

  // Record plus deltas, with credit use replaced. The open notional of the
  // side moves by two operands and a carry, so that a release of the
  // reservation less the amount is one three-input add. The deltas are two's
  // complement, so their low bits are enough once the result is known to
  // fit. The group is taken when the count was zero.
  function [SUR_EXP_W-1:0] apply;
    input [SUR_EXP_W-1:0] record;
    input buy;
    input sell;
    input [SUR_NOTIONAL_W-1:0] first;
    input [SUR_NOTIONAL_W-1:0] second;
    input carry;
    input [SUR_COUNT_W-1:0] delta_working;
    input take_group;
    input [SUR_GROUP_W-1:0] group;
    input [SUR_NOTIONAL_W-1:0] credit;
    begin
      apply = record;
      if (buy)
        apply[SUR_EXP_OPEN_BUY+:SUR_NOTIONAL_W] = record[SUR_EXP_OPEN_BUY+:SUR_NOTIONAL_W] + first + second + {
          {(SUR_NOTIONAL_W - 1) {1'b0}}, carry
        };
      if (sell)
        apply[SUR_EXP_OPEN_SELL+:SUR_NOTIONAL_W] = record[SUR_EXP_OPEN_SELL+:SUR_NOTIONAL_W] + first + second + {
          {(SUR_NOTIONAL_W - 1) {1'b0}}, carry
        };
      apply[SUR_EXP_CREDIT+:SUR_NOTIONAL_W] = credit;
      apply[SUR_EXP_WORKING+:SUR_COUNT_W]   = record[SUR_EXP_WORKING+:SUR_COUNT_W] + delta_working;
      if (take_group && record[SUR_EXP_WORKING+:SUR_COUNT_W] == {SUR_COUNT_W{1'b0}})
        apply[SUR_EXP_GROUP+:SUR_GROUP_W] = group;
    end
  endfunction

  // lowest failing reason among the exposure checks
  function [SUR_REASON_W-1:0] reason_of;
    input group_move;
    input working;
    input open_buy;
    input open_sell;
    input credit;
    begin
      if (group_move) reason_of = SUR_RSN_GROUP_MOVE;
      else if (working) reason_of = SUR_RSN_WORKING_LIMIT;
      else if (open_buy) reason_of = SUR_RSN_OPEN_BUY;
      else if (open_sell) reason_of = SUR_RSN_OPEN_SELL;
      else if (credit) reason_of = SUR_RSN_CREDIT;
      else reason_of = SUR_RSN_NONE;
    end
  endfunction

  integer                             i;

  // table ports
  wire                                table_rd_valid;
  wire    [            SUR_EXP_W-1:0] table_rd_data;
  wire                                table_rd_single;
  wire                                table_rd_double;
  wire                                table_wr_en;
  wire    [8*((SUR_EXP_W+63)/64)-1:0] unused_scrub_syndrome;
  wire    [8*((SUR_EXP_W+63)/64)-1:0] unused_err_syndrome;
  wire    [                   AW-1:0] unused_scrub_addr;
  wire                                unused_scrub_valid;
  wire                                unused_scrub_ready;
  wire                                unused_scrub_single;
  wire                                unused_scrub_double;

  // pipeline
  reg     [                REC_W-1:0] rec_q                 [FIRST_STAGE:SUR_P_COMMIT];
  reg     [                LIM_W-1:0] lim_q                 [                     6:9];

  // write record of the operation at P11 and the writes after it
  reg                                 write_q;
  reg     [                   AW-1:0] write_account_q;
  reg     [            SUR_EXP_W-1:0] write_record_q;
  reg                                 hist_valid_q          [             0:HISTORY-1];
  reg     [                   AW-1:0] hist_account_q        [             0:HISTORY-1];
  reg     [            SUR_EXP_W-1:0] hist_record_q         [             0:HISTORY-1];

  // P8
  wire    [                REC_W-1:0] rec8;
  wire    [                   AW-1:0] account8;
  reg     [            SUR_EXP_W-1:0] merged8;
  reg                                 forwarded8;
  wire                                ahead_match8;
  wire                                second_match8;

  // P9
  reg     [            SUR_EXP_W-1:0] merged9_q;
  reg                                 double9_q;
  reg                                 single9_q;
  reg                                 ahead_match9_q;
  reg                                 second_match9_q;
  wire    [                REC_W-1:0] rec9;
  wire    [                REC_W-1:0] rec10;
  wire    [                LIM_W-1:0] lim9;
  wire                                second_write9;
  wire                                ahead_applies9;
  wire                                fill9;
  wire    [          SUR_GROUP_W-1:0] own_group9;
  wire    [       SUR_NOTIONAL_W-1:0] max_buy9;
  wire    [       SUR_NOTIONAL_W-1:0] max_sell9;
  wire    [       SUR_NOTIONAL_W-1:0] credit_limit9;
  wire    [          SUR_COUNT_W-1:0] max_working9;
  wire                                checks9;

  // P10
  reg     [            SUR_EXP_W-1:0] own_record10_q;
  reg     [            SUR_EXP_W-1:0] chain_record10_q;
  reg                                 double10_q;
  reg                                 single10_q;
  reg                                 ahead_match10_q;
  wire                                ahead_write10;

  // P11
  reg                                 double11_q;
  reg                                 single11_q;

  // stage records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = FIRST_STAGE; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= {REC_W{1'b0}};
    end else begin
      rec_q[FIRST_STAGE] <= {
        read_account,
        read_write,
        read_sell,
        read_buy,
        read_set,
        read_fill,
        read_event,
        read_reserve,
        read_reserve | read_event | read_write,
        read_valid
      };
      for (i = FIRST_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= rec_q[i-1];
    end
  end

  always @(posedge clk) begin
    lim_q[6] <= {group_p5, max_working_p5, credit_limit_p5, max_sell_p5, max_buy_p5};
    for (i = 7; i <= 9; i = i + 1) lim_q[i] <= lim_q[i-1];
  end

  // exposure table
  assign table_wr_en = write_q & commit_p11;

  sur_tbl #(
      .DEPTH      (ACCOUNTS),
      .DATA_W     (SUR_EXP_W),
      .BUF_DEPTH  (SUR_TBL_BUF),
      .LATE_WRITES(SUR_TBL_LATE),
      .SCRUB_ALONE(1)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_en            (read_valid),
      .rd_addr          (read_account),
      .rd_valid         (table_rd_valid),
      .rd_data          (table_rd_data),
      .rd_single        (table_rd_single),
      .rd_double        (table_rd_double),
      .wr_en            (table_wr_en),
      .wr_addr          (write_account_q),
      .wr_data          (write_record_q),
      .scrub_en         (scrub_en),
      .scrub_hold       (scrub_hold),
      .scrub_lap        (scrub_lap),
      .scrub_ready      (unused_scrub_ready),
      .scrub_valid      (unused_scrub_valid),
      .scrub_result_addr(unused_scrub_addr),
      .scrub_single     (unused_scrub_single),
      .scrub_double     (unused_scrub_double),
      .scrub_syndrome   (unused_scrub_syndrome),
      .err_valid        (err_valid),
      .err_addr         (err_addr),
      .err_double       (err_double),
      .err_syndrome     (unused_err_syndrome),
      .err_scrub        (err_scrub),
      .stall_req        (stall_req),
      .init_done        (init_done)
  );

  // P8 merge, newest write last
  assign rec8     = rec_q[DATA_STAGE];
  assign account8 = rec8[R_ACCOUNT+:AW];

  always @* begin
    merged8    = table_rd_data;
    forwarded8 = 1'b0;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_valid_q[i] && hist_account_q[i] == account8) begin
        merged8    = hist_record_q[i];
        forwarded8 = 1'b1;
      end
    end
    if (write_q && commit_p11 && write_account_q == account8) begin
      merged8    = write_record_q;
      forwarded8 = 1'b1;
    end
  end

  assign ahead_match8  = rec_q[9][R_ACCOUNT+:AW] == account8;
  assign second_match8 = rec_q[10][R_ACCOUNT+:AW] == account8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      double9_q       <= 1'b0;
      single9_q       <= 1'b0;
      ahead_match9_q  <= 1'b0;
      second_match9_q <= 1'b0;
    end else begin
      double9_q       <= rec8[R_VALID] & table_rd_valid & table_rd_double & ~forwarded8;
      single9_q       <= rec8[R_VALID] & table_rd_valid & table_rd_single & ~forwarded8;
      ahead_match9_q  <= ahead_match8;
      second_match9_q <= second_match8;
    end
  end

  always @(posedge clk) begin
    merged9_q <= merged8;
  end

  // P9. The base is either the merged read or the write of the operation two
  // ahead, whose commit is known only now. We work out both in full and let
  // vdt_commit_p11 pick at the end, so it does not sit in front of the adders.
  assign rec9            = rec_q[9];
  assign rec10           = rec_q[10];
  assign lim9            = lim_q[9];
  assign second_write9   = write_q & commit_p11 & second_match9_q;
  assign ahead_applies9  = ahead_match9_q & rec10[R_RESERVE];

  // A double-bit error in a word that a write ahead replaces decides nothing,
  // and the operation one ahead writes only in the chained state.
  assign own_double_p9   = double9_q & ~second_write9;
  assign chain_double_p9 = own_double_p9 & ~ahead_applies9;

  assign own_group9      = lim9[L_GROUP+:SUR_GROUP_W];
  assign max_buy9        = lim9[L_BUY+:SUR_NOTIONAL_W];
  assign max_sell9       = lim9[L_SELL+:SUR_NOTIONAL_W];
  assign credit_limit9   = lim9[L_CREDIT+:SUR_NOTIONAL_W];
  assign max_working9    = lim9[L_WORKING+:SUR_COUNT_W];
  assign checks9         = rec9[R_VALID] & rec9[R_ORDER];
  assign fill9           = rec9[R_EVENT] & rec9[R_FILL];

  // Deltas of this operation. An event has two versions from sur_wot, the
  // first for the record without the operation one ahead and the second
  // with it, which go with our own and chained results.
  // The close flags from sur_wot arrive late, so each delta is built for
  // either value of its flag and the flag picks the result last.
  genvar v;
  genvar c;
  generate
    for (v = 0; v < 2; v = v + 1) begin : gen_delta
      for (c = 0; c < 2; c = c + 1) begin : gen_close
        wire close = rec9[R_EVENT] & (c == 1);
        wire set = rec9[R_EVENT] & rec9[R_SET] & ~close;
        wire release_amount = fill9 & ~close;
        wire [SUR_NOTIONAL_W-1:0] reserved = reserved_p9[v*SUR_NOTIONAL_W+:SUR_NOTIONAL_W];

        // An order adds its notional. A report subtracts the reservation, or
        // the amount, or the reservation and adds the amount back.
        wire carry = close | release_amount | set;
        wire [SUR_NOTIONAL_W-1:0] first = rec9[R_ORDER] ? notional_p9
                                        : (close | set) ? ~reserved
                                        : release_amount ? ~amount_p9
                                        : {SUR_NOTIONAL_W{1'b0}};
        wire [SUR_NOTIONAL_W-1:0] second = set ? amount_p9 : {SUR_NOTIONAL_W{1'b0}};
        wire [SUR_COUNT_W-1:0] working = rec9[R_ORDER] ? {{(SUR_COUNT_W - 1) {1'b0}}, 1'b1}
                                       : close ? {SUR_COUNT_W{1'b1}}
                                       : {SUR_COUNT_W{1'b0}};
      end
    end
  endgenerate

  // Index b is the commit of the operation two ahead, and index v whether
  // the operation one ahead is applied. Its record for our b is its own
  // result picked the same way.
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : gen_base
      wire [SUR_EXP_W-1:0] base;
      wire [SUR_EXP_W-1:0] ahead = (b == 1) ? chain_record10_q : own_record10_q;

      if (b == 0) begin : gen_read
        assign base = merged9_q;
      end else begin : gen_written
        assign base = (write_q & second_match9_q) ? write_record_q : merged9_q;
      end

      for (v = 0; v < 2; v = v + 1) begin : gen_version
        wire [SUR_EXP_W-1:0] start = (v == 1 && ahead_applies9) ? ahead : base;
        wire [SUR_NOTIONAL_W-1:0] open_buy = start[SUR_EXP_OPEN_BUY+:SUR_NOTIONAL_W];
        wire [SUR_NOTIONAL_W-1:0] open_sell = start[SUR_EXP_OPEN_SELL+:SUR_NOTIONAL_W];
        wire [SUR_NOTIONAL_W-1:0] credit = start[SUR_EXP_CREDIT+:SUR_NOTIONAL_W];
        wire [SUR_COUNT_W-1:0] working = start[SUR_EXP_WORKING+:SUR_COUNT_W];
        wire [SUR_GROUP_W-1:0] group = start[SUR_EXP_GROUP+:SUR_GROUP_W];

        wire group_move = (working != {SUR_COUNT_W{1'b0}}) & (group != own_group9);

        // working + 1 > max, so working >= max
        wire working_fail = working >= max_working9;

        // Each check is the sign of limit - (value + notional).
        wire signed [SUM_W-1:0] buy_room = widen(max_buy9) - widen(open_buy) - widen(notional_p9);
        wire signed [SUM_W-1:0] sell_room = widen(max_sell9) - widen(open_sell) - widen(notional_p9);
        wire signed [SUM_W-1:0] credit_room = widen(
            credit_limit9
        ) - widen(
            credit
        ) - widen(
            open_buy
        ) - widen(
            open_sell
        ) - widen(
            notional_p9
        );

        wire [SUR_REASON_W-1:0] reason = checks9 ? reason_of(
            group_move,
            working_fail,
            rec9[R_BUY] & buy_room[SUM_W-1],
            rec9[R_SELL] & sell_room[SUM_W-1],
            credit_room[SUM_W-1]
        ) : SUR_RSN_NONE;

        // credit use of a fill, saturating
        wire [SUR_NOTIONAL_W:0] credit_sum = {1'b0, credit} + {1'b0, credit_p9};
        wire [SUR_NOTIONAL_W-1:0] credit_next = (credit_high_p9 | credit_sum[SUR_NOTIONAL_W]) ?
            {SUR_NOTIONAL_W{1'b1}} : credit_sum[SUR_NOTIONAL_W-1:0];

        wire [SUR_EXP_W-1:0] open_record = apply(
            start,
            rec9[R_BUY],
            rec9[R_SELL],
            gen_delta[v].gen_close[0].first,
            gen_delta[v].gen_close[0].second,
            gen_delta[v].gen_close[0].carry,
            gen_delta[v].gen_close[0].working,
            rec9[R_ORDER],
            own_group9,
            fill9 ? credit_next : credit
        );
        wire [SUR_EXP_W-1:0] closed_record = apply(
            start,
            rec9[R_BUY],
            rec9[R_SELL],
            gen_delta[v].gen_close[1].first,
            gen_delta[v].gen_close[1].second,
            gen_delta[v].gen_close[1].carry,
            gen_delta[v].gen_close[1].working,
            rec9[R_ORDER],
            own_group9,
            fill9 ? credit_next : credit
        );
        wire [SUR_EXP_W-1:0] record = close_p9[v] ? closed_record : open_record;
      end
    end
  endgenerate

  assign own_reason_p9   = commit_p11 ? gen_base[1].gen_version[0].reason : gen_base[0].gen_version[0].reason;
  assign chain_reason_p9 = commit_p11 ? gen_base[1].gen_version[1].reason : gen_base[0].gen_version[1].reason;

  // an EXPOSURE write takes its record whole
  always @(posedge clk) begin
    if (rec9[R_WRITE]) begin
      own_record10_q   <= write_data;
      chain_record10_q <= write_data;
    end else begin
      own_record10_q   <= commit_p11 ? gen_base[1].gen_version[0].record : gen_base[0].gen_version[0].record;
      chain_record10_q <= commit_p11 ? gen_base[1].gen_version[1].record : gen_base[0].gen_version[1].record;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      double10_q      <= 1'b0;
      single10_q      <= 1'b0;
      ahead_match10_q <= 1'b0;
    end else begin
      double10_q      <= own_double_p9;
      single10_q      <= single9_q & ~second_write9;
      ahead_match10_q <= ahead_match9_q;
    end
  end

  // P10: pick the state by the commit of the operation ahead. A control read
  // reports no error on a word that operation has just rewritten.
  assign ahead_write10 = write_q & commit_p11 & ahead_match10_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q         <= 1'b0;
      write_account_q <= {AW{1'b0}};
      double11_q      <= 1'b0;
      single11_q      <= 1'b0;
    end else begin
      write_q         <= rec10[R_VALID] & rec10[R_RESERVE];
      write_account_q <= rec10[R_ACCOUNT+:AW];
      double11_q      <= double10_q & ~ahead_write10;
      single11_q      <= single10_q & ~ahead_write10;
    end
  end

  always @(posedge clk) begin
    write_record_q <= commit_p11 ? chain_record10_q : own_record10_q;
  end

  // P11 write history for the P8 merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HISTORY; i = i + 1) begin
        hist_valid_q[i]   <= 1'b0;
        hist_account_q[i] <= {AW{1'b0}};
      end
    end else begin
      hist_valid_q[0]   <= table_wr_en;
      hist_account_q[0] <= write_account_q;
      for (i = 1; i < HISTORY; i = i + 1) begin
        hist_valid_q[i]   <= hist_valid_q[i-1];
        hist_account_q[i] <= hist_account_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    hist_record_q[0] <= write_record_q;
    for (i = 1; i < HISTORY; i = i + 1) hist_record_q[i] <= hist_record_q[i-1];
  end

  assign record_p11 = write_record_q;
  assign double_p11 = double11_q;
  assign single_p11 = single11_q;

endmodule
