// Account-symbol positions of sur_exp
//
// Positions are placed by two-choice hashing: two sub-tables, each a sur_tbl of
// POS_SETS words, and each word one set of four ways (valid, key and the
// position record: net, open buy, open sell, locate and open short). An
// operation reads both candidate sets, merges the sets that operations ahead
// of it wrote, and at P9 finds its key or the way a new key takes, on the
// merged state and on the state after the operation one ahead. P10 picks one
// by that operation's commit and builds the set to write.
// An execution report only changes a key it finds and never claims a way. A
// POSITION write claims a way as an order does, or rewrites a set that reads
// with a double-bit error from scratch. A LOCATE command adds to the locate
// of a key it finds in a clean set, or claims a way when no set has a
// double-bit error, and otherwise writes nothing.
module sur_exp_pos (
  clk,
  rst_n,
  read_valid,
  read_reserve,
  read_event,
  read_fill,
  read_set,
  read_key,
  read_set0,
  read_set1,
  read_buy,
  read_sell,
  read_short,
  read_qty,
  read_write,
  read_locate,
  write_data,
  locate_delta,
  max_position_p5,
  long_sale_p5,
  close_p9,
  leaves_p9,
  commit_p11,
  own_reason_p9,
  chain_reason_p9,
  own_double_p9,
  chain_double_p9,
  found_p11,
  missing_p11,
  write_p11,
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

  parameter POS_SETS = 16384;

  `include "sur_defs.vh"

  localparam SET_W = $clog2(POS_SETS);
  localparam KEY_W = SUR_SYM_W + SUR_ACCT_W;
  localparam WAYS = SUR_POS_WAYS;
  localparam WAY_BITS = $clog2(SUR_POS_WAYS);
  localparam SLOTS = 2 * WAYS;
  localparam LOC_W = 1 + WAY_BITS;
  localparam READ_STAGE = SUR_P_FORWARD - 1 - SUR_TBL_RD_LAT;
  localparam DATA_STAGE = SUR_P_FORWARD - 1;
  localparam HISTORY = SUR_TBL_RD_LAT;
  localparam FIRST_STAGE = READ_STAGE + 1;

  // one way of a set word
  localparam W_VALID = 0;
  localparam W_KEY = 1;
  localparam W_NET = W_KEY + KEY_W;
  localparam W_BUY = W_NET + SUR_POSITION_W;
  localparam W_SELL = W_BUY + SUR_POSITION_W;
  localparam W_LOCATE = W_SELL + SUR_POSITION_W;
  localparam W_SHORT = W_LOCATE + SUR_LOCATE_W;
  localparam WAY_W = W_SHORT + SUR_OPEN_SHORT_W;
  localparam SET_DATA_W = WAYS * WAY_W;

  // pipeline record
  localparam R_VALID = 0;
  localparam R_RESERVE = 1;
  localparam R_EVENT = 2;
  localparam R_FILL = 3;
  localparam R_SET = 4;
  localparam R_BUY = 5;
  localparam R_SELL = 6;
  localparam R_WRITE = 7;
  localparam R_SHORT = 8;
  localparam R_LOCATE = 9;
  localparam R_QTY = 10;
  localparam R_KEY = R_QTY + SUR_QTY_W;
  localparam R_SET0 = R_KEY + KEY_W;
  localparam R_SET1 = R_SET0 + SET_W;
  localparam REC_W = R_SET1 + SET_W;

  // Position sums are signed and two bits wider than a 64-bit field plus
  // its sign, so -net + open quantity + quantity cannot wrap.
  localparam SUM_W = SUR_POSITION_W + 3;

  // locate less open short, and a locate with its delta before saturation
  localparam LOCATE_SUM_W = SUR_LOCATE_W + 2;

  input clk;
  input rst_n;
  input read_valid;
  input read_reserve;
  input read_event;
  input read_fill;
  input read_set;
  input [KEY_W-1:0] read_key;
  input [SET_W-1:0] read_set0;
  input [SET_W-1:0] read_set1;
  input read_buy;
  input read_sell;
  input read_short;
  input [SUR_QTY_W-1:0] read_qty;
  input read_write;
  input read_locate;
  input [SUR_POS_W-1:0] write_data;
  input [SUR_LOCATE_W-1:0] locate_delta;
  input [SUR_POSITION_W-1:0] max_position_p5;
  input long_sale_p5;
  input [1:0] close_p9;
  input [2*SUR_QTY_W-1:0] leaves_p9;
  input commit_p11;
  output [SUR_REASON_W-1:0] own_reason_p9;
  output [SUR_REASON_W-1:0] chain_reason_p9;
  output own_double_p9;
  output chain_double_p9;
  output found_p11;
  output missing_p11;
  output write_p11;
  output [SUR_POS_W-1:0] record_p11;
  output double_p11;
  output single_p11;
  input scrub_en;
  input scrub_hold;
  output [1:0] scrub_lap;
  output [1:0] err_valid;
  output [2*SET_W-1:0] err_addr;
  output [1:0] err_double;
  output [1:0] err_scrub;
  output stall_req;
  output init_done;

  // free way: the sub-table with fewer taken ways, ties to sub-table 0, then
  // the lowest free way
  function [LOC_W-1:0] place;
    input [SLOTS-1:0] taken;
    integer way;
    integer count0;
    integer count1;
    reg [WAYS-1:0] free;
    begin
      count0 = 0;
      count1 = 0;
      for (way = 0; way < WAYS; way = way + 1) begin
        count0 = count0 + taken[way];
        count1 = count1 + taken[WAYS+way];
      end
      place[LOC_W-1]      = (count1 < count0);
      free                = place[LOC_W-1] ? ~taken[SLOTS-1:WAYS] : ~taken[WAYS-1:0];
      place[WAY_BITS-1:0] = {WAY_BITS{1'b0}};
      for (way = WAYS - 1; way >= 0; way = way - 1) begin
        if (free[way]) place[WAY_BITS-1:0] = way[WAY_BITS-1:0];
      end
    end
  endfunction

  function [WAYS-1:0] valid_of;
    input [SET_DATA_W-1:0] data;
    integer way;
    begin
      valid_of = {WAYS{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) valid_of[way] = data[way*WAY_W+W_VALID];
    end
  endfunction

  function [SLOTS-1:0] slot_of;
    input [LOC_W-1:0] location;
    begin
      slot_of           = {SLOTS{1'b0}};
      slot_of[location] = 1'b1;
    end
  endfunction

  function signed [SUM_W-1:0] widen;
    input [SUR_POSITION_W-1:0] value;
    begin
      widen = $signed({{(SUM_W - SUR_POSITION_W) {1'b0}}, value});
    end
  endfunction

  function signed [SUM_W-1:0] widen_signed;
    input [SUR_POSITION_W-1:0] value;
    begin
      widen_signed = {{(SUM_W - SUR_POSITION_W) {value[SUR_POSITION_W-1]}}, value};
    end
  endfunction

  // buy: net + open buy; sell: -net + open sell
  function signed [SUM_W-1:0] exposure_of;
    input [SUR_POS_LOCATE-1:0] record;
    input buy;
    begin
      if (buy)
        exposure_of = widen_signed(
            record[SUR_POS_NET+:SUR_POSITION_W]
        ) + widen(
            record[SUR_POS_OPEN_BUY+:SUR_POSITION_W]
        );
      else
        exposure_of = widen(
            record[SUR_POS_OPEN_SELL+:SUR_POSITION_W]
        ) - widen_signed(
            record[SUR_POS_NET+:SUR_POSITION_W]
        );
    end
  endfunction

  // locate less open short
  function signed [LOCATE_SUM_W-1:0] locate_room_of;
    input [SUR_LOCATE_W-1:0] locate;
    input [SUR_OPEN_SHORT_W-1:0] open_short;
    begin
      locate_room_of = {{(LOCATE_SUM_W - SUR_LOCATE_W) {locate[SUR_LOCATE_W-1]}}, locate}
          - {{(LOCATE_SUM_W - SUR_OPEN_SHORT_W) {1'b0}}, open_short};
    end
  endfunction

  // shares held for long sales: net less the open sell quantity of long sales
  function signed [SUM_W-1:0] holding_of;
    input [SUR_POSITION_W-1:0] net;
    input [SUR_POSITION_W-1:0] open_sell;
    input [SUR_OPEN_SHORT_W-1:0] open_short;
    begin
      holding_of = widen_signed(net) + $signed({{(SUM_W - SUR_OPEN_SHORT_W) {1'b0}}, open_short}) - widen(open_sell);
    end
  endfunction

  // locate plus a signed delta, held at the ends of its range
  function [SUR_LOCATE_W-1:0] locate_after;
    input [SUR_LOCATE_W-1:0] locate;
    input [SUR_LOCATE_W:0] delta;
    reg signed [LOCATE_SUM_W-1:0] sum;
    begin
      sum = $signed({{(LOCATE_SUM_W - SUR_LOCATE_W) {locate[SUR_LOCATE_W-1]}}, locate}) +
          $signed({{(LOCATE_SUM_W - SUR_LOCATE_W - 1) {delta[SUR_LOCATE_W]}}, delta});
      if (sum[LOCATE_SUM_W-1] && !(&sum[LOCATE_SUM_W-2:SUR_LOCATE_W-1])) locate_after = SUR_LOCATE_MIN;
      else if (!sum[LOCATE_SUM_W-1] && (|sum[LOCATE_SUM_W-2:SUR_LOCATE_W-1])) locate_after = SUR_LOCATE_MAX;
      else locate_after = sum[SUR_LOCATE_W-1:0];
    end
  endfunction

  // position record plus the low bits of two's complement deltas: the open
  // quantity of the side, and for a short sale the open short too, moved by
  // two operands and a carry, and the locate replaced
  function [SUR_POS_W-1:0] apply;
    input [SUR_POS_W-1:0] record;
    input [SUR_POSITION_W-1:0] delta_net;
    input buy;
    input sell;
    input short;
    input [SUR_POSITION_W-1:0] first;
    input [SUR_POSITION_W-1:0] second;
    input carry;
    input [SUR_LOCATE_W-1:0] locate;
    begin
      apply                               = record;
      apply[SUR_POS_NET+:SUR_POSITION_W]  = record[SUR_POS_NET+:SUR_POSITION_W] + delta_net;
      apply[SUR_POS_LOCATE+:SUR_LOCATE_W] = locate;
      if (short)
        apply[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W] = record[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W]
            + first[SUR_OPEN_SHORT_W-1:0] + second[SUR_OPEN_SHORT_W-1:0] + {{(SUR_OPEN_SHORT_W - 1) {1'b0}}, carry};
      if (buy)
        apply[SUR_POS_OPEN_BUY+:SUR_POSITION_W] = record[SUR_POS_OPEN_BUY+:SUR_POSITION_W] + first + second + {
          {(SUR_POSITION_W - 1) {1'b0}}, carry
        };
      if (sell)
        apply[SUR_POS_OPEN_SELL+:SUR_POSITION_W] = record[SUR_POS_OPEN_SELL+:SUR_POSITION_W] + first + second + {
          {(SUR_POSITION_W - 1) {1'b0}}, carry
        };
    end
  endfunction

  integer i;
  integer s;
  integer w;
  genvar g;

  // table ports, one sur_tbl per sub-table
  wire        [               1:0] table_rd_valid;
  wire        [  2*SET_DATA_W-1:0] table_rd_data;
  wire        [               1:0] table_rd_single;
  wire        [               1:0] table_rd_double;
  wire        [               1:0] table_wr_en;
  wire        [               1:0] table_stall;
  wire        [               1:0] table_init_done;

  // pipeline
  reg         [         REC_W-1:0] rec_q              [FIRST_STAGE:SUR_P_COMMIT];
  reg         [SUR_POSITION_W-1:0] max_position_q     [                     6:8];
  reg                              long_sale_q        [                     6:9];

  // write record of the operation at P11 and the writes after it
  reg                              write_q;
  reg                              write_sub_q;
  reg         [         SET_W-1:0] write_set_q;
  reg         [      WAY_BITS-1:0] write_way_q;
  reg         [    SET_DATA_W-1:0] write_data_q;
  reg         [     SUR_POS_W-1:0] write_record_q;
  reg                              write_wipe_q;
  reg                              found11_q;
  reg                              missing11_q;
  reg                              double11_q;
  reg                              single11_q;
  reg                              hist_valid_q       [             0:HISTORY-1];
  reg                              hist_sub_q         [             0:HISTORY-1];
  reg         [         SET_W-1:0] hist_set_q         [             0:HISTORY-1];
  reg         [    SET_DATA_W-1:0] hist_data_q        [             0:HISTORY-1];

  // P8
  wire        [         REC_W-1:0] rec8;
  wire        [         REC_W-1:0] ahead8;
  wire        [         KEY_W-1:0] key8;
  wire        [         SET_W-1:0] set8               [                     0:1];
  reg         [    SET_DATA_W-1:0] merged8            [                     0:1];
  reg         [               1:0] forwarded8;
  reg         [         SLOTS-1:0] taken8;
  reg         [         SLOTS-1:0] match8;
  reg                              hit8;
  reg         [         LOC_W-1:0] hit_location8;
  reg         [     SUR_POS_W-1:0] hit_record8;
  wire                             ahead_key8;
  reg signed  [         SUM_W-1:0] room8_q;
  wire        [         SUM_W-1:0] limit7;
  wire        [       SUR_QTY_W:0] room_low7;

  // P9
  reg         [    SET_DATA_W-1:0] merged9_q          [                     0:1];
  reg         [               1:0] double9_q;
  reg         [               1:0] single9_q;
  reg         [         SLOTS-1:0] taken9_q;
  reg                              hit9_q;
  reg         [         LOC_W-1:0] hit_location9_q;
  reg         [     SUR_POS_W-1:0] hit_record9_q;
  reg                              ahead_key9_q;
  reg                              second_key9_q;
  reg         [               1:0] ahead_set9_q;
  reg signed  [         SUM_W-1:0] room9_q;
  wire        [         REC_W-1:0] rec9;
  wire        [         REC_W-1:0] rec10;
  wire        [         SET_W-1:0] set9               [                     0:1];
  wire        [               1:0] second_set9;
  wire                             second_key9;
  wire                             second_wipe9;
  wire        [               1:0] own_double_sub9;
  wire        [               1:0] chain_double_sub9;
  wire        [    SET_DATA_W-1:0] merged9            [                     0:1];
  wire        [         SLOTS-1:0] taken9;
  wire                             hit9;
  wire        [         LOC_W-1:0] hit_location9;
  wire        [     SUR_POS_W-1:0] hit_record9;
  wire        [     SUR_POS_W-1:0] base_record9;
  wire        [         LOC_W-1:0] ahead_location9;
  wire                             ahead_writes9;
  wire                             ahead_wipe9;
  wire                             ahead_set9;
  wire                             ahead_key9;
  wire        [         SLOTS-1:0] ahead_slot9;
  wire        [         SLOTS-1:0] chain_taken9;
  wire                             hit_kept9;
  wire                             chain_hit9;
  wire        [         LOC_W-1:0] chain_free9;
  wire        [         LOC_W-1:0] own_bad9;
  wire        [         LOC_W-1:0] chain_bad9;
  wire        [         LOC_W-1:0] own_pick9;
  wire        [         LOC_W-1:0] chain_pick9;
  wire                             own_wipe9;
  wire                             chain_wipe9;
  wire        [         LOC_W-1:0] own_location9;
  wire        [         LOC_W-1:0] chain_location9;
  wire                             own_full9;
  wire                             chain_full9;
  wire        [     SUR_POS_W-1:0] ahead_record9;
  wire                             ahead_found9;
  wire        [     SUR_POS_W-1:0] chain_start9;
  wire                             own_position9;
  wire                             chain_position9;
  wire                             fill9;
  wire        [SUR_POSITION_W-1:0] net_delta9;
  wire        [     SUR_POS_W-1:0] own_record9;
  wire        [     SUR_POS_W-1:0] chain_record9;
  wire                             checks9;
  wire                             long9;
  wire signed [  LOCATE_SUM_W-1:0] locate_qty9;
  wire signed [         SUM_W-1:0] long_qty9;
  wire                             own_locate9;
  wire                             chain_locate9;
  wire                             own_long9;
  wire                             chain_long9;
  wire                             own_claim9;
  wire                             chain_claim9;
  wire                             own_add9;
  wire                             chain_add9;
  wire        [    SUR_LOCATE_W:0] locate_delta9;
  wire        [  SUR_LOCATE_W-1:0] own_locate_next9;
  wire        [  SUR_LOCATE_W-1:0] chain_locate_next9;

  // P10
  reg         [    SET_DATA_W-1:0] merged10_q         [                     0:1];
  reg         [         LOC_W-1:0] own_location10_q;
  reg         [         LOC_W-1:0] chain_location10_q;
  reg         [     SUR_POS_W-1:0] own_record10_q;
  reg         [     SUR_POS_W-1:0] chain_record10_q;
  reg                              own_found10_q;
  reg                              chain_found10_q;
  reg                              own_missing10_q;
  reg                              chain_missing10_q;
  reg                              own_wipe10_q;
  reg                              chain_wipe10_q;
  reg         [               1:0] double10_q;
  reg         [               1:0] single10_q;
  wire        [               1:0] ahead_write10;
  wire        [         LOC_W-1:0] location10;
  wire        [         SET_W-1:0] set10;
  wire        [     SUR_POS_W-1:0] record10;
  wire                             ahead_set10;
  wire                             found10;
  wire                             missing10;
  wire                             wipe10;
  wire        [    SET_DATA_W-1:0] base_data10;
  reg         [    SET_DATA_W-1:0] write_data10;

  // stage records
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = FIRST_STAGE; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= {REC_W{1'b0}};
    end else begin
      rec_q[FIRST_STAGE] <= {
        read_set1,
        read_set0,
        read_key,
        read_qty,
        read_locate,
        read_short,
        read_write,
        read_sell,
        read_buy,
        read_set,
        read_fill,
        read_event,
        read_reserve,
        read_valid
      };
      for (i = FIRST_STAGE + 1; i <= SUR_P_COMMIT; i = i + 1) rec_q[i] <= rec_q[i-1];
    end
  end

  always @(posedge clk) begin
    max_position_q[6] <= max_position_p5;
    max_position_q[7] <= max_position_q[6];
    max_position_q[8] <= max_position_q[7];
    long_sale_q[6]    <= long_sale_p5;
    long_sale_q[7]    <= long_sale_q[6];
    long_sale_q[8]    <= long_sale_q[7];
    long_sale_q[9]    <= long_sale_q[8];
  end

  // sub-tables
  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_sub
      localparam [0:0] SUB = g;
      wire [8*((SET_DATA_W+63)/64)-1:0] unused_scrub_syndrome;
      wire [8*((SET_DATA_W+63)/64)-1:0] unused_err_syndrome;
      wire [SET_W-1:0] unused_scrub_addr;
      wire unused_scrub_valid;
      wire unused_scrub_ready;
      wire unused_scrub_single;
      wire unused_scrub_double;

      assign table_wr_en[g] = write_q & commit_p11 & (write_sub_q == SUB);

      sur_tbl #(
          .DEPTH      (POS_SETS),
          .DATA_W     (SET_DATA_W),
          .BUF_DEPTH  (SUR_TBL_BUF),
          .LATE_WRITES(SUR_TBL_LATE),
          .SCRUB_ALONE(1)
      ) u_table (
          .clk              (clk),
          .rst_n            (rst_n),
          .rd_en            (read_valid),
          .rd_addr          (SUB ? read_set1 : read_set0),
          .rd_valid         (table_rd_valid[g]),
          .rd_data          (table_rd_data[g*SET_DATA_W+:SET_DATA_W]),
          .rd_single        (table_rd_single[g]),
          .rd_double        (table_rd_double[g]),
          .wr_en            (table_wr_en[g]),
          .wr_addr          (write_set_q),
          .wr_data          (write_data_q),
          .scrub_en         (scrub_en),
          .scrub_hold       (scrub_hold),
          .scrub_lap        (scrub_lap[g]),
          .scrub_ready      (unused_scrub_ready),
          .scrub_valid      (unused_scrub_valid),
          .scrub_result_addr(unused_scrub_addr),
          .scrub_single     (unused_scrub_single),
          .scrub_double     (unused_scrub_double),
          .scrub_syndrome   (unused_scrub_syndrome),
          .err_valid        (err_valid[g]),
          .err_addr         (err_addr[g*SET_W+:SET_W]),
          .err_double       (err_double[g]),
          .err_syndrome     (unused_err_syndrome),
          .err_scrub        (err_scrub[g]),
          .stall_req        (table_stall[g]),
          .init_done        (table_init_done[g])
      );
    end
  endgenerate

  assign stall_req = |table_stall;
  assign init_done = &table_init_done;

  // P8 merge of the sets written by operations ahead, newest last
  assign rec8      = rec_q[DATA_STAGE];
  assign ahead8    = rec_q[9];
  assign key8      = rec8[R_KEY+:KEY_W];
  assign set8[0]   = rec8[R_SET0+:SET_W];
  assign set8[1]   = rec8[R_SET1+:SET_W];

  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      merged8[s]    = table_rd_data[s*SET_DATA_W+:SET_DATA_W];
      forwarded8[s] = 1'b0;
      for (i = HISTORY - 1; i >= 0; i = i - 1) begin
        if (hist_valid_q[i] && hist_sub_q[i] == s[0] && hist_set_q[i] == set8[s]) begin
          merged8[s]    = hist_data_q[i];
          forwarded8[s] = 1'b1;
        end
      end
      if (write_q && commit_p11 && write_sub_q == s[0] && write_set_q == set8[s]) begin
        merged8[s]    = write_data_q;
        forwarded8[s] = 1'b1;
      end
    end
  end

  // ways taken and the way holding the key
  always @* begin
    hit8          = 1'b0;
    hit_location8 = {LOC_W{1'b0}};
    hit_record8   = {SUR_POS_W{1'b0}};
    for (s = 0; s < 2; s = s + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        taken8[s*WAYS+w] = merged8[s][w*WAY_W+W_VALID];
        match8[s*WAYS+w] = merged8[s][w*WAY_W+W_VALID] & (merged8[s][w*WAY_W+W_KEY+:KEY_W] == key8);
      end
    end
    for (s = 1; s >= 0; s = s - 1) begin
      for (w = WAYS - 1; w >= 0; w = w - 1) begin
        if (match8[s*WAYS+w]) begin
          hit8          = 1'b1;
          hit_location8 = {s[0], w[WAY_BITS-1:0]};
          hit_record8   = merged8[s][w*WAY_W+W_NET+:SUR_POS_W];
        end
      end
    end
  end

  // Room under the position limit. An operation one ahead on the same key
  // changes the record we check, not the room. The room is taken from P7, so
  // that its subtract does not share a cycle with the fan-out of the quantity.
  assign ahead_key8 = (ahead8[R_RESERVE] | ahead8[R_EVENT] | ahead8[R_WRITE] | ahead8[R_LOCATE])
                    & (ahead8[R_KEY+:KEY_W] == key8);

  // The quantity fills only the low part of the sum, so its borrow picks
  // the high part of the limit or that less one. Written as one subtract,
  // synthesis made it a single carry chain that took the whole cycle.
  assign limit7 = widen_signed(max_position_q[7]);
  assign room_low7 = {1'b0, limit7[SUR_QTY_W-1:0]} - {1'b0, rec_q[7][R_QTY+:SUR_QTY_W]};

  always @(posedge clk) begin
    room8_q <= {
      room_low7[SUR_QTY_W] ? limit7[SUM_W-1:SUR_QTY_W] - 1'b1 : limit7[SUM_W-1:SUR_QTY_W], room_low7[SUR_QTY_W-1:0]
    };
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      double9_q       <= 2'b00;
      single9_q       <= 2'b00;
      taken9_q        <= {SLOTS{1'b0}};
      hit9_q          <= 1'b0;
      hit_location9_q <= {LOC_W{1'b0}};
      ahead_key9_q    <= 1'b0;
      second_key9_q   <= 1'b0;
      ahead_set9_q    <= 2'b00;
    end else begin
      double9_q       <= {2{rec8[R_VALID]}} & table_rd_valid & table_rd_double & ~forwarded8;
      single9_q       <= {2{rec8[R_VALID]}} & table_rd_valid & table_rd_single & ~forwarded8;
      taken9_q        <= taken8;
      hit9_q          <= hit8;
      hit_location9_q <= hit_location8;
      ahead_key9_q    <= ahead_key8;
      second_key9_q   <= rec_q[10][R_KEY+:KEY_W] == key8;
      ahead_set9_q[0] <= ahead8[R_SET0+:SET_W] == set8[0];
      ahead_set9_q[1] <= ahead8[R_SET1+:SET_W] == set8[1];
    end
  end

  always @(posedge clk) begin
    merged9_q[0]  <= merged8[0];
    merged9_q[1]  <= merged8[1];
    hit_record9_q <= hit_record8;
    room9_q       <= room8_q;
  end

  // P9: the set written by the operation two ahead
  assign rec9 = rec_q[9];
  assign rec10 = rec_q[10];
  assign set9[0] = rec9[R_SET0+:SET_W];
  assign set9[1] = rec9[R_SET1+:SET_W];

  assign second_set9[0] = write_q & commit_p11 & ~write_sub_q & (write_set_q == set9[0]);
  assign second_set9[1] = write_q & commit_p11 & write_sub_q & (write_set_q == set9[1]);
  assign second_key9 = write_q & commit_p11 & second_key9_q;

  // A set rewritten whole loses the key we found in it.
  assign merged9[0] = second_set9[0] ? write_data_q : merged9_q[0];
  assign merged9[1] = second_set9[1] ? write_data_q : merged9_q[1];
  assign taken9[WAYS-1:0] = second_set9[0] ? valid_of(write_data_q) : taken9_q[WAYS-1:0];
  assign taken9[SLOTS-1:WAYS] = second_set9[1] ? valid_of(write_data_q) : taken9_q[SLOTS-1:WAYS];
  assign second_wipe9 = write_wipe_q & second_set9[hit_location9_q[LOC_W-1]];
  assign hit9 = second_key9 | (hit9_q & ~second_wipe9);
  assign hit_location9 = second_key9 ? {write_sub_q, write_way_q} : hit_location9_q;
  assign hit_record9 = second_key9 ? write_record_q : hit_record9_q;
  assign base_record9 = hit9 ? hit_record9 : {SUR_POS_W{1'b0}};

  // The operation one ahead has its final location only now, picked by the
  // commit of the one two ahead. A way it claims in our set is taken in the
  // chained state, and with the same key we find the key where it put it.
  assign ahead_location9 = commit_p11 ? chain_location10_q : own_location10_q;
  assign ahead_found9 = commit_p11 ? chain_found10_q : own_found10_q;
  assign ahead_wipe9 = commit_p11 ? chain_wipe10_q : own_wipe10_q;
  assign ahead_writes9 = rec10[R_RESERVE] | ((rec10[R_WRITE] | rec10[R_LOCATE]) & ahead_found9);
  assign ahead_set9 = ahead_writes9 & ahead_set9_q[ahead_location9[LOC_W-1]];
  assign ahead_key9 = ahead_key9_q & (rec10[R_RESERVE] | ahead_found9);
  assign ahead_slot9 = slot_of(ahead_location9);
  assign hit_kept9 = hit9 & ~(ahead_set9 & ahead_wipe9 & (ahead_location9[LOC_W-1] == hit_location9[LOC_W-1]));

  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_chain_taken
      localparam [0:0] SUB = g;
      wire ahead_here = ahead_set9 & (ahead_location9[LOC_W-1] == SUB);
      wire [WAYS-1:0] kept = (ahead_here & ahead_wipe9) ? {WAYS{1'b0}} : taken9[g*WAYS+:WAYS];
      wire [WAYS-1:0] claimed = ahead_here ? ahead_slot9[g*WAYS+:WAYS] : {WAYS{1'b0}};

      assign chain_taken9[g*WAYS+:WAYS] = kept | claimed;
      assign chain_double_sub9[g]       = own_double_sub9[g] & ~ahead_here;
    end
  endgenerate

  // A double-bit error in a set that a write ahead replaces decides nothing.
  assign own_double_sub9 = double9_q & ~second_set9;
  assign own_double_p9 = |own_double_sub9;
  assign chain_double_p9 = |chain_double_sub9;

  assign own_full9 = ~hit9 & (&taken9);
  assign chain_full9 = ~chain_hit9 & (&chain_taken9);

  // Way of the key or the way a new key takes. A key we do not find may sit
  // unseen in a set with a double-bit error, so a POSITION write then takes
  // that set, sub-table 0 first, and rewrites it whole with the key in way 0.
  assign chain_free9 = place(chain_taken9);
  assign own_bad9 = {~own_double_sub9[0], {WAY_BITS{1'b0}}};
  assign chain_bad9 = {~chain_double_sub9[0], {WAY_BITS{1'b0}}};
  assign own_pick9 = hit9 ? hit_location9 : (own_full9 | own_double_p9) ? own_bad9 : place(taken9);
  assign chain_pick9 = hit_kept9 ? hit_location9
                     : ahead_key9 ? ahead_location9
                     : (chain_full9 | chain_double_p9) ? chain_bad9
                     : chain_free9;
  assign own_wipe9 = rec9[R_WRITE] & own_double_sub9[own_pick9[LOC_W-1]];
  assign chain_wipe9 = rec9[R_WRITE] & chain_double_sub9[chain_pick9[LOC_W-1]];
  assign own_location9 = own_wipe9 ? {own_pick9[LOC_W-1], {WAY_BITS{1'b0}}} : own_pick9;
  assign chain_location9 = chain_wipe9 ? {chain_pick9[LOC_W-1], {WAY_BITS{1'b0}}} : chain_pick9;

  // With the operation one ahead on our key, its own result is our record.
  assign ahead_record9 = commit_p11 ? chain_record10_q : own_record10_q;
  assign chain_start9 = ahead_key9 ? ahead_record9 : hit_kept9 ? hit_record9 : {SUR_POS_W{1'b0}};

  assign own_position9 = room9_q < exposure_of(base_record9[SUR_POS_LOCATE-1:0], rec9[R_BUY]);
  assign chain_position9 = room9_q < exposure_of(chain_start9[SUR_POS_LOCATE-1:0], rec9[R_BUY]);

  // Short sales: open short + Q > locate. Long sales under the long-sale
  // rule: net - (open sell - open short) - Q < 0. Both compare the start
  // record with Q alone, as the position check does.
  assign long9 = long_sale_q[9] & rec9[R_SELL] & ~rec9[R_SHORT];
  assign locate_qty9 = {{(LOCATE_SUM_W - SUR_QTY_W) {1'b0}}, rec9[R_QTY+:SUR_QTY_W]};
  assign long_qty9 = {{(SUM_W - SUR_QTY_W) {1'b0}}, rec9[R_QTY+:SUR_QTY_W]};

  assign own_locate9 = rec9[R_SHORT] & (locate_room_of(
      base_record9[SUR_POS_LOCATE+:SUR_LOCATE_W], base_record9[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W]
  ) < locate_qty9);
  assign chain_locate9 = rec9[R_SHORT] & (locate_room_of(
      chain_start9[SUR_POS_LOCATE+:SUR_LOCATE_W], chain_start9[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W]
  ) < locate_qty9);
  assign own_long9 = long9 & (holding_of(
      base_record9[SUR_POS_NET+:SUR_POSITION_W],
      base_record9[SUR_POS_OPEN_SELL+:SUR_POSITION_W],
      base_record9[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W]
  ) < long_qty9);
  assign chain_long9 = long9 & (holding_of(
      chain_start9[SUR_POS_NET+:SUR_POSITION_W],
      chain_start9[SUR_POS_OPEN_SELL+:SUR_POSITION_W],
      chain_start9[SUR_POS_OPEN_SHORT+:SUR_OPEN_SHORT_W]
  ) < long_qty9);

  assign checks9 = rec9[R_VALID] & rec9[R_RESERVE];

  assign chain_hit9 = hit_kept9 | ahead_key9;

  // LOCATE and LONG_SALE rank directly after POSITION.
  assign own_reason_p9 = !checks9 ? SUR_RSN_NONE
                       : own_position9 ? SUR_RSN_POSITION
                       : own_locate9 ? SUR_RSN_LOCATE
                       : own_long9 ? SUR_RSN_LONG_SALE
                       : own_full9 ? SUR_RSN_POSITION_FULL
                       : SUR_RSN_NONE;
  assign chain_reason_p9 = !checks9 ? SUR_RSN_NONE
                         : chain_position9 ? SUR_RSN_POSITION
                         : chain_locate9 ? SUR_RSN_LOCATE
                         : chain_long9 ? SUR_RSN_LONG_SALE
                         : chain_full9 ? SUR_RSN_POSITION_FULL
                         : SUR_RSN_NONE;

  // A LOCATE uses a key found in a set without a double-bit error, or claims
  // the free way when no set has one. A key seen only in a set with a
  // double-bit error counts as not found, so the command writes nothing.
  assign own_claim9 = hit9 & ~own_double_sub9[own_pick9[LOC_W-1]];
  assign chain_claim9 = chain_hit9 & ~chain_double_sub9[chain_pick9[LOC_W-1]];
  assign own_add9 = own_claim9 | ~(own_full9 | own_double_p9);
  assign chain_add9 = chain_claim9 | ~(chain_full9 | chain_double_p9);

  // An order adds its quantity on its side. An event lowers the open
  // quantity by the leaves when it closes, by the fill quantity or by the
  // leaves less the new leaves, with the first version of the leaves for our
  // own result and the second for the chained one. A fill also moves the net.
  assign fill9 = rec9[R_EVENT] & rec9[R_FILL];
  assign net_delta9 = !fill9 ? {SUR_POSITION_W{1'b0}}
                    : rec9[R_BUY] ? {{(SUR_POSITION_W - SUR_QTY_W) {1'b0}}, rec9[R_QTY+:SUR_QTY_W]}
                    : {SUR_POSITION_W{1'b0}} - {{(SUR_POSITION_W - SUR_QTY_W) {1'b0}}, rec9[R_QTY+:SUR_QTY_W]};

  // The close flags from sur_wot arrive late, so each result is built for
  // either value of its flag and the flag picks between them last.
  genvar v;
  genvar c;
  generate
    for (v = 0; v < 2; v = v + 1) begin : gen_delta
      for (c = 0; c < 2; c = c + 1) begin : gen_close
        wire close = rec9[R_EVENT] & (c == 1);
        wire set = rec9[R_EVENT] & rec9[R_SET] & ~close;
        wire release_qty = fill9 & ~close;
        wire [SUR_QTY_W-1:0] leaves = leaves_p9[v*SUR_QTY_W+:SUR_QTY_W];
        wire [SUR_QTY_W-1:0] qty = rec9[R_QTY+:SUR_QTY_W];

        // Subtracting the leaves and adding the new ones back keeps the
        // leaves from sur_wot in front of a single three-input add.
        wire carry = close | release_qty | set;
        wire [SUR_QTY_W-1:0] taken = (close | set) ? leaves : qty;
        wire [SUR_POSITION_W-1:0] first = rec9[R_RESERVE] ? {{(SUR_POSITION_W - SUR_QTY_W) {1'b0}}, qty}
                                        : carry ? {{(SUR_POSITION_W - SUR_QTY_W) {1'b1}}, ~taken}
                                        : {SUR_POSITION_W{1'b0}};
        wire [SUR_POSITION_W-1:0] second = set ? {{(SUR_POSITION_W - SUR_QTY_W) {1'b0}}, qty} : {SUR_POSITION_W{1'b0}};
      end
    end
  endgenerate

  // A fill of a short sale takes its whole quantity from the locate, and a
  // LOCATE adds its delta.
  assign locate_delta9 = rec9[R_LOCATE] ? {locate_delta[SUR_LOCATE_W-1], locate_delta}
                       : (fill9 & rec9[R_SHORT]) ? {(SUR_LOCATE_W + 1) {1'b0}} - {{(SUR_LOCATE_W + 1 - SUR_QTY_W) {1'b0}}, rec9[R_QTY+:SUR_QTY_W]}
                       : {(SUR_LOCATE_W + 1) {1'b0}};
  assign own_locate_next9 = locate_after(base_record9[SUR_POS_LOCATE+:SUR_LOCATE_W], locate_delta9);
  assign chain_locate_next9 = locate_after(chain_start9[SUR_POS_LOCATE+:SUR_LOCATE_W], locate_delta9);

  assign own_record9 = close_p9[0] ? apply(
      base_record9,
      net_delta9,
      rec9[R_BUY],
      rec9[R_SELL],
      rec9[R_SHORT],
      gen_delta[0].gen_close[1].first,
      gen_delta[0].gen_close[1].second,
      gen_delta[0].gen_close[1].carry,
      own_locate_next9
  ) : apply(
      base_record9,
      net_delta9,
      rec9[R_BUY],
      rec9[R_SELL],
      rec9[R_SHORT],
      gen_delta[0].gen_close[0].first,
      gen_delta[0].gen_close[0].second,
      gen_delta[0].gen_close[0].carry,
      own_locate_next9
  );
  assign chain_record9 = close_p9[1] ? apply(
      chain_start9,
      net_delta9,
      rec9[R_BUY],
      rec9[R_SELL],
      rec9[R_SHORT],
      gen_delta[1].gen_close[1].first,
      gen_delta[1].gen_close[1].second,
      gen_delta[1].gen_close[1].carry,
      chain_locate_next9
  ) : apply(
      chain_start9,
      net_delta9,
      rec9[R_BUY],
      rec9[R_SELL],
      rec9[R_SHORT],
      gen_delta[1].gen_close[0].first,
      gen_delta[1].gen_close[0].second,
      gen_delta[1].gen_close[0].carry,
      chain_locate_next9
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_location10_q   <= {LOC_W{1'b0}};
      chain_location10_q <= {LOC_W{1'b0}};
      own_found10_q      <= 1'b0;
      chain_found10_q    <= 1'b0;
      own_missing10_q    <= 1'b0;
      chain_missing10_q  <= 1'b0;
      own_wipe10_q       <= 1'b0;
      chain_wipe10_q     <= 1'b0;
      double10_q         <= 2'b00;
      single10_q         <= 2'b00;
    end else begin
      own_location10_q   <= own_location9;
      chain_location10_q <= chain_location9;
      own_found10_q      <= rec9[R_WRITE] ? ~own_full9 | own_wipe9 : rec9[R_LOCATE] ? own_add9 : hit9;
      chain_found10_q    <= rec9[R_WRITE] ? ~chain_full9 | chain_wipe9 : rec9[R_LOCATE] ? chain_add9 : chain_hit9;
      own_missing10_q    <= own_full9 & ~own_double_p9;
      chain_missing10_q  <= chain_full9 & ~chain_double_p9;
      own_wipe10_q       <= own_wipe9;
      chain_wipe10_q     <= chain_wipe9;
      double10_q         <= own_double_sub9;
      single10_q         <= single9_q & ~second_set9;
    end
  end

  // A POSITION write finds its record in write_data, and it writes whenever
  // it is found, which for a write means a way for it.
  always @(posedge clk) begin
    merged10_q[0]    <= merged9[0];
    merged10_q[1]    <= merged9[1];
    own_record10_q   <= rec9[R_WRITE] ? write_data : own_record9;
    chain_record10_q <= rec9[R_WRITE] ? write_data : chain_record9;
  end

  // P10: pick the state by the commit of the operation ahead, then write our
  // way into the newest copy of its set
  assign location10       = commit_p11 ? chain_location10_q : own_location10_q;
  assign record10         = commit_p11 ? chain_record10_q : own_record10_q;
  assign found10          = commit_p11 ? chain_found10_q : own_found10_q;
  assign missing10        = commit_p11 ? chain_missing10_q : own_missing10_q;
  assign wipe10           = commit_p11 ? chain_wipe10_q : own_wipe10_q;
  assign set10            = location10[LOC_W-1] ? rec10[R_SET1+:SET_W] : rec10[R_SET0+:SET_W];
  assign ahead_set10      = commit_p11 & write_q & (write_sub_q == location10[LOC_W-1]) & (write_set_q == set10);
  assign base_data10      = wipe10 ? {SET_DATA_W{1'b0}} : ahead_set10 ? write_data_q : merged10_q[location10[LOC_W-1]];

  // a control read reports no error on a set that operation has just rewritten
  assign ahead_write10[0] = commit_p11 & write_q & ~write_sub_q & (write_set_q == rec10[R_SET0+:SET_W]);
  assign ahead_write10[1] = commit_p11 & write_q & write_sub_q & (write_set_q == rec10[R_SET1+:SET_W]);

  always @* begin
    write_data10 = base_data10;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (location10[WAY_BITS-1:0] == w[WAY_BITS-1:0]) begin
        write_data10[w*WAY_W+W_VALID]          = 1'b1;
        write_data10[w*WAY_W+W_KEY+:KEY_W]     = rec10[R_KEY+:KEY_W];
        write_data10[w*WAY_W+W_NET+:SUR_POS_W] = record10;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= 1'b0;
      write_sub_q  <= 1'b0;
      write_set_q  <= {SET_W{1'b0}};
      write_way_q  <= {WAY_BITS{1'b0}};
      write_wipe_q <= 1'b0;
      found11_q    <= 1'b0;
      missing11_q  <= 1'b0;
      double11_q   <= 1'b0;
      single11_q   <= 1'b0;
    end else begin
      write_q <= rec10[R_VALID] & (rec10[R_RESERVE] | ((rec10[R_EVENT] | rec10[R_WRITE] | rec10[R_LOCATE]) & found10));
      write_sub_q <= location10[LOC_W-1];
      write_set_q <= set10;
      write_way_q <= location10[WAY_BITS-1:0];
      write_wipe_q <= wipe10;
      found11_q <= found10;
      missing11_q <= missing10;
      double11_q <= |(double10_q & ~ahead_write10);
      single11_q <= |(single10_q & ~ahead_write10);
    end
  end

  always @(posedge clk) begin
    write_data_q   <= write_data10;
    write_record_q <= record10;
  end

  // P11 write history for the P8 merge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < HISTORY; i = i + 1) begin
        hist_valid_q[i] <= 1'b0;
        hist_sub_q[i]   <= 1'b0;
        hist_set_q[i]   <= {SET_W{1'b0}};
      end
    end else begin
      hist_valid_q[0] <= |table_wr_en;
      hist_sub_q[0]   <= write_sub_q;
      hist_set_q[0]   <= write_set_q;
      for (i = 1; i < HISTORY; i = i + 1) begin
        hist_valid_q[i] <= hist_valid_q[i-1];
        hist_sub_q[i]   <= hist_sub_q[i-1];
        hist_set_q[i]   <= hist_set_q[i-1];
      end
    end
  end

  always @(posedge clk) begin
    hist_data_q[0] <= write_data_q;
    for (i = 1; i < HISTORY; i = i + 1) hist_data_q[i] <= hist_data_q[i-1];
  end

  assign found_p11   = found11_q;
  assign missing_p11 = missing11_q;
  assign write_p11   = write_q;
  assign record_p11  = found11_q ? write_record_q : {SUR_POS_W{1'b0}};
  assign double_p11  = double11_q;
  assign single_p11  = single11_q;

`ifndef SYNTHESIS
  // Read-back of one way for testbenches, on a quiet table
  task peek_way;
    input integer sub;
    input integer set;
    input integer way;
    output valid;
    output [SUR_ACCT_W-1:0] account;
    output [SUR_SYM_W-1:0] symbol;
    output [SUR_POS_W-1:0] record;
    reg [SET_DATA_W-1:0] word;
    reg [WAY_W-1:0] entry;
    begin
      if (sub == 0) gen_sub[0].u_table.peek_data(set, word);
      else gen_sub[1].u_table.peek_data(set, word);
      entry   = word[way*WAY_W+:WAY_W];
      valid   = entry[W_VALID];
      account = entry[W_KEY+:SUR_ACCT_W];
      symbol  = entry[W_KEY+SUR_ACCT_W+:SUR_SYM_W];
      record  = entry[W_NET+:SUR_POS_W];
    end
  endtask
`endif

endmodule
