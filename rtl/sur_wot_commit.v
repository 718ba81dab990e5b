// Checks, decision and commit of the working-order table
//
// The checks of an order run at P9 twice, once on the state the order has
// seen and once as if the operation now at P10 had committed, and P10 picks
// between them by that commit. P10 also places an insert in the
// emptier of its two buckets and turns the decision into write intents, which
// the commit bus at P11 carries to the index, the records, the pending words,
// the handle allocator and every stage's view.
module sur_wot_commit (
  clk,
  rst_n,
  c_valid,
  c_kind,
  c_key_a,
  c_key_b,
  c_set0,
  c_set1,
  c_account,
  c_symbol,
  c_sell,
  c_short,
  c_market,
  c_rec,
  c_pend,
  c_taken,
  c_found_a,
  c_found_b,
  c_live,
  c_dbe,
  a_rec,
  a_pend,
  ari_notional_p9,
  ari_price_p9,
  d_valid,
  d_kind,
  d_key_a,
  d_key_b,
  d_set0,
  d_set1,
  d_rec,
  d_taken,
  d_dbe,
  d_event,
  d_ev_close,
  d_v_close,
  d_ev_rec_we,
  d_ev_rec,
  d_ev_pend_clear,
  l_valid,
  l_kind,
  l_key_a,
  l_key_b,
  l_account,
  l_symbol,
  l_sell,
  l_short,
  l_market,
  l_qty,
  l_rec,
  l_pend,
  l_handle,
  l_found,
  l_sbe,
  l_dbe,
  vdt_commit_p11,
  ctl_table_p0,
  ctl_addr_p0,
  retire_gen,
  retire_key,
  retire_set0,
  retire_set1,
  d_key_found,
  d_key_handle,
  d_key_place,
  d_clear_ways,
  spare_token,
  free_count,
  bus_idx_we,
  bus_idx_insert,
  bus_idx_sub,
  bus_idx_way,
  bus_idx_ways,
  bus_idx_clear,
  bus_idx_set,
  bus_idx_key,
  bus_idx_handle,
  bus_idx_word,
  bus_rec_we,
  bus_rec_handle,
  bus_rec_data,
  bus_pend_we,
  bus_pend_handle,
  bus_pend_data,
  bus_take,
  bus_give,
  bus_give_token,
  wot_token_p11,
  wot_orig_token_p11,
  wot_fail_p10,
  wot_reason_p10,
  wot_dbe_p10,
  wot_ctl_done,
  wot_ctl_rdata,
  wot_ctl_status
);

  `include "sur_defs.vh"

  parameter ORDERS = 32768;
  parameter SET_W = 13;
  parameter KEY_W = 68;
  parameter PEND_W = 17;

  localparam WAYS = SUR_INDEX_WAYS;
  localparam FREE_W = $clog2(ORDERS + 1);
  localparam IDX_W = 1 + KEY_W + SUR_HANDLE_W;
  localparam [FREE_W-1:0] FREE_ONE = 1;
  localparam [31:0] ORDERS_WORD = ORDERS;
  localparam [SUR_HANDLE_W:0] ORDERS_LIMIT = ORDERS_WORD[SUR_HANDLE_W:0];

  // pending word
  localparam PEND_VALID = 0;
  localparam PEND_REPLACE = 1;
  localparam PEND_LINK = 2;

  // record INDEX_WAY field: way in bits 1:0, sub-table in bit 2
  localparam WAY_SUB = 2;

  // INDEX clear address: sub-table in bit 15, set from bit 0
  localparam ADDR_SET_W = 13;
  localparam CLEAR_SUB = 15;
  localparam [31:0] SETS_WORD = 1 << SET_W;
  localparam [ADDR_SET_W:0] SETS_LIMIT = SETS_WORD[ADDR_SET_W:0];
  localparam [31:0] XID_SETS_WORD = SUR_EXECID_SETS;
  localparam [SUR_CTL_ADDR_W-1:0] XID_SETS_LIMIT = XID_SETS_WORD[SUR_CTL_ADDR_W-1:0];

  input clk;
  input rst_n;

  // P9
  input c_valid;
  input [SUR_OP_W-1:0] c_kind;
  input [KEY_W-1:0] c_key_a;
  input [KEY_W-1:0] c_key_b;
  input [SET_W-1:0] c_set0;
  input [SET_W-1:0] c_set1;
  input [SUR_ACCT_FIELD_W-1:0] c_account;
  input [SUR_SYM_FIELD_W-1:0] c_symbol;
  input c_sell;
  input c_short;
  input c_market;
  input [SUR_ORD_W-1:0] c_rec;
  input [PEND_W-1:0] c_pend;
  input [2*WAYS-1:0] c_taken;
  input c_found_a;
  input c_found_b;
  input c_live;
  input c_dbe;
  input [2*SUR_ORD_W-1:0] a_rec;
  input [2*PEND_W-1:0] a_pend;
  input [SUR_NOTIONAL_W-1:0] ari_notional_p9;
  input [SUR_PRICE_W-1:0] ari_price_p9;

  // P10
  input d_valid;
  input [SUR_OP_W-1:0] d_kind;
  input [KEY_W-1:0] d_key_a;
  input [KEY_W-1:0] d_key_b;
  input [SET_W-1:0] d_set0;
  input [SET_W-1:0] d_set1;
  input [SUR_ORD_W-1:0] d_rec;
  input [2*WAYS-1:0] d_taken;
  input d_dbe;
  input d_event;
  input d_ev_close;
  input [1:0] d_v_close;
  input d_ev_rec_we;
  input [SUR_ORD_W-1:0] d_ev_rec;
  input d_ev_pend_clear;

  // P11
  input l_valid;
  input [SUR_OP_W-1:0] l_kind;
  input [KEY_W-1:0] l_key_a;
  input [KEY_W-1:0] l_key_b;
  input [SUR_ACCT_FIELD_W-1:0] l_account;
  input [SUR_SYM_FIELD_W-1:0] l_symbol;
  input l_sell;
  input l_short;
  input l_market;
  input [SUR_QTY_W-1:0] l_qty;
  input [SUR_ORD_W-1:0] l_rec;
  input [PEND_W-1:0] l_pend;
  input [SUR_HANDLE_W-1:0] l_handle;
  input l_found;
  input l_sbe;
  input l_dbe;
  input vdt_commit_p11;

  // table commands: the command's own fields hold still until it is done,
  // and the key lookup of a retire at P10
  input [SUR_TID_W-1:0] ctl_table_p0;
  input [SUR_CTL_ADDR_W-1:0] ctl_addr_p0;
  input [SUR_GEN_W-1:0] retire_gen;
  input [KEY_W-1:0] retire_key;
  input [SET_W-1:0] retire_set0;
  input [SET_W-1:0] retire_set1;
  input d_key_found;
  input [SUR_HANDLE_W-1:0] d_key_handle;
  input [2:0] d_key_place;
  input [2*WAYS-1:0] d_clear_ways;

  // allocator
  input [SUR_TOKEN_W-1:0] spare_token;
  input [FREE_W-1:0] free_count;

  // commit bus
  output bus_idx_we;
  output bus_idx_insert;
  output bus_idx_sub;
  output [1:0] bus_idx_way;
  output [WAYS-1:0] bus_idx_ways;
  output bus_idx_clear;
  output [SET_W-1:0] bus_idx_set;
  output [KEY_W-1:0] bus_idx_key;
  output [SUR_HANDLE_W-1:0] bus_idx_handle;
  output [IDX_W-1:0] bus_idx_word;
  output bus_rec_we;
  output [SUR_HANDLE_W-1:0] bus_rec_handle;
  output reg [SUR_ORD_W-1:0] bus_rec_data;
  output bus_pend_we;
  output [SUR_HANDLE_W-1:0] bus_pend_handle;
  output [PEND_W-1:0] bus_pend_data;
  output bus_take;
  output bus_give;
  output [SUR_TOKEN_W-1:0] bus_give_token;

  // results
  output [SUR_TOKEN_W-1:0] wot_token_p11;
  output [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  output wot_fail_p10;
  output [SUR_REASON_W-1:0] wot_reason_p10;
  output wot_dbe_p10;
  output wot_ctl_done;
  output [SUR_CTL_DATA_W-1:0] wot_ctl_rdata;
  output [3:0] wot_ctl_status;

  // lowest reason among the checks that apply to the kind
  function [SUR_REASON_W-1:0] order_reason;
    input [SUR_OP_W-1:0] kind;
    input dbe;
    input found_a;
    input target_live;
    input mismatch;
    input closing;
    input found_b;
    input full;
    input free;
    reg is_new;
    reg is_target;
    reg is_insert;
    begin
      is_new       = (kind == SUR_OP_NEW);
      is_target    = (kind == SUR_OP_CANCEL) || (kind == SUR_OP_REPLACE);
      is_insert    = is_new || (kind == SUR_OP_REPLACE);
      order_reason = SUR_RSN_NONE;
      if (!is_new && !is_target) order_reason = SUR_RSN_NONE;
      else if (dbe) order_reason = SUR_RSN_ECC;
      else if (is_target && !target_live) order_reason = SUR_RSN_UNKNOWN_ORDER;
      else if (is_target && mismatch) order_reason = SUR_RSN_ORDER_MISMATCH;
      else if (is_target && closing) order_reason = SUR_RSN_ORDER_CLOSING;
      else if ((is_new && found_a) || (!is_new && found_b)) order_reason = SUR_RSN_DUPLICATE_ID;
      else if (is_insert && full) order_reason = SUR_RSN_INDEX_FULL;
      else if (is_insert && !free) order_reason = SUR_RSN_ORDERS_FULL;
    end
  endfunction

  // side code, 3 for a short sale, 2 for another sell and 1 for a buy
  function [1:0] side_code;
    input sell;
    input short;
    begin
      side_code = short ? 2'd3 : sell ? 2'd2 : 2'd1;
    end
  endfunction

  function [2:0] ways_taken;
    input [WAYS-1:0] taken;
    integer w;
    begin
      ways_taken = 3'd0;
      for (w = 0; w < WAYS; w = w + 1) begin
        ways_taken = ways_taken + {2'b00, taken[w]};
      end
    end
  endfunction

  function [1:0] lowest_free;
    input [WAYS-1:0] taken;
    integer w;
    begin
      lowest_free = 2'd0;
      for (w = WAYS - 1; w >= 0; w = w - 1) begin
        if (!taken[w]) lowest_free = w[1:0];
      end
    end
  endfunction

  function [WAYS-1:0] way_select;
    input [1:0] way;
    integer w;
    begin
      way_select = {WAYS{1'b0}};
      for (w = 0; w < WAYS; w = w + 1) way_select[w] = (way == w[1:0]);
    end
  endfunction

  genvar g;

  // ---------------------------------------------------------------------
  // P10: the operation at P10 as it will write at P11
  // ---------------------------------------------------------------------

  wire             d_new = d_valid & (d_kind == SUR_OP_NEW);
  wire             d_cancel = d_valid & (d_kind == SUR_OP_CANCEL);
  wire             d_replace = d_valid & (d_kind == SUR_OP_REPLACE);
  wire [      2:0] d_count0 = ways_taken(d_taken[WAYS-1:0]);
  wire [      2:0] d_count1 = ways_taken(d_taken[2*WAYS-1:WAYS]);
  wire             d_place_sub = (d_count1 < d_count0);
  wire [      1:0] d_place_way = d_place_sub ? lowest_free(d_taken[2*WAYS-1:WAYS]) : lowest_free(d_taken[WAYS-1:0]);
  wire [SET_W-1:0] d_place_set = d_place_sub ? d_set1 : d_set0;
  wire             d_close;
  wire [KEY_W-1:0] d_close_key = {d_rec[SUR_ORD_SESSION+:SUR_SESSION_W], d_rec[SUR_ORD_CLORDID+:SUR_CLORDID_W]};
  wire             d_close_sub = d_rec[SUR_ORD_INDEX_WAY+WAY_SUB];
  wire [      1:0] d_close_way = d_rec[SUR_ORD_INDEX_WAY+:2];
  wire [SET_W-1:0] d_close_set0;
  wire [SET_W-1:0] d_close_set1;
  wire [SET_W-1:0] d_close_set = d_close_sub ? d_close_set1 : d_close_set0;
  wire             d_pass;

  // the event checks have already qualified the close
  assign d_close = d_valid & d_event & d_ev_close;

  // Table commands. A retire removes the index entry of its key only when
  // the entry names the retired handle, and an INDEX clear fences the ways
  // that read with a double-bit error and were not written since.
  wire                    retire_ok = ({1'b0, ctl_addr_p0} < {1'b0, ORDERS_LIMIT});
  wire [SUR_HANDLE_W-1:0] retire_handle = ctl_addr_p0[SUR_HANDLE_W-1:0];
  wire                    clear_ok = ({1'b0, ctl_addr_p0[ADDR_SET_W-1:0]} < SETS_LIMIT);
  wire                    xid_clear_ok = (ctl_addr_p0 < XID_SETS_LIMIT);
  wire                    clear_sub = ctl_addr_p0[CLEAR_SUB];
  wire [       SET_W-1:0] clear_set = ctl_addr_p0[SET_W-1:0];
  wire                    d_retire = d_valid & (d_kind == SUR_OP_CTL_ORDER_RETIRE) & retire_ok;
  wire                    d_remove = d_retire & d_key_found & (d_key_handle == retire_handle);
  wire                    d_remove_sub = d_key_place[WAY_SUB];
  wire [             1:0] d_remove_way = d_key_place[1:0];
  wire [       SET_W-1:0] d_remove_set = d_remove_sub ? retire_set1 : retire_set0;
  wire                    d_clear = d_valid & (d_kind == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX) & clear_ok;
  wire [        WAYS-1:0] d_clear_mask = clear_sub ? d_clear_ways[2*WAYS-1:WAYS] : d_clear_ways[WAYS-1:0];
  wire                    d_clearing = d_clear & (|d_clear_mask);

  sur_hash #(
      .KEY_W(KEY_W),
      .SET_W(SET_W)
  ) u_hash_close (
      .key (d_close_key),
      .set0(d_close_set0),
      .set1(d_close_set1)
  );

  // ---------------------------------------------------------------------
  // P9: checks, once as is and once with the operation at P10 applied
  // ---------------------------------------------------------------------

  wire [               1:0] c_side;
  wire [               1:0] c_rec_side;
  wire                      c_mismatch;
  wire                      c_closing;
  wire                      c_free;
  wire                      key_a_closed;
  wire                      key_b_closed;
  wire [        2*WAYS-1:0] way_closed;
  wire                      key_a_retired;
  wire                      key_b_retired;
  wire [        2*WAYS-1:0] way_retired;
  wire [  SUR_REASON_W-1:0] reason_applied  [0:1];
  reg  [  SUR_REASON_W-1:0] reason_as_is_q;
  reg  [  SUR_REASON_W-1:0] reason_closed_q;
  reg  [   SUR_PRICE_W-1:0] order_price;
  reg  [SUR_NOTIONAL_W-1:0] order_notional;

  assign c_side = side_code(c_sell, c_short);
  assign c_rec_side = side_code(c_rec[SUR_ORD_SIDE], c_rec[SUR_ORD_SHORT]);

  assign c_mismatch = (c_rec[SUR_ORD_ACCOUNT +: SUR_ACCT_FIELD_W] != c_account)
                    | (c_rec[SUR_ORD_SYMBOL +: SUR_SYM_FIELD_W] != c_symbol)
                    | (c_rec_side != c_side)
                    | ((c_kind == SUR_OP_REPLACE) & (c_rec[SUR_ORD_IS_MARKET] != c_market));

  // A replacement stays closing until its replace ack clears the flag.
  assign c_closing = c_pend[PEND_VALID] | c_rec[SUR_ORD_REPLACEMENT];

  // handles left after the commit at P11 in this cycle
  assign c_free = bus_give | (free_count > FREE_ONE) | ((free_count == FREE_ONE) & ~bus_take);

  // The operation at P10 is never an order when this one is. An event there
  // can rewrite the target's record and pending word, and a close also frees
  // its key, its way and its handle. What the event writes hangs on the
  // commit at P11, so we check the applied view for both outcomes there,
  // pick one at the end of P9 and pick again at P10.
  assign key_a_closed = d_valid & d_event & (d_close_key == c_key_a);
  assign key_b_closed = d_valid & d_event & (d_close_key == c_key_b);

  // A retire at P10 always commits and removes its key as a close does.
  assign key_a_retired = d_remove & (retire_key == c_key_a);
  assign key_b_retired = d_remove & (retire_key == c_key_b);

  generate
    for (g = 0; g < 2 * WAYS; g = g + 1) begin : gen_close_way
      localparam WAY = g % WAYS;
      localparam SUB = g / WAYS;
      localparam [1:0] WAY_CODE = WAY[1:0];
      wire [SET_W-1:0] bucket = (SUB == 0) ? c_set0 : c_set1;
      assign way_closed[g] = d_valid & d_event & (d_close_sub == (SUB != 0)) & (d_close_way == WAY_CODE)
                           & (d_close_set == bucket);
      assign way_retired[g] = d_remove & (d_remove_sub == (SUB != 0)) & (d_remove_way == WAY_CODE)
                            & (d_remove_set == bucket);
    end

    for (g = 0; g < 2; g = g + 1) begin : gen_applied
      wire [SUR_ORD_W-1:0] rec = a_rec[g*SUR_ORD_W+:SUR_ORD_W];
      wire [PEND_W-1:0] pend = a_pend[g*PEND_W+:PEND_W];
      wire closed = d_v_close[g];
      wire [1:0] rec_side = side_code(rec[SUR_ORD_SIDE], rec[SUR_ORD_SHORT]);
      wire                 mismatch = (rec[SUR_ORD_ACCOUNT +: SUR_ACCT_FIELD_W] != c_account)
                                    | (rec[SUR_ORD_SYMBOL +: SUR_SYM_FIELD_W] != c_symbol)
                                    | (rec_side != c_side)
                                    | ((c_kind == SUR_OP_REPLACE) & (rec[SUR_ORD_IS_MARKET] != c_market));
      wire closing = pend[PEND_VALID] | rec[SUR_ORD_REPLACEMENT];
      wire live = (rec[SUR_ORD_STATE+:SUR_STATE_W] != SUR_ST_FREE);

      assign reason_applied[g] = order_reason(
          c_kind & {SUR_OP_W{c_valid}},
          c_dbe,
          c_found_a & ~(closed & key_a_closed) & ~key_a_retired,
          c_found_a & ~(closed & key_a_closed) & ~key_a_retired & live,
          mismatch,
          closing,
          c_found_b & ~(closed & key_b_closed) & ~key_b_retired,
          &(c_taken & ~({2 * WAYS{closed}} & way_closed) & ~way_retired),
          c_free | (d_valid & d_event & closed)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reason_as_is_q  <= SUR_RSN_NONE;
      reason_closed_q <= SUR_RSN_NONE;
    end else begin
      reason_as_is_q <= order_reason(
          c_kind & {SUR_OP_W{c_valid}},
          c_dbe,
          c_found_a,
          c_found_a & c_live,
          c_mismatch,
          c_closing,
          c_found_b,
          &c_taken,
          c_free
      );
      reason_closed_q <= (l_valid & vdt_commit_p11) ? reason_applied[1] : reason_applied[0];
    end
  end

  // Price and notional of a new order or replacement, held for its commit.
  // One register serves P10 and P11 because orders launch at least two
  // cycles apart, so the next one reaches P9 only as this one commits.
  always @(posedge clk) begin
    if (c_valid & ((c_kind == SUR_OP_NEW) | (c_kind == SUR_OP_REPLACE))) begin
      order_price    <= ari_price_p9;
      order_notional <= ari_notional_p9;
    end
  end

  // ---------------------------------------------------------------------
  // P10 results and P11 write intents
  // ---------------------------------------------------------------------

  reg                  wr_idx;
  reg                  wr_idx_sub;
  reg  [          1:0] wr_idx_way;
  reg  [    SET_W-1:0] wr_idx_set;
  reg                  wr_rec;
  reg                  wr_pend;
  reg                  wr_close;
  reg                  wr_alloc;
  reg                  wr_event;
  reg                  wr_retire;
  reg                  wr_clear;
  reg  [     WAYS-1:0] wr_idx_ways;
  reg  [SUR_GEN_W-1:0] wr_next_gen;
  reg  [SUR_ORD_W-1:0] wr_ev_rec;
  reg  [    KEY_W-1:0] wr_idx_key;
  reg  [SUR_GEN_W-1:0] retire_next_gen;
  wire                 y_applied;

  // the operation one ahead commits in this cycle
  assign y_applied      = l_valid & vdt_commit_p11;
  assign wot_reason_p10 = y_applied ? reason_closed_q : reason_as_is_q;
  assign wot_fail_p10   = (wot_reason_p10 != SUR_RSN_NONE);
  assign wot_dbe_p10    = d_valid & d_dbe;
  assign d_pass         = ~wot_fail_p10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_idx      <= 1'b0;
      wr_idx_sub  <= 1'b0;
      wr_idx_way  <= 2'd0;
      wr_idx_set  <= {SET_W{1'b0}};
      wr_rec      <= 1'b0;
      wr_pend     <= 1'b0;
      wr_close    <= 1'b0;
      wr_alloc    <= 1'b0;
      wr_event    <= 1'b0;
      wr_retire   <= 1'b0;
      wr_clear    <= 1'b0;
      wr_idx_ways <= {WAYS{1'b0}};
      wr_next_gen <= {SUR_GEN_W{1'b0}};
    end else begin
      wr_alloc <= (d_new | d_replace) & d_pass;
      wr_close <= d_close;
      wr_event <= d_valid & d_event;
      wr_retire <= d_retire;
      wr_clear <= d_clear;
      wr_idx <= ((d_new | d_replace) & d_pass) | d_close | d_remove | d_clearing;
      wr_rec <= ((d_new | d_replace) & d_pass) | (d_valid & d_event & d_ev_rec_we) | d_retire;
      wr_pend <= ((d_cancel | d_replace) & d_pass) | (d_valid & d_event & d_ev_pend_clear) | d_retire;
      wr_idx_sub <= d_close ? d_close_sub : d_retire ? d_remove_sub : d_clear ? clear_sub : d_place_sub;
      wr_idx_way <= d_close ? d_close_way : d_retire ? d_remove_way : d_place_way;
      wr_idx_set <= d_close ? d_close_set : d_retire ? d_remove_set : d_clear ? clear_set : d_place_set;
      wr_idx_ways <= d_clear ? d_clear_mask : way_select(d_close ? d_close_way : d_retire ? d_remove_way : d_place_way);
      wr_next_gen <= d_rec[SUR_ORD_GEN+:SUR_GEN_W] + {{(SUR_GEN_W - 1) {1'b0}}, 1'b1};
    end
  end

  // The snoops of every stage compare the index key of the P11 write, so we
  // pick it at P10 and they see a register. Only an order that passes
  // writes the index, so the key of one that fails goes unread.
  always @(posedge clk) begin
    wr_ev_rec  <= d_ev_rec;
    wr_idx_key <= (d_new | d_replace) ? (d_new ? d_key_a : d_key_b) : d_retire ? retire_key : d_close_key;
  end

  // The retire generation holds still from the launch, so its increment is
  // a register by P11.
  always @(posedge clk) begin
    retire_next_gen <= retire_gen + {{(SUR_GEN_W - 1) {1'b0}}, 1'b1};
  end

  // ---------------------------------------------------------------------
  // P11: commit
  // ---------------------------------------------------------------------

  wire                    l_new = l_valid & (l_kind == SUR_OP_NEW);
  wire                    l_replace = l_valid & (l_kind == SUR_OP_REPLACE);
  wire                    l_read = l_valid & (l_kind == SUR_OP_CTL_ORDER_READ);
  wire                    l_retire = l_valid & (l_kind == SUR_OP_CTL_ORDER_RETIRE);
  wire                    l_clear = l_valid & (l_kind == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_INDEX);
  wire                    l_xid_clear = l_valid & (l_kind == SUR_OP_CTL_CLEAR) & (ctl_table_p0 == SUR_TID_EXECID);
  wire [       KEY_W-1:0] l_new_key = l_new ? l_key_a : l_key_b;
  wire [ SUR_TOKEN_W-1:0] l_target_token = {l_rec[SUR_ORD_GEN+:SUR_GEN_W], l_handle};
  wire                    bus_commit;
  wire [       KEY_W-1:0] fence_key;
  wire [SUR_HANDLE_W-1:0] spare_handle;
  wire [   SUR_GEN_W-1:0] spare_gen;
  reg  [   SUR_ORD_W-1:0] l_soft_rec;

  assign spare_handle = spare_token[SUR_HANDLE_W-1:0];
  assign spare_gen = spare_token[SUR_HANDLE_W+:SUR_GEN_W];

  // An INDEX clear leaves its ways taken by a key that hashes to the next set
  // in both sub-tables, so no lookup ever reads it in this bucket. The way is
  // freed only by the close of an order whose record still names it.
  assign fence_key = {{(KEY_W - SET_W) {1'b0}}, wr_idx_set + {{(SET_W - 1) {1'b0}}, 1'b1}};

  assign bus_commit = l_valid & vdt_commit_p11;
  assign bus_idx_we = bus_commit & wr_idx;
  assign bus_idx_insert = wr_alloc;
  assign bus_idx_sub = wr_idx_sub;
  assign bus_idx_way = wr_idx_way;
  assign bus_idx_ways = wr_idx_ways;
  assign bus_idx_clear = wr_clear;
  assign bus_idx_set = wr_idx_set;
  assign bus_idx_key = wr_idx_key;
  assign bus_idx_handle = wr_alloc ? spare_handle : l_handle;
  assign bus_idx_word = wr_alloc ? {spare_handle, l_new_key, 1'b1} : wr_clear ? {{SUR_HANDLE_W{1'b0}}, fence_key, 1'b1}
                      : {IDX_W{1'b0}};

  assign bus_rec_we = bus_commit & wr_rec;
  assign bus_rec_handle = wr_alloc ? spare_handle : wr_retire ? retire_handle : l_handle;

  // new record of a new order or a replacement, or the record an event leaves
  always @* begin
    bus_rec_data = {SUR_ORD_W{1'b0}};
    if (wr_alloc) begin
      bus_rec_data[SUR_ORD_STATE+:SUR_STATE_W]        = SUR_ST_SENT;
      bus_rec_data[SUR_ORD_GEN+:SUR_GEN_W]            = spare_gen;
      bus_rec_data[SUR_ORD_SESSION+:SUR_SESSION_W]    = l_new_key[SUR_CLORDID_W+:SUR_SESSION_W];
      bus_rec_data[SUR_ORD_SIDE]                      = l_sell;
      bus_rec_data[SUR_ORD_SHORT]                     = l_short;
      bus_rec_data[SUR_ORD_IS_MARKET]                 = l_market;
      bus_rec_data[SUR_ORD_REPLACEMENT]               = l_replace;
      bus_rec_data[SUR_ORD_ACCOUNT+:SUR_ACCT_FIELD_W] = l_account;
      bus_rec_data[SUR_ORD_SYMBOL+:SUR_SYM_FIELD_W]   = l_symbol;
      bus_rec_data[SUR_ORD_LINK+:SUR_HANDLE_W]        = l_replace ? l_handle : {SUR_HANDLE_W{1'b0}};
      bus_rec_data[SUR_ORD_INDEX_WAY+:2]              = wr_idx_way;
      bus_rec_data[SUR_ORD_INDEX_WAY+WAY_SUB]         = wr_idx_sub;
      bus_rec_data[SUR_ORD_QTY+:SUR_QTY_W]            = l_qty;
      bus_rec_data[SUR_ORD_LEAVES+:SUR_QTY_W]         = l_qty;
      bus_rec_data[SUR_ORD_PRICE+:SUR_PRICE_W]        = order_price;
      bus_rec_data[SUR_ORD_RESERVED+:SUR_NOTIONAL_W]  = order_notional;
      bus_rec_data[SUR_ORD_CLORDID+:SUR_CLORDID_W]    = l_new_key[SUR_CLORDID_W-1:0];
    end else if (wr_retire) begin
      bus_rec_data[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_FREE;
      bus_rec_data[SUR_ORD_GEN+:SUR_GEN_W]     = retire_next_gen;
    end else begin
      bus_rec_data = wr_ev_rec;
    end
  end

  assign bus_pend_we = bus_commit & wr_pend;
  assign bus_pend_handle = wr_retire ? retire_handle : l_handle;
  assign bus_pend_data   = (wr_event | wr_retire) ? {PEND_W{1'b0}}
                         : {l_replace ? spare_handle : {SUR_HANDLE_W{1'b0}}, l_replace, 1'b1};

  assign bus_take = bus_commit & wr_alloc;
  assign bus_give = bus_commit & wr_close;
  assign bus_give_token = {wr_next_gen, l_handle};

  assign wot_token_p11 = (l_new | l_replace) ? spare_token : l_target_token;
  assign wot_orig_token_p11 = l_replace ? l_target_token : {SUR_TOKEN_W{1'b0}};

  // Order read: the record as software sees it, with the pending state. A
  // close leaves the old fields in a FREE record, so such a record reads as
  // its state and generation alone.
  always @* begin
    l_soft_rec = l_rec;
    if (l_rec[SUR_ORD_STATE+:SUR_STATE_W] == SUR_ST_FREE) begin
      l_soft_rec                             = {SUR_ORD_W{1'b0}};
      l_soft_rec[SUR_ORD_STATE+:SUR_STATE_W] = SUR_ST_FREE;
      l_soft_rec[SUR_ORD_GEN+:SUR_GEN_W]     = l_rec[SUR_ORD_GEN+:SUR_GEN_W];
    end else if (l_pend[PEND_VALID]) begin
      l_soft_rec[SUR_ORD_STATE+:SUR_STATE_W] = l_pend[PEND_REPLACE] ? SUR_ST_REPLACE_SENT : SUR_ST_CANCEL_SENT;
      if (l_pend[PEND_REPLACE]) l_soft_rec[SUR_ORD_LINK+:SUR_HANDLE_W] = l_pend[PEND_LINK+:SUR_HANDLE_W];
    end
  end

  // Writes return no data. A retire or INDEX clear gives the errors of the
  // index words it read, and the EXECID clear none.
  assign wot_ctl_done = l_read | l_retire | l_clear | l_xid_clear;
  assign wot_ctl_rdata = l_read ? {{(SUR_CTL_DATA_W - SUR_ORD_W) {1'b0}}, l_soft_rec} : {SUR_CTL_DATA_W{1'b0}};
  assign wot_ctl_status = l_read ? {~l_found, 1'b0, l_sbe, l_dbe}
                        : l_retire ? {~retire_ok, 1'b0, l_sbe, l_dbe}
                        : l_clear ? {~clear_ok, 1'b0, l_sbe, l_dbe} : {~xid_clear_ok, 3'b000};

endmodule
