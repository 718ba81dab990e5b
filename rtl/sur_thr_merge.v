// Bucket and fingerprint merge of sur_thr, P7 and P8
//
// At P8 the BUCKET read is merged with the writes it missed, and for every
// word the merge can pick we work out the deficit after the refill and the
// fingerprint's key match and age. Only these differences are registered for
// P9, which compares them with the depths and REPEAT_NS, so no compare sits
// behind a pick in this stage. The forwarding hits, the words of the write at
// P11 one cycle later and the words of the history are worked out at P7 and
// registered, so that P8 picks by flags from registers and works on the read
// word alone.
module sur_thr_merge #(
    parameter ACCOUNTS = 16384
) (
  clk,
  rst_n,
  csr_thr_sess,
  csr_thr_acct,
  csr_repeat_ns,
  account7,
  session7,
  count6,
  count7,
  key7,
  time7,
  order8,
  account_ok8,
  account8,
  session8,
  count8,
  key8,
  time8,
  order10,
  account_ok10,
  account10,
  session10,
  count10,
  time10,
  key10,
  clear_ahead8,
  table_rd_valid,
  table_rd_data,
  table_rd_double,
  table_wr_en,
  table_wr_addr,
  table_wr_data,
  hist_valid,
  hist_account,
  hist_word,
  session_snapshot8,
  session_take11,
  account_take11,
  print_take11,
  print11,
  base11,
  base10,
  account_deficit10,
  session_deficit10,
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
  window9
);

  `include "sur_defs.vh"

  localparam AW = $clog2(ACCOUNTS);
  localparam HISTORY = SUR_TBL_RD_LAT;
  localparam CW = SUR_BUCKET_W;
  localparam BUCKET_PART_W = SUR_BK_SYMBOL;
  localparam KEY_W = SUR_BK_TIME - SUR_BK_SYMBOL;
  localparam KEY_QTY = SUR_BK_QTY - SUR_BK_SYMBOL;

  // age T - t in halves: {high less one, high, low borrow, low}
  localparam HALF = SUR_TIME_W / 2;
  localparam AGE_W = 3 * HALF + 1;

  input clk;
  input rst_n;
  input [CW-1:0] csr_thr_sess;
  input [CW-1:0] csr_thr_acct;
  input [SUR_TIME_W-1:0] csr_repeat_ns;
  input [AW-1:0] account7;
  input [SUR_SESSION_W-1:0] session7;
  input [CW-1:0] count6;
  input [CW-1:0] count7;
  input [KEY_W-1:0] key7;
  input [SUR_TIME_W-1:0] time7;
  input order8;
  input account_ok8;
  input [AW-1:0] account8;
  input [SUR_SESSION_W-1:0] session8;
  input [CW-1:0] count8;
  input [KEY_W-1:0] key8;
  input [SUR_TIME_W-1:0] time8;
  input order10;
  input account_ok10;
  input [AW-1:0] account10;
  input [SUR_SESSION_W-1:0] session10;
  input [CW-1:0] count10;
  input [SUR_TIME_W-1:0] time10;
  input [KEY_W-1:0] key10;
  input clear_ahead8;
  input table_rd_valid;
  input [SUR_BK_W-1:0] table_rd_data;
  input table_rd_double;
  input table_wr_en;
  input [AW-1:0] table_wr_addr;
  input [SUR_BK_W-1:0] table_wr_data;
  input [HISTORY-1:0] hist_valid;
  input [HISTORY*AW-1:0] hist_account;
  input [HISTORY*SUR_BK_W-1:0] hist_word;
  input [BUCKET_PART_W-1:0] session_snapshot8;
  input session_take11;
  input account_take11;
  input print_take11;
  input [SUR_TIME_W+KEY_W-1:0] print11;
  input [SUR_BK_W-1:0] base11;
  input [SUR_BK_W-1:0] base10;
  input [CW-1:0] account_deficit10;
  input [CW-1:0] session_deficit10;
  output [SUR_BK_W-1:0] merged9;
  output double9;
  output session_match9;
  output account_match9;
  output [CW-1:0] merged_deficit9;
  output merged_key9;
  output [AGE_W-1:0] merged_age9;
  output [CW-1:0] base_deficit9;
  output base_key9;
  output [AGE_W-1:0] base_age9;
  output [CW-1:0] taken_deficit9;
  output taken_key9;
  output [AGE_W-1:0] taken_age9;
  output [CW-1:0] own_deficit9;
  output [CW-1:0] chain_deficit9;
  output [CW-1:0] session_depth9;
  output [CW-1:0] account_depth9;
  output [SUR_TIME_W-1:0] window9;

  // Deficit after the refill since the mark. A mark 2^31 or more refills
  // old gives a full bucket.
  function [CW-1:0] deficit_after;
    input [CW-1:0] deficit;
    input [CW-1:0] gained;
    begin
      if (!gained[CW-1] && deficit > gained) deficit_after = deficit - gained;
      else deficit_after = {CW{1'b0}};
    end
  endfunction

  function [CW-1:0] deficit_of;
    input [BUCKET_PART_W-1:0] bucket;
    input [CW-1:0] count;
    begin
      deficit_of = deficit_after(bucket[SUR_BK_DEFICIT+:CW], count - bucket[SUR_BK_MARK+:CW]);
    end
  endfunction

  // An empty fingerprint has quantity 0 and never matches.
  function key_of;
    input [KEY_W-1:0] stored;
    input [KEY_W-1:0] key;
    begin
      key_of = (stored[KEY_QTY+:SUR_QTY_W] != {SUR_QTY_W{1'b0}}) & (stored == key);
    end
  endfunction

  // The low half's borrow picks the high half at P9, so no carry runs
  // across all 64 bits in one stage.
  function [AGE_W-1:0] age_of;
    input [SUR_TIME_W-1:0] stamp;
    input [SUR_TIME_W-1:0] launch;
    reg [  HALF:0] low;
    reg [HALF-1:0] high;
    reg [HALF-1:0] high_less;
    begin
      low       = {1'b0, launch[HALF-1:0]} - {1'b0, stamp[HALF-1:0]};
      high      = launch[SUR_TIME_W-1:HALF] - stamp[SUR_TIME_W-1:HALF];
      high_less = launch[SUR_TIME_W-1:HALF] + ~stamp[SUR_TIME_W-1:HALF];
      age_of    = {high_less, high, low};
    end
  endfunction

  integer                     i;

  // P7 checks against the write at P11 one cycle later
  wire    [BUCKET_PART_W-1:0] taken_bucket10;
  reg     [           CW-1:0] write_taken_deficit8_q;
  reg     [           CW-1:0] write_base_deficit8_q;
  reg                         write_taken_key8_q;
  reg                         write_base_key8_q;
  reg     [        AGE_W-1:0] write_taken_age8_q;
  reg     [        AGE_W-1:0] write_base_age8_q;
  reg     [           CW-1:0] written_session8_q;

  // P7 checks of the history as it stands at P8
  reg     [           CW-1:0] taken_deficit11_q;
  reg     [           CW-1:0] taken_gained11_q;
  reg     [           CW-1:0] new_taken_deficit8_q;
  reg     [           CW-1:0] new_base_deficit8_q;
  reg                         new_print_key8_q;
  reg                         new_base_key8_q;
  reg     [        AGE_W-1:0] new_print_age8_q;
  reg     [        AGE_W-1:0] new_base_age8_q;
  reg                         new_taken8_q;
  reg                         new_printed8_q;
  reg     [           CW-1:0] old_deficit8_q         [1:HISTORY-1];
  reg                         old_key8_q             [1:HISTORY-1];
  reg     [        AGE_W-1:0] old_age8_q             [1:HISTORY-1];

  // P7 forwarding hits
  reg     [      HISTORY-1:0] hist_hit8_q;
  reg                         write_same8_q;
  reg                         session_same8_q;

  // P8
  wire    [           AW-1:0] hist_account8          [0:HISTORY-1];
  wire    [     SUR_BK_W-1:0] hist_word8             [0:HISTORY-1];
  wire                        write_hit8;
  reg     [     SUR_BK_W-1:0] merged8;
  reg                         forwarded8;
  wire    [           CW-1:0] read_deficit8;
  wire                        read_key8;
  wire    [        AGE_W-1:0] read_age8;
  reg     [           CW-1:0] merged_deficit8;
  reg                         merged_key8;
  reg     [        AGE_W-1:0] merged_age8;
  wire    [           CW-1:0] hist_deficit8          [0:HISTORY-1];
  wire                        hist_key8              [0:HISTORY-1];
  wire    [        AGE_W-1:0] hist_age8              [0:HISTORY-1];
  wire                        session_write8;
  wire    [           CW-1:0] stored_session8;

  // P9
  reg     [     SUR_BK_W-1:0] merged9_q;
  reg                         double9_q;
  reg                         session_match9_q;
  reg                         account_match9_q;
  reg     [           CW-1:0] merged_deficit9_q;
  reg                         merged_key9_q;
  reg     [        AGE_W-1:0] merged_age9_q;
  reg     [           CW-1:0] base_deficit9_q;
  reg                         base_key9_q;
  reg     [        AGE_W-1:0] base_age9_q;
  reg     [           CW-1:0] taken_deficit9_q;
  reg                         taken_key9_q;
  reg     [        AGE_W-1:0] taken_age9_q;
  reg     [           CW-1:0] own_deficit9_q;
  reg     [           CW-1:0] chain_deficit9_q;
  reg     [           CW-1:0] session_depth9_q;
  reg     [           CW-1:0] account_depth9_q;
  reg     [   SUR_TIME_W-1:0] window9_q;

  genvar h;
  generate
    for (h = 0; h < HISTORY; h = h + 1) begin : gen_hist
      assign hist_account8[h] = hist_account[h*AW+:AW];
      assign hist_word8[h]    = hist_word[h*SUR_BK_W+:SUR_BK_W];
    end
  endgenerate

  // P7. The order at P10 writes at P11 while we merge at P8, with its words
  // picked by its final reason, so we check both words here.
  assign taken_bucket10 = {count10, account_deficit10 + 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_taken_deficit8_q <= {CW{1'b0}};
      write_base_deficit8_q  <= {CW{1'b0}};
      write_taken_key8_q     <= 1'b0;
      write_base_key8_q      <= 1'b0;
      write_taken_age8_q     <= {AGE_W{1'b0}};
      write_base_age8_q      <= {AGE_W{1'b0}};
      written_session8_q     <= {CW{1'b0}};
    end else begin
      write_taken_deficit8_q <= deficit_of(taken_bucket10, count7);
      write_base_deficit8_q  <= deficit_of(base10[BUCKET_PART_W-1:0], count7);
      write_taken_key8_q     <= key_of(key10, key7);
      write_base_key8_q      <= key_of(base10[SUR_BK_TIME-1:BUCKET_PART_W], key7);
      write_taken_age8_q     <= age_of(time10, time7);
      write_base_age8_q      <= age_of(base10[SUR_BK_W-1:SUR_BK_TIME], time7);
      written_session8_q     <= deficit_of({count10, session_deficit10 + 1'b1}, count7);
    end
  end

  // P7 checks of the history. The write being issued now is its newest entry
  // at P8, and both of its words are checked because its flags come late. The
  // taken word's increment and refill are worked out a stage early, because
  // the refill count at P11 has a large load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_deficit11_q    <= {CW{1'b0}};
      taken_gained11_q     <= {CW{1'b0}};
      new_taken_deficit8_q <= {CW{1'b0}};
      new_base_deficit8_q  <= {CW{1'b0}};
      new_print_key8_q     <= 1'b0;
      new_base_key8_q      <= 1'b0;
      new_print_age8_q     <= {AGE_W{1'b0}};
      new_base_age8_q      <= {AGE_W{1'b0}};
      new_taken8_q         <= 1'b0;
      new_printed8_q       <= 1'b0;
      for (i = 1; i < HISTORY; i = i + 1) begin
        old_deficit8_q[i] <= {CW{1'b0}};
        old_key8_q[i]     <= 1'b0;
        old_age8_q[i]     <= {AGE_W{1'b0}};
      end
    end else begin
      taken_deficit11_q    <= taken_bucket10[CW-1:0];
      taken_gained11_q     <= count6 - count10;
      new_taken_deficit8_q <= deficit_after(taken_deficit11_q, taken_gained11_q);
      new_base_deficit8_q  <= deficit_of(base11[BUCKET_PART_W-1:0], count7);
      new_print_key8_q     <= key_of(print11[KEY_W-1:0], key7);
      new_base_key8_q      <= key_of(base11[SUR_BK_TIME-1:BUCKET_PART_W], key7);
      new_print_age8_q     <= age_of(print11[KEY_W+:SUR_TIME_W], time7);
      new_base_age8_q      <= age_of(base11[SUR_BK_W-1:SUR_BK_TIME], time7);
      new_taken8_q         <= account_take11;
      new_printed8_q       <= print_take11;
      for (i = 1; i < HISTORY; i = i + 1) begin
        old_deficit8_q[i] <= deficit_of(hist_word[(i-1)*SUR_BK_W+:BUCKET_PART_W], count7);
        old_key8_q[i]     <= key_of(hist_word[(i-1)*SUR_BK_W+BUCKET_PART_W+:KEY_W], key7);
        old_age8_q[i]     <= age_of(hist_word[(i-1)*SUR_BK_W+SUR_BK_TIME+:SUR_TIME_W], time7);
      end
    end
  end

  // The history moves on by one each cycle, and its newest entry at P8 is
  // the write being issued now.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_hit8_q     <= {HISTORY{1'b0}};
      write_same8_q   <= 1'b0;
      session_same8_q <= 1'b0;
    end else begin
      hist_hit8_q[0] <= table_wr_en & (table_wr_addr == account7);
      for (i = 1; i < HISTORY; i = i + 1) begin
        hist_hit8_q[i] <= hist_valid[i-1] & (hist_account8[i-1] == account7);
      end
      write_same8_q   <= account10 == account7;
      session_same8_q <= session10 == session7;
    end
  end

  // P8 merge, newest write last
  assign write_hit8 = table_wr_en & write_same8_q;

  always @* begin
    merged8    = table_rd_data;
    forwarded8 = 1'b0;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_hit8_q[i]) begin
        merged8    = hist_word8[i];
        forwarded8 = 1'b1;
      end
    end
    if (write_hit8) begin
      merged8    = table_wr_data;
      forwarded8 = 1'b1;
    end
    if (clear_ahead8) begin
      merged8    = {SUR_BK_W{1'b0}};
      forwarded8 = 1'b1;
    end
  end

  // P8 deficits and fingerprints of every word the merge can pick
  assign read_deficit8    = deficit_of(table_rd_data[BUCKET_PART_W-1:0], count8);
  assign read_key8        = key_of(table_rd_data[SUR_BK_TIME-1:BUCKET_PART_W], key8);
  assign read_age8        = age_of(table_rd_data[SUR_BK_W-1:SUR_BK_TIME], time8);

  // history, checked at P7
  assign hist_deficit8[0] = new_taken8_q ? new_taken_deficit8_q : new_base_deficit8_q;
  assign hist_key8[0]     = new_printed8_q ? new_print_key8_q : new_base_key8_q;
  assign hist_age8[0]     = new_printed8_q ? new_print_age8_q : new_base_age8_q;

  generate
    for (h = 1; h < HISTORY; h = h + 1) begin : gen_hist_check
      assign hist_deficit8[h] = old_deficit8_q[h];
      assign hist_key8[h]     = old_key8_q[h];
      assign hist_age8[h]     = old_age8_q[h];
    end
  endgenerate

  always @* begin
    merged_deficit8 = read_deficit8;
    merged_key8     = read_key8;
    merged_age8     = read_age8;
    for (i = HISTORY - 1; i >= 0; i = i - 1) begin
      if (hist_hit8_q[i]) begin
        merged_deficit8 = hist_deficit8[i];
        merged_key8     = hist_key8[i];
        merged_age8     = hist_age8[i];
      end
    end
    if (write_hit8) begin
      merged_deficit8 = account_take11 ? write_taken_deficit8_q : write_base_deficit8_q;
      merged_key8     = print_take11 ? write_taken_key8_q : write_base_key8_q;
      merged_age8     = print_take11 ? write_taken_age8_q : write_base_age8_q;
    end
  end

  // Session buckets. The snapshot holds the bucket as the writes up to P7
  // left it, and the order at P11 can still write our session this cycle.
  assign session_write8  = session_take11 & session_same8_q;
  assign stored_session8 = deficit_of(session_snapshot8, count8);

  // The depths and REPEAT_NS are taken at P8 for the compares at P9, which
  // the register write rules allow for an order in flight.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged9_q         <= {SUR_BK_W{1'b0}};
      double9_q         <= 1'b0;
      session_match9_q  <= 1'b0;
      account_match9_q  <= 1'b0;
      merged_deficit9_q <= {CW{1'b0}};
      merged_key9_q     <= 1'b0;
      merged_age9_q     <= {AGE_W{1'b0}};
      base_deficit9_q   <= {CW{1'b0}};
      base_key9_q       <= 1'b0;
      base_age9_q       <= {AGE_W{1'b0}};
      taken_deficit9_q  <= {CW{1'b0}};
      taken_key9_q      <= 1'b0;
      taken_age9_q      <= {AGE_W{1'b0}};
      own_deficit9_q    <= {CW{1'b0}};
      chain_deficit9_q  <= {CW{1'b0}};
      session_depth9_q  <= {CW{1'b0}};
      account_depth9_q  <= {CW{1'b0}};
      window9_q         <= {SUR_TIME_W{1'b0}};
    end else begin
      merged9_q         <= merged8;
      double9_q         <= order8 & account_ok8 & table_rd_valid & table_rd_double & ~forwarded8;
      session_match9_q  <= order10 & (session10 == session8);
      account_match9_q  <= order10 & account_ok10 & (account10 == account8) & ~clear_ahead8;
      merged_deficit9_q <= merged_deficit8;
      merged_key9_q     <= merged_key8;
      merged_age9_q     <= merged_age8;
      base_deficit9_q   <= deficit_of(base10[BUCKET_PART_W-1:0], count8);
      base_key9_q       <= key_of(base10[SUR_BK_TIME-1:BUCKET_PART_W], key8);
      base_age9_q       <= age_of(base10[SUR_BK_W-1:SUR_BK_TIME], time8);
      taken_deficit9_q  <= deficit_of(taken_bucket10, count8);
      taken_key9_q      <= key_of(key10, key8);
      taken_age9_q      <= age_of(time10, time8);
      own_deficit9_q    <= session_write8 ? written_session8_q : stored_session8;
      chain_deficit9_q  <= deficit_of({count10, session_deficit10 + 1'b1}, count8);
      session_depth9_q  <= csr_thr_sess;
      account_depth9_q  <= csr_thr_acct;
      window9_q         <= csr_repeat_ns;
    end
  end

  assign merged9         = merged9_q;
  assign double9         = double9_q;
  assign session_match9  = session_match9_q;
  assign account_match9  = account_match9_q;
  assign merged_deficit9 = merged_deficit9_q;
  assign merged_key9     = merged_key9_q;
  assign merged_age9     = merged_age9_q;
  assign base_deficit9   = base_deficit9_q;
  assign base_key9       = base_key9_q;
  assign base_age9       = base_age9_q;
  assign taken_deficit9  = taken_deficit9_q;
  assign taken_key9      = taken_key9_q;
  assign taken_age9      = taken_age9_q;
  assign own_deficit9    = own_deficit9_q;
  assign chain_deficit9  = chain_deficit9_q;
  assign session_depth9  = session_depth9_q;
  assign account_depth9  = account_depth9_q;
  assign window9         = window9_q;

endmodule
