// Decision and commit of the wash matcher, P9 to P11
//
// At P9 an order's reason is worked out twice on its merged view: as it is,
// and with the close or unmark of the event at P10 applied. P10 picks one by
// that event's commit and works out the slot to take, the way to create, the
// slots to mark and the slot to free on the view after the commit at P11. P11
// builds the words and issues every write of the operation. The commit at
// P11 enters P9 and P10 only as slot masks applied after the compares, which
// keeps vdt_commit_p11 off the comparators. A WASH clear and an ORDER retire
// take the same paths: the clear empties its way, or every way of its set,
// and the retire frees the slot of its handle as a close does.
module sur_wsh_decide (
  clk,
  rst_n,
  check_order,
  check_sell,
  check_market,
  check_price,
  check_policy,
  check_tag_dbe,
  check_pay_dbe,
  check_found,
  check_focus,
  check_key,
  check_set0,
  check_set1,
  check_taken,
  check_word,
  decide_order,
  decide_event,
  decide_sell,
  decide_handle,
  decide_found,
  decide_focus,
  decide_key,
  decide_set0,
  decide_set1,
  decide_taken,
  decide_word,
  decide_clear,
  decide_clear_all,
  commit_order,
  commit_sell,
  commit_market,
  commit_short,
  commit_session,
  commit_price,
  commit_key,
  commit_word,
  commit_retire,
  commit_handle,
  wot_token_p11,
  wot_close_p10,
  wot_unmark_p10,
  vdt_commit_p11,
  vdt_mark_p11,
  wsh_fail_p10,
  wsh_reason_p10,
  wsh_cancel_p10,
  order_dbe_p10,
  wsh_cancel_mask_p11,
  wsh_cancel_slots_p11,
  bus_tag_we,
  bus_tag_we_by_commit,
  bus_tag_ways,
  bus_tag_word,
  bus_pay_we,
  bus_pay_we_by_commit,
  bus_pay_word,
  bus_focus,
  bus_loc_we,
  bus_loc_handle,
  bus_loc_word
);

  `include "sur_defs.vh"

  parameter WASH_SETS = 4096;

  localparam SET_W = $clog2(WASH_SETS);
  localparam WAYS = SUR_WASH_WAYS;
  localparam WAY_W = SUR_WASH_WAY_W;
  localparam TAGS = 2 * WAYS;
  localparam SIDE_SLOTS = SUR_WASH_SLOTS;
  localparam SLOTS = 2 * SIDE_SLOTS;
  localparam WORD_W = SLOTS * SUR_WS_W;
  localparam KEY_W = SUR_WASH_KEY_W;
  localparam LOC_PAD_W = SUR_WASH_SET_W - SET_W;

  // tag word
  localparam TAG_W = 1 + KEY_W;

  // place of an entry: sub-table, set and way
  localparam FOC_WAY = 0;
  localparam FOC_SET = FOC_WAY + WAY_W;
  localparam FOC_SUB = FOC_SET + SET_W;
  localparam FOC_W = FOC_SUB + 1;

  input clk;
  input rst_n;
  input check_order;
  input check_sell;
  input check_market;
  input [SUR_WS_PRICE_W-1:0] check_price;
  input [SUR_POLICY_W-1:0] check_policy;
  input [TAGS-1:0] check_tag_dbe;
  input check_pay_dbe;
  input check_found;
  input [FOC_W-1:0] check_focus;
  input [KEY_W-1:0] check_key;
  input [SET_W-1:0] check_set0;
  input [SET_W-1:0] check_set1;
  input [TAGS-1:0] check_taken;
  input [WORD_W-1:0] check_word;
  input decide_order;
  input decide_event;
  input decide_sell;
  input [SUR_HANDLE_W-1:0] decide_handle;
  input decide_found;
  input [FOC_W-1:0] decide_focus;
  input [KEY_W-1:0] decide_key;
  input [SET_W-1:0] decide_set0;
  input [SET_W-1:0] decide_set1;
  input [TAGS-1:0] decide_taken;
  input [WORD_W-1:0] decide_word;
  input decide_clear;
  input decide_clear_all;
  input commit_order;
  input commit_sell;
  input commit_market;
  input commit_short;
  input [SUR_SESSION_W-1:0] commit_session;
  input [SUR_WS_PRICE_W-1:0] commit_price;
  input [KEY_W-1:0] commit_key;
  input [WORD_W-1:0] commit_word;
  input commit_retire;
  input [SUR_HANDLE_W-1:0] commit_handle;
  input [SUR_TOKEN_W-1:0] wot_token_p11;
  input wot_close_p10;
  input wot_unmark_p10;
  input vdt_commit_p11;
  input vdt_mark_p11;
  output wsh_fail_p10;
  output [SUR_REASON_W-1:0] wsh_reason_p10;
  output wsh_cancel_p10;
  output order_dbe_p10;
  output [SIDE_SLOTS-1:0] wsh_cancel_mask_p11;
  output [SIDE_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  output bus_tag_we;
  output [1:0] bus_tag_we_by_commit;
  output [WAYS-1:0] bus_tag_ways;
  output [TAG_W-1:0] bus_tag_word;
  output bus_pay_we;
  output [1:0] bus_pay_we_by_commit;
  output [WORD_W-1:0] bus_pay_word;
  output [FOC_W-1:0] bus_focus;
  output bus_loc_we;
  output [SUR_HANDLE_W-1:0] bus_loc_handle;
  output [SUR_WASH_LOC_W-1:0] bus_loc_word;

  // lowest wash reason of an order on one view of its entry
  function [SUR_REASON_W-1:0] wash_reason;
    input applies;
    input dbe;
    input found;
    input [TAGS-1:0] taken;
    input [SIDE_SLOTS-1:0] own_valid;
    input [SIDE_SLOTS-1:0] crossing;
    input [SIDE_SLOTS-1:0] opp_pending;
    input [SUR_POLICY_W-1:0] policy;
    begin
      wash_reason = SUR_RSN_NONE;
      if (!applies) wash_reason = SUR_RSN_NONE;
      else if (dbe) wash_reason = SUR_RSN_ECC;
      else if (!found && (&taken)) wash_reason = SUR_RSN_WASH_SET_FULL;
      else if (found && (&own_valid)) wash_reason = SUR_RSN_WASH_SIDE_FULL;
      else if (|(crossing & opp_pending)) wash_reason = SUR_RSN_WASH_PENDING;
      else if ((|crossing) && (policy != SUR_POLICY_CANCEL_OLD)) wash_reason = SUR_RSN_WASH_CROSS;
      else if (|crossing) wash_reason = SUR_RSN_WASH_RETRY;
    end
  endfunction

  function sends_cancels;
    input [SUR_REASON_W-1:0] reason;
    input [SUR_POLICY_W-1:0] policy;
    sends_cancels = (reason == SUR_RSN_WASH_RETRY) || ((reason == SUR_RSN_WASH_CROSS) && (policy == SUR_POLICY_BOTH));
  endfunction

  function [SIDE_SLOTS-1:0] lowest_clear16;
    input [SIDE_SLOTS-1:0] taken;
    integer i;
    begin
      lowest_clear16 = {SIDE_SLOTS{1'b0}};
      for (i = SIDE_SLOTS - 1; i >= 0; i = i - 1) begin
        if (!taken[i]) begin
          lowest_clear16    = {SIDE_SLOTS{1'b0}};
          lowest_clear16[i] = 1'b1;
        end
      end
    end
  endfunction

  function [WAY_W-1:0] lowest_free_way;
    input [WAYS-1:0] taken;
    integer i;
    begin
      lowest_free_way = {WAY_W{1'b0}};
      for (i = WAYS - 1; i >= 0; i = i - 1) begin
        if (!taken[i]) lowest_free_way = i[WAY_W-1:0];
      end
    end
  endfunction

  function [3:0] ways_taken;
    input [WAYS-1:0] taken;
    integer i;
    begin
      ways_taken = 4'd0;
      for (i = 0; i < WAYS; i = i + 1) begin
        ways_taken = ways_taken + {3'd0, taken[i]};
      end
    end
  endfunction

  function [SLOTS-1:0] valid_bits;
    input [WORD_W-1:0] word;
    integer i;
    begin
      valid_bits = {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        valid_bits[i] = word[i*SUR_WS_W+SUR_WS_VALID];
      end
    end
  endfunction

  function [SLOTS-1:0] pending_bits;
    input [WORD_W-1:0] word;
    integer i;
    begin
      pending_bits = {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        pending_bits[i] = word[i*SUR_WS_W+SUR_WS_PENDING];
      end
    end
  endfunction

  // slots that hold the order of a handle
  function [SLOTS-1:0] handle_bits;
    input [WORD_W-1:0] word;
    input [SUR_HANDLE_W-1:0] handle;
    integer i;
    begin
      handle_bits = {SLOTS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        handle_bits[i] = (word[i*SUR_WS_W+SUR_WS_TOKEN+:SUR_HANDLE_W] == handle);
      end
    end
  endfunction

  // a clear hits a place in its way, or anywhere in its set when it clears them all
  function cleared;
    input [FOC_W-1:0] clear_focus;
    input all;
    input [FOC_W-1:0] place;
    cleared = (clear_focus[FOC_SUB] == place[FOC_SUB]) & (clear_focus[FOC_SET+:SET_W] == place[FOC_SET+:SET_W])
            & (all | (clear_focus[FOC_WAY+:WAY_W] == place[FOC_WAY+:WAY_W]));
  endfunction

  // P9 checks
  wire [  SIDE_SLOTS-1:0] m9_cond;

  // P10 registers
  reg  [SUR_REASON_W-1:0] d10_reason_a;
  reg  [SUR_REASON_W-1:0] d10_reason_b;
  reg                     d10_cancel_a;
  reg                     d10_cancel_b;
  reg                     d10_dbe_a;
  reg                     d10_dbe_b;
  reg  [  SIDE_SLOTS-1:0] d10_cross;

  // P11 registers
  reg  [       SLOTS-1:0] w11_ins;
  reg  [       SLOTS-1:0] w11_mark;
  reg  [       SLOTS-1:0] w11_hold;
  reg                     w11_create;
  reg                     w11_last;
  reg                     w11_close;
  reg                     w11_unmark;
  reg                     w11_clear;
  reg                     w11_clear_all;
  reg  [       FOC_W-1:0] w11_focus;
  reg  [      WORD_W-1:0] word_commit;
  reg  [      WORD_W-1:0] word_idle;

  genvar g;

  // ---------------------------------------------------------------------
  // the write at P11 as seen by the stages behind it
  // ---------------------------------------------------------------------

  wire insert11 = vdt_commit_p11 & commit_order;
  wire mark11 = vdt_mark_p11 & commit_order;
  wire free11 = vdt_commit_p11 & w11_close;
  wire unmark11 = vdt_commit_p11 & w11_unmark;
  wire remove11 = free11 & (|w11_hold) & w11_last;
  wire [SLOTS-1:0] valid11 = valid_bits(commit_word);
  wire [SLOTS-1:0] pending11 = pending_bits(commit_word);
  wire clear11 = w11_clear;

  // A write at the place a stage had, or the creation of its key, replaces
  // its view. The place and key compares are on registers only.
  wire hit9_place = check_found & (w11_focus == check_focus);
  wire hit9_create = commit_order & w11_create & check_order & (commit_key == check_key);
  wire hit9 = bus_pay_we & (hit9_place | hit9_create);
  wire hit9_clear = clear11 & check_found & cleared(w11_focus, w11_clear_all, check_focus);
  wire hit10_place = decide_found & (w11_focus == decide_focus);
  wire hit10_create = commit_order & w11_create & decide_order & (commit_key == decide_key);
  wire hit10_loc = commit_order & decide_event & (wot_token_p11[SUR_HANDLE_W-1:0] == decide_handle);
  wire hit10 = bus_pay_we & (hit10_place | hit10_create | hit10_loc);
  wire hit10_clear = clear11 & decide_order & decide_found & cleared(w11_focus, w11_clear_all, decide_focus);

  // slot bits after the write
  wire [SLOTS-1:0] ins_on = {SLOTS{insert11}} & w11_ins;
  wire [SLOTS-1:0] bus_valid = ((valid11 & ~({SLOTS{free11}} & w11_hold)) | ins_on) & ~{SLOTS{clear11}};
  wire [SLOTS-1:0] bus_pending = (pending11 | ({SLOTS{mark11}} & w11_mark)) & ~({SLOTS{unmark11}} & w11_hold) & ~ins_on
                               & ~{SLOTS{clear11}};

  // ---------------------------------------------------------------------
  // P9: checks, without and with the event at P10
  // ---------------------------------------------------------------------

  // The operation at P11 and the order at P9 saw the same earlier writes, so on a
  // hit the register view differs from the written word only in the bits the
  // write changes, and the compares of the register view still hold.
  sur_wsh_match u_match (
      .word    (check_word),
      .sell    (check_sell),
      .market  (check_market),
      .price   (check_price),
      .crossing(m9_cond)
  );

  wire new_opposing = (commit_sell != check_sell);
  wire new_cond = check_market | commit_market | (check_sell ? (commit_price >= check_price) : (commit_price <= check_price));
  wire [SLOTS-1:0] valid9 = hit9 ? bus_valid : (valid_bits(check_word) & ~{SLOTS{hit9_clear}});
  wire [SLOTS-1:0] pending9 = hit9 ? bus_pending : pending_bits(check_word);
  wire [SIDE_SLOTS-1:0] ins_opp9 = check_sell ? ins_on[SIDE_SLOTS-1:0] : ins_on[SLOTS-1:SIDE_SLOTS];
  wire [SIDE_SLOTS-1:0] cond9 = ({SIDE_SLOTS{hit9 & new_opposing}} & ins_opp9 & {SIDE_SLOTS{new_cond}})
                              | (~({SIDE_SLOTS{hit9 & new_opposing}} & ins_opp9) & m9_cond);
  wire [SIDE_SLOTS-1:0] own_valid9 = check_sell ? valid9[SLOTS-1:SIDE_SLOTS] : valid9[SIDE_SLOTS-1:0];
  wire [SIDE_SLOTS-1:0] opp_valid9 = check_sell ? valid9[SIDE_SLOTS-1:0] : valid9[SLOTS-1:SIDE_SLOTS];
  wire [SIDE_SLOTS-1:0] opp_pending9 = check_sell ? pending9[SIDE_SLOTS-1:0] : pending9[SLOTS-1:SIDE_SLOTS];
  wire [SIDE_SLOTS-1:0] cross9 = cond9 & opp_valid9;
  wire found9 = check_order & ((check_found & ~(remove11 & hit9_place) & ~hit9_clear) | (insert11 & hit9_create));
  wire [FOC_W-1:0] focus9 = (insert11 & hit9_create) ? w11_focus : check_focus;
  wire dbe9 = check_order & ((|check_tag_dbe) | (found9 & check_pay_dbe & ~hit9));

  // The event at P10: its slot, and whether freeing it empties the entry. The
  // slot is looked up on the view after the commit at P11, so an event right
  // behind the order it closes finds the order's slot.
  wire [SLOTS-1:0] bus_holds = (~ins_on & handle_bits(
      commit_word, decide_handle
  )) | (ins_on & {SLOTS{wot_token_p11[SUR_HANDLE_W-1:0] == decide_handle}});
  wire [SLOTS-1:0] valid10 = hit10 ? bus_valid : (valid_bits(decide_word) & ~{SLOTS{hit10_clear}});
  wire [SLOTS-1:0] pending10 = hit10 ? bus_pending : pending_bits(decide_word);
  wire [SLOTS-1:0] hold10 = valid10 & (hit10 ? bus_holds : handle_bits(decide_word, decide_handle));
  wire last10 = (|hold10) & ~(|(valid10 & ~hold10));
  wire event10 = decide_event & (decide_found | (insert11 & hit10_loc));
  wire found10 = decide_order & ((decide_found & ~(remove11 & hit10_place) & ~hit10_clear) | (insert11 & hit10_create));
  wire [FOC_W-1:0] focus10 = (insert11 & (hit10_create | hit10_loc)) ? w11_focus : decide_focus;
  wire same9 = event10 & found9 & (focus10 == focus9);
  wire gone9 = decide_clear & found9 & cleared(decide_focus, decide_clear_all, focus9);
  wire close9 = same9 & wot_close_p10;
  wire clear9 = same9 & (wot_close_p10 | wot_unmark_p10);
  wire remove9 = event10 & wot_close_p10 & last10;
  wire [SIDE_SLOTS-1:0] hold_own = check_sell ? hold10[SLOTS-1:SIDE_SLOTS] : hold10[SIDE_SLOTS-1:0];
  wire [SIDE_SLOTS-1:0] hold_opp = check_sell ? hold10[SIDE_SLOTS-1:0] : hold10[SLOTS-1:SIDE_SLOTS];
  wire [SIDE_SLOTS-1:0] own_valid_b = own_valid9 & ~({SIDE_SLOTS{close9}} & hold_own);
  wire [SIDE_SLOTS-1:0] opp_valid_b = opp_valid9 & ~({SIDE_SLOTS{close9}} & hold_opp);
  wire [SIDE_SLOTS-1:0] opp_pending_b = opp_pending9 & ~({SIDE_SLOTS{clear9}} & hold_opp);
  wire [SIDE_SLOTS-1:0] cross_b = cross9 & opp_valid_b & ~{SIDE_SLOTS{gone9}};
  wire found9_b = found9 & ~(remove9 & same9) & ~gone9;
  wire [TAGS-1:0] freed9;
  wire [TAGS-1:0] wiped9;
  // A removal at P10 writes a zero tag before the order decides, so a bad tag
  // in that way decides nothing.
  wire dbe9_b = check_order & ((|(check_tag_dbe & ~wiped9 & ~freed9)) | (found9_b & check_pay_dbe & ~hit9));

  generate
    for (g = 0; g < TAGS; g = g + 1) begin : gen_freed
      localparam SUB = g / WAYS;
      localparam WAY = g % WAYS;
      localparam [0:0] SUB_CODE = SUB[0];
      localparam [WAY_W-1:0] WAY_CODE = WAY[WAY_W-1:0];
      assign freed9[g] = remove9 & (focus10[FOC_SUB] == SUB_CODE) & (focus10[FOC_WAY+:WAY_W] == WAY_CODE)
                       & (focus10[FOC_SET+:SET_W] == ((g < WAYS) ? check_set0 : check_set1));
      assign wiped9[g] = decide_clear & (decide_focus[FOC_SUB] == SUB_CODE)
                       & (decide_clear_all | (decide_focus[FOC_WAY+:WAY_W] == WAY_CODE))
                       & (decide_focus[FOC_SET+:SET_W] == ((g < WAYS) ? check_set0 : check_set1));
    end
  endgenerate

  wire [SUR_REASON_W-1:0] reason9_a = wash_reason(
      check_order, dbe9, found9, check_taken, own_valid9, cross9, opp_pending9, check_policy
  );
  wire [SUR_REASON_W-1:0] reason9_b = wash_reason(
      check_order, dbe9_b, found9_b, check_taken & ~freed9 & ~wiped9, own_valid_b, cross_b, opp_pending_b, check_policy
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d10_reason_a <= SUR_RSN_NONE;
      d10_reason_b <= SUR_RSN_NONE;
      d10_cancel_a <= 1'b0;
      d10_cancel_b <= 1'b0;
      d10_dbe_a    <= 1'b0;
      d10_dbe_b    <= 1'b0;
      d10_cross    <= {SIDE_SLOTS{1'b0}};
    end else begin
      d10_reason_a <= reason9_a;
      d10_reason_b <= reason9_b;
      d10_cancel_a <= sends_cancels(reason9_a, check_policy);
      d10_cancel_b <= sends_cancels(reason9_b, check_policy);
      d10_dbe_a    <= dbe9;
      d10_dbe_b    <= dbe9_b;
      d10_cross    <= {SIDE_SLOTS{check_order}} & cross9;
    end
  end

  // ---------------------------------------------------------------------
  // P10: decision, and the writes of P11 on the view after the commit ahead
  // ---------------------------------------------------------------------


  assign wsh_reason_p10 = vdt_commit_p11 ? d10_reason_b : d10_reason_a;
  assign wsh_fail_p10   = vdt_commit_p11 ? (d10_reason_b != SUR_RSN_NONE) : (d10_reason_a != SUR_RSN_NONE);
  assign wsh_cancel_p10 = vdt_commit_p11 ? d10_cancel_b : d10_cancel_a;
  assign order_dbe_p10  = decide_order & (vdt_commit_p11 ? d10_dbe_b : d10_dbe_a);

  wire [SIDE_SLOTS-1:0] own10 = decide_sell ? valid10[SLOTS-1:SIDE_SLOTS] : valid10[SIDE_SLOTS-1:0];
  wire [SIDE_SLOTS-1:0] opp_free10 = decide_sell ? (valid10[SIDE_SLOTS-1:0] & ~pending10[SIDE_SLOTS-1:0])
                                                   : (valid10[SLOTS-1:SIDE_SLOTS] & ~pending10[SLOTS-1:SIDE_SLOTS]);
  wire [SIDE_SLOTS-1:0] ins10 = lowest_clear16(own10);
  wire [SIDE_SLOTS-1:0] mark10 = d10_cross & opp_free10;
  wire create_sub10 = (ways_taken(decide_taken[TAGS-1:WAYS]) < ways_taken(decide_taken[WAYS-1:0]));
  wire [FOC_W-1:0] create_focus10 = {
    create_sub10,
    create_sub10 ? decide_set1 : decide_set0,
    lowest_free_way(create_sub10 ? decide_taken[TAGS-1:WAYS] : decide_taken[WAYS-1:0])
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w11_ins       <= {SLOTS{1'b0}};
      w11_mark      <= {SLOTS{1'b0}};
      w11_hold      <= {SLOTS{1'b0}};
      w11_create    <= 1'b0;
      w11_last      <= 1'b0;
      w11_close     <= 1'b0;
      w11_unmark    <= 1'b0;
      w11_clear     <= 1'b0;
      w11_clear_all <= 1'b0;
      w11_focus     <= {FOC_W{1'b0}};
    end else begin
      w11_ins <= {SLOTS{decide_order}} & (decide_sell ? {ins10, {SIDE_SLOTS{1'b0}}} : {{SIDE_SLOTS{1'b0}}, ins10});
      w11_mark <= {SLOTS{decide_order}} & (decide_sell ? {{SIDE_SLOTS{1'b0}}, mark10} : {mark10, {SIDE_SLOTS{1'b0}}});
      w11_hold <= {SLOTS{event10}} & hold10;
      w11_create <= decide_order & ~found10;
      w11_last <= last10;
      w11_close <= decide_event & wot_close_p10;
      w11_unmark <= decide_event & wot_unmark_p10;
      w11_clear <= decide_clear;
      w11_clear_all <= decide_clear & decide_clear_all;
      w11_focus <= (decide_order & ~found10) ? create_focus10 : focus10;
    end
  end

  // ---------------------------------------------------------------------
  // P11: commit
  // ---------------------------------------------------------------------

  wire [SUR_WS_W-1:0] new_slot11;

  assign new_slot11[SUR_WS_VALID]                  = 1'b1;
  assign new_slot11[SUR_WS_PENDING]                = 1'b0;
  assign new_slot11[SUR_WS_MARKET]                 = commit_market;
  assign new_slot11[SUR_WS_SESSION+:SUR_SESSION_W] = commit_session;
  assign new_slot11[SUR_WS_TOKEN+:SUR_TOKEN_W]     = wot_token_p11;
  assign new_slot11[SUR_WS_PRICE+:SUR_WS_PRICE_W]  = commit_price;
  assign new_slot11[SUR_WS_SHORT]                  = commit_short;

  // The bus is built twice, as it stands when the operation at P11 commits
  // (index 1) and when it does not (index 0), and vdt_commit_p11 only picks
  // between the two. It arrives late, and the payload table looks its write
  // address up in the write buffer within the same cycle.
  wire tag_we_commit = (commit_order & w11_create) | (w11_close & (|w11_hold) & w11_last) | clear11;
  wire pay_we_commit = commit_order | (w11_close & (|w11_hold)) | (w11_unmark & (|(w11_hold & pending11))) | clear11;
  wire pay_we_idle = (mark11 & (|w11_mark)) | clear11;

  integer slot_index;

  always @* begin
    word_commit = commit_word;
    word_idle   = commit_word;
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      if (commit_order && w11_ins[slot_index]) begin
        word_commit[slot_index*SUR_WS_W+:SUR_WS_W] = new_slot11;
      end else begin
        word_commit[slot_index*SUR_WS_W+SUR_WS_VALID] = commit_word[slot_index*SUR_WS_W+SUR_WS_VALID]
                                                      & ~(w11_close & w11_hold[slot_index]);
        word_commit[slot_index*SUR_WS_W+SUR_WS_PENDING] = (commit_word[slot_index*SUR_WS_W+SUR_WS_PENDING]
                                                         | (mark11 & w11_mark[slot_index]))
                                                        & ~(w11_unmark & w11_hold[slot_index]);
      end
      word_idle[slot_index*SUR_WS_W+SUR_WS_PENDING] = commit_word[slot_index*SUR_WS_W+SUR_WS_PENDING]
                                                    | (mark11 & w11_mark[slot_index]);
    end
    if (clear11) begin
      word_commit = {WORD_W{1'b0}};
      word_idle   = {WORD_W{1'b0}};
    end
  end

  assign bus_tag_we_by_commit = {tag_we_commit, clear11};
  assign bus_pay_we_by_commit = {pay_we_commit, pay_we_idle};
  assign bus_pay_word = vdt_commit_p11 ? word_commit : word_idle;
  assign bus_pay_we = vdt_commit_p11 ? pay_we_commit : pay_we_idle;
  assign bus_focus = w11_focus;
  assign bus_tag_we = vdt_commit_p11 ? tag_we_commit : clear11;
  assign bus_tag_ways = {WAYS{w11_clear_all}} | ({{(WAYS - 1) {1'b0}}, 1'b1} << w11_focus[FOC_WAY+:WAY_W]);
  assign bus_tag_word = {TAG_W{insert11}} & {commit_key, 1'b1};
  assign bus_loc_we = insert11 | commit_retire;
  assign bus_loc_handle = commit_retire ? commit_handle : wot_token_p11[SUR_HANDLE_W-1:0];
  assign bus_loc_word = {SUR_WASH_LOC_W{~commit_retire}}
                      & {w11_focus[FOC_SUB], {LOC_PAD_W{1'b0}}, w11_focus[FOC_SET+:SET_W], w11_focus[FOC_WAY+:WAY_W]};

  // gate cancels of the crossing slots on the opposite side
  generate
    for (g = 0; g < SIDE_SLOTS; g = g + 1) begin : gen_cancel
      localparam BUY_SLOT = g;
      localparam SELL_SLOT = SIDE_SLOTS + g;
      // a gate cancel carries only the session, token and short bit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUR_WS_W-1:0] slot = commit_sell ? commit_word[BUY_SLOT*SUR_WS_W+:SUR_WS_W] : commit_word[SELL_SLOT*SUR_WS_W+:SUR_WS_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign wsh_cancel_mask_p11[g] = commit_sell ? w11_mark[BUY_SLOT] : w11_mark[SELL_SLOT];
      assign wsh_cancel_slots_p11[g*SUR_GC_W+SUR_GC_TOKEN+:SUR_TOKEN_W] = slot[SUR_WS_TOKEN+:SUR_TOKEN_W];
      assign wsh_cancel_slots_p11[g*SUR_GC_W+SUR_GC_SESSION+:SUR_SESSION_W] = slot[SUR_WS_SESSION+:SUR_SESSION_W];
      assign wsh_cancel_slots_p11[g*SUR_GC_W+SUR_GC_SHORT] = slot[SUR_WS_SHORT];
    end
  endgenerate

endmodule
