// Kill, throttle and repeat reasons of sur_thr, P9 and P10
//
// At P9 the order two ahead is at P11, and its final reason decides whether
// its write reaches us. We compare every deficit with its depth and every
// fingerprint age with REPEAT_NS, form the reason for each of the eight
// outcomes {session, account, fingerprint} of that order, and pick one by its
// takes at the end, so the final-reason compare sits in front of a mux only.
// P10 registers the reason and the bucket and word the order will write.
module sur_thr_check (
  clk,
  rst_n,
  order9,
  account_ok9,
  clear9,
  kill_global9,
  kill_session9,
  kill_account9,
  merged9,
  double9,
  session_match9,
  account_match9,
  merged_deficit9,
  merged_key9,
  merged_age9,
  base_deficit9,
  base_key9,
  base_age9,
  taken_deficit9,
  taken_key9,
  taken_age9,
  own_deficit9,
  chain_deficit9,
  session_depth9,
  account_depth9,
  window9,
  clear_ahead9,
  session_take11,
  account_take11,
  print_take11,
  table_wr_en,
  taken_bucket11,
  print11,
  base11,
  thr_fail_p10,
  thr_reason_p10,
  thr_dbe_p10,
  session_on10,
  account_on10,
  session_deficit10,
  account_deficit10,
  base10
);

  `include "sur_defs.vh"

  localparam CW = SUR_BUCKET_W;
  localparam BUCKET_PART_W = SUR_BK_SYMBOL;
  localparam PRINT_W = SUR_BK_W - SUR_BK_SYMBOL;
  localparam TAKE_CASES = 8;

  // age T - t in halves: {high less one, high, low borrow, low}
  localparam HALF = SUR_TIME_W / 2;
  localparam AGE_W = 3 * HALF + 1;

  input clk;
  input rst_n;
  input order9;
  input account_ok9;
  input clear9;
  input kill_global9;
  input kill_session9;
  input kill_account9;
  input [SUR_BK_W-1:0] merged9;
  input double9;
  input session_match9;
  input account_match9;
  input [CW-1:0] merged_deficit9;
  input merged_key9;
  input [AGE_W-1:0] merged_age9;
  input [CW-1:0] base_deficit9;
  input base_key9;
  input [AGE_W-1:0] base_age9;
  input [CW-1:0] taken_deficit9;
  input taken_key9;
  input [AGE_W-1:0] taken_age9;
  input [CW-1:0] own_deficit9;
  input [CW-1:0] chain_deficit9;
  input [CW-1:0] session_depth9;
  input [CW-1:0] account_depth9;
  input [SUR_TIME_W-1:0] window9;
  input clear_ahead9;
  input session_take11;
  input account_take11;
  input print_take11;
  input table_wr_en;
  input [BUCKET_PART_W-1:0] taken_bucket11;
  input [PRINT_W-1:0] print11;
  input [SUR_BK_W-1:0] base11;
  output thr_fail_p10;
  output [SUR_REASON_W-1:0] thr_reason_p10;
  output thr_dbe_p10;
  output session_on10;
  output account_on10;
  output [CW-1:0] session_deficit10;
  output [CW-1:0] account_deficit10;
  output [SUR_BK_W-1:0] base10;

  // The low half's borrow picks the high half.
  function younger;
    input [AGE_W-1:0] age;
    input [SUR_TIME_W-1:0] window;
    reg [HALF-1:0] high;
    begin
      high = age[HALF] ? age[3*HALF:2*HALF+1] : age[2*HALF:HALF+1];
      younger = (high < window[SUR_TIME_W-1:HALF])
              | (high == window[SUR_TIME_W-1:HALF]) & (age[HALF-1:0] < window[HALF-1:0]);
    end
  endfunction

  function [SUR_REASON_W-1:0] reason_of;
    input order;
    input double;
    input kill_global;
    input kill_session;
    input kill_account;
    input session_empty;
    input account_empty;
    input repeated;
    begin
      if (!order) reason_of = SUR_RSN_NONE;
      else if (double) reason_of = SUR_RSN_ECC;
      else if (kill_global) reason_of = SUR_RSN_KILL_GLOBAL;
      else if (kill_session) reason_of = SUR_RSN_KILL_SESSION;
      else if (kill_account) reason_of = SUR_RSN_KILL_ACCOUNT;
      else if (session_empty) reason_of = SUR_RSN_THROTTLE_SESS;
      else if (account_empty) reason_of = SUR_RSN_THROTTLE_ACCT;
      else if (repeated) reason_of = SUR_RSN_REPEAT;
      else reason_of = SUR_RSN_NONE;
    end
  endfunction

  // P9 compares
  wire                               session_on9;
  wire                               account_on9;
  wire                               own_token9;
  wire                               chain_token9;
  wire                               merged_token9;
  wire                               base_token9;
  wire                               taken_token9;
  wire                               merged_repeat9;
  wire                               base_repeat9;
  wire                               taken_repeat9;

  // P9 picks
  wire                               session_ahead9;
  wire                               account_ahead9;
  wire [                     CW-1:0] session_deficit9;
  wire [                     CW-1:0] account_deficit9;
  wire [          BUCKET_PART_W-1:0] account_bucket9;
  wire [                PRINT_W-1:0] account_print9;
  wire                               double_left9;
  wire [TAKE_CASES*SUR_REASON_W-1:0] reason_case9;
  wire [             TAKE_CASES-1:0] fail_case9;
  wire [                        2:0] take_case9;
  wire [           SUR_REASON_W-1:0] reason9;
  wire                               fail9;

  // P10
  reg                                fail10_q;
  reg  [           SUR_REASON_W-1:0] reason10_q;
  reg                                double10_q;
  reg                                session_on10_q;
  reg                                account_on10_q;
  reg  [                     CW-1:0] session_deficit10_q;
  reg  [                     CW-1:0] account_deficit10_q;
  reg  [               SUR_BK_W-1:0] base10_q;

  // P9 compares
  assign session_on9 = session_depth9 != {CW{1'b0}};
  assign account_on9 = account_depth9 != {CW{1'b0}};
  assign own_token9 = own_deficit9 < session_depth9;
  assign chain_token9 = chain_deficit9 < session_depth9;
  assign merged_token9 = merged_deficit9 < account_depth9;
  assign base_token9 = base_deficit9 < account_depth9;
  assign taken_token9 = taken_deficit9 < account_depth9;
  assign merged_repeat9 = merged_key9 & younger(merged_age9, window9);
  assign base_repeat9 = base_key9 & younger(base_age9, window9);
  assign taken_repeat9 = taken_key9 & younger(taken_age9, window9);

  // The word as the order two ahead leaves it: its new bucket or fingerprint
  // where it takes them, its own base elsewhere, or our merged read when it
  // does not write this account.
  assign session_ahead9 = session_match9 & session_take11;
  assign account_ahead9 = account_match9 & table_wr_en;

  assign session_deficit9 = session_ahead9 ? chain_deficit9 : own_deficit9;
  assign account_deficit9 = !account_ahead9 ? (clear_ahead9 ? {CW{1'b0}} : merged_deficit9)
                          : account_take11 ? taken_deficit9
                          : base_deficit9;
  assign account_bucket9 = !account_ahead9 ? merged9[BUCKET_PART_W-1:0]
                         : account_take11 ? taken_bucket11
                         : base11[BUCKET_PART_W-1:0];
  assign account_print9 = !account_ahead9 ? merged9[SUR_BK_W-1:BUCKET_PART_W]
                        : print_take11 ? print11
                        : base11[SUR_BK_W-1:BUCKET_PART_W];
  assign double_left9 = double9 & ~account_ahead9;

  // One reason for each outcome of the order two ahead
  genvar v;
  generate
    for (v = 0; v < TAKE_CASES; v = v + 1) begin : gen_case
      wire session_ahead = session_match9 & (((v / 4) % 2) == 1);
      wire account_ahead = account_match9 & ((v % 4) != 0);
      wire session_token = session_ahead ? chain_token9 : own_token9;
      wire              account_token = !account_ahead ? merged_token9 | clear_ahead9
                                      : (((v / 2) % 2) == 1) ? taken_token9 : base_token9;
      wire repeated = !account_ahead ? merged_repeat9 & ~clear_ahead9 : ((v % 2) == 1) ? taken_repeat9 : base_repeat9;
      wire [SUR_REASON_W-1:0] reason;

      assign reason = reason_of(
          order9,
          double9 & ~account_ahead,
          kill_global9,
          kill_session9,
          kill_account9,
          session_on9 & ~session_token,
          account_ok9 & account_on9 & ~account_token,
          account_ok9 & repeated
      );
      assign reason_case9[v*SUR_REASON_W+:SUR_REASON_W] = reason;
      assign fail_case9[v] = reason != SUR_RSN_NONE;
    end
  endgenerate

  assign take_case9 = {session_take11, account_take11, print_take11};
  assign reason9    = reason_case9[take_case9*SUR_REASON_W+:SUR_REASON_W];
  assign fail9      = fail_case9[take_case9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail10_q            <= 1'b0;
      reason10_q          <= SUR_RSN_NONE;
      double10_q          <= 1'b0;
      session_on10_q      <= 1'b0;
      account_on10_q      <= 1'b0;
      session_deficit10_q <= {CW{1'b0}};
      account_deficit10_q <= {CW{1'b0}};
      base10_q            <= {SUR_BK_W{1'b0}};
    end else begin
      fail10_q            <= fail9;
      reason10_q          <= reason9;
      double10_q          <= order9 & double_left9;
      session_on10_q      <= session_on9;
      account_on10_q      <= account_on9;
      session_deficit10_q <= session_deficit9;
      account_deficit10_q <= account_deficit9;
      base10_q            <= clear9 ? {SUR_BK_W{1'b0}} : {account_print9, account_bucket9};
    end
  end

  assign thr_fail_p10      = fail10_q;
  assign thr_reason_p10    = reason10_q;
  assign thr_dbe_p10       = double10_q;
  assign session_on10      = session_on10_q;
  assign account_on10      = account_on10_q;
  assign session_deficit10 = session_deficit10_q;
  assign account_deficit10 = account_deficit10_q;
  assign base10            = base10_q;

endmodule
