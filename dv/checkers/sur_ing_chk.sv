// Assertions bound into sur_ing
module sur_ing_chk (
  input                              clk,
  input                              rst_n,
  input                              s_ord_tvalid,
  input                              s_ord_tready,
  input [255:0]                      s_ord_tdata,
  input                              s_ord_tlast,
  input [4:0]                        s_ord_tuser,
  input                              evt_order_hold,
  input                              vdt_credit_ok,
  input                              ing_valid_c2,
  input [4:0]                        ing_kind_c2,
  input [7:0]                        ing_reason_c2,
  input [3:0]                        ing_session_c2,
  input [319:0]                      ing_desc_c2,
  input [51:0]                       ing_sets_c2,
  input                              ing_busy
);

`include "sur_defs.vh"

  logic packet_end;
  logic in_packet;
  logic [7:0] first_side;
  logic [7:0] side_c1;
  logic [7:0] side_c2;

  assign packet_end = s_ord_tvalid && s_ord_tready && s_ord_tlast;

  `include "sur_hash_ref.svh"

  logic [SUR_SETS_W-1:0] sets_c2;

  assign sets_c2 = order_sets_ref(ing_session_c2, ing_desc_c2[SUR_D_CLORDID +: SUR_CLORDID_W],
                                  ing_desc_c2[SUR_D_ORIG_ID +: SUR_CLORDID_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      in_packet <= 1'b0;
    else if (s_ord_tvalid && s_ord_tready)
      in_packet <= !s_ord_tlast;
  end

  // side byte of each packet, from its first beat, lined up with its launch
  always_ff @(posedge clk) begin
    if (s_ord_tvalid && s_ord_tready && !in_packet)
      first_side <= s_ord_tdata[SUR_D_SIDE +: 8];
    side_c1 <= in_packet ? first_side : s_ord_tdata[SUR_D_SIDE +: 8];
    side_c2 <= side_c1;
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // ingress handshake
  a_ready_rule:     assert property (s_ord_tready == (!evt_order_hold && vdt_credit_ok));
  a_source_holds:   assert property (s_ord_tvalid && !s_ord_tready |=>
                                     s_ord_tvalid && $stable(s_ord_tdata) && $stable(s_ord_tlast) &&
                                     $stable(s_ord_tuser));

  // one launch per packet, exactly in c2
  a_launch_at_c2:   assert property (packet_end |-> ##2 ing_valid_c2);
  a_launch_cause:   assert property (ing_valid_c2 |-> $past(packet_end, 2));

  // kind and reason agree
  a_kind_known:     assert property (ing_valid_c2 |-> ing_kind_c2 inside {SUR_OP_NEW, SUR_OP_CANCEL,
                                                                         SUR_OP_REPLACE, SUR_OP_BAD});
  a_bad_has_reason: assert property (ing_valid_c2 |-> (ing_kind_c2 == SUR_OP_BAD) ==
                                                      (ing_reason_c2 != SUR_RSN_NONE));
  a_reason_range:   assert property (ing_valid_c2 |-> ing_reason_c2 <= SUR_RSN_PRICE);

  // side codes 1 to 3 pass, any other fails SIDE or an earlier check
  a_side_passed:    assert property (ing_valid_c2 && ing_kind_c2 != SUR_OP_BAD |->
                                     side_c2 inside {SUR_SIDE_BUY, SUR_SIDE_SELL, SUR_SIDE_SHORT});
  a_side_checked:   assert property (ing_valid_c2 && ing_reason_c2 > SUR_RSN_SIDE |->
                                     side_c2 inside {SUR_SIDE_BUY, SUR_SIDE_SELL, SUR_SIDE_SHORT});

  // index sets of the order on the c2 flops, whatever its kind
  a_sets_c2:        assert property (ing_valid_c2 |-> ing_sets_c2 == sets_c2);

  // busy covers a partial packet, c0 and c1
  a_busy_rule:      assert property (ing_busy == (in_packet || packet_end || $past(packet_end)));

endmodule

bind sur_ing sur_ing_chk u_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .s_ord_tvalid   (s_ord_tvalid),
  .s_ord_tready   (s_ord_tready),
  .s_ord_tdata    (s_ord_tdata),
  .s_ord_tlast    (s_ord_tlast),
  .s_ord_tuser    (s_ord_tuser),
  .evt_order_hold (evt_order_hold),
  .vdt_credit_ok  (vdt_credit_ok),
  .ing_valid_c2   (ing_valid_c2),
  .ing_kind_c2    (ing_kind_c2),
  .ing_reason_c2  (ing_reason_c2),
  .ing_session_c2 (ing_session_c2),
  .ing_desc_c2    (ing_desc_c2),
  .ing_sets_c2    (ing_sets_c2),
  .ing_busy       (ing_busy)
);
