// Assertions of the working-order table

module sur_wot_chk #(
  parameter ORDERS     = 32768,
  parameter INDEX_SETS = 8192
) (
  input        clk,
  input        rst_n,
  input        op_valid_p0,
  input  [4:0] op_kind_p0,
  input  [7:0] op_side_p0,
  input  [3:0] op_session_p0,
  input [63:0] op_client_id_p0,
  input [63:0] op_orig_id_p0,
  input [51:0] op_sets_p0,
  input        wot_init_done,
  input        wot_fail_p10,
  input  [7:0] wot_reason_p10,
  input        wot_ctl_done,
  input [511:0] wot_ctl_rdata,
  input        order_read_p11,
  input  [2:0] order_read_state,
  input        idx_rd_en,
  input        rec_rd_en,
  input        bus_idx_we,
  input        bus_rec_we,
  input        bus_pend_we,
  input        bus_take,
  input        bus_give,
  input        spare_valid,
  input [31:0] spare_token,
  input [$clog2(ORDERS+1)-1:0] free_count,
  input [63:0] ari_notional_p9,
  input [63:0] ari_price_p9,
  input [383:0] bus_rec_data,
  input        target_p11,
  input        target_sell,
  input        target_short,
  input        check_target,
  input        check_replacement,
  input        rd_order,
  input        rd_event,
  input        d_event,
  input        wot_used_p10,
  input        wot_close_p10,
  input        wot_unmark_p10,
  input        c_report,
  input  [1:0] wot_ev_close_p9,
  input  [1:0] check_close,
  input        index_read_b,
  input        index_read_command,
  input        ecc_lost
);

  localparam [4:0] OP_NEW     = 5'd1;
  localparam [4:0] OP_CANCEL  = 5'd2;
  localparam [4:0] OP_REPLACE = 5'd3;

  wire order_p0 = op_valid_p0 && (op_kind_p0 == OP_NEW || op_kind_p0 == OP_CANCEL
                                  || op_kind_p0 == OP_REPLACE);

  // launch rules the unit relies on
  a_order_spacing: assume property (@(posedge clk) disable iff (!rst_n)
    order_p0 |=> !order_p0);

  a_launch_after_init: assume property (@(posedge clk) disable iff (!rst_n)
    op_valid_p0 |-> wot_init_done);

  // tables are touched only after their sweep
  p_reads_after_init: assert property (@(posedge clk) disable iff (!rst_n)
    (idx_rd_en || rec_rd_en) |-> wot_init_done);

  p_writes_after_init: assert property (@(posedge clk) disable iff (!rst_n)
    (bus_idx_we || bus_rec_we || bus_pend_we) |-> wot_init_done);

  // an allocation always finds its handle waiting
  p_take_has_spare: assert property (@(posedge clk) disable iff (!rst_n)
    bus_take |-> spare_valid && free_count != 0);

  p_spare_in_range: assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> spare_token[14:0] < ORDERS);

  p_take_or_give: assert property (@(posedge clk) disable iff (!rst_n)
    !(bus_take && bus_give));

  p_free_bounded: assert property (@(posedge clk) disable iff (!rst_n)
    free_count <= ORDERS);

  p_free_no_overflow: assert property (@(posedge clk) disable iff (!rst_n)
    bus_give |-> free_count < ORDERS);

  // a new record takes the price and notional its order had at P9
  p_record_price: assert property (@(posedge clk) disable iff (!rst_n)
    bus_take |-> bus_rec_data[255:192] == $past(ari_price_p9, 2));

  p_record_reservation: assert property (@(posedge clk) disable iff (!rst_n)
    bus_take |-> bus_rec_data[319:256] == $past(ari_notional_p9, 2));

  // A new record is a sell for side codes 2 and 3 and a short sale for 3, and
  // a cancel or replace passes only with its target's side code.
  function automatic [7:0] side_code(input sell, input short);
    side_code = short ? 8'd3 : sell ? 8'd2 : 8'd1;
  endfunction

  p_record_sell: assert property (@(posedge clk) disable iff (!rst_n)
    bus_take |-> bus_rec_data[24] == $past(op_side_p0 == 8'd2 || op_side_p0 == 8'd3, 11));

  p_record_short: assert property (@(posedge clk) disable iff (!rst_n)
    bus_take |-> bus_rec_data[27] == $past(op_side_p0 == 8'd3, 11));

  p_target_side: assert property (@(posedge clk) disable iff (!rst_n)
    target_p11 && !$past(wot_fail_p10) |-> side_code(target_sell, target_short) == $past(op_side_p0, 11));

  // a cancel or replace never passes when its target is an unconfirmed replacement
  p_replacement_closing: assert property (@(posedge clk) disable iff (!rst_n)
    check_target && check_replacement |=> wot_fail_p10);

  // reason and fail flag agree, an overfill is applied with its alarm
  p_fail_flag: assert property (@(posedge clk) disable iff (!rst_n)
    wot_fail_p10 == (wot_reason_p10 != 8'd0 && wot_reason_p10 != 8'h47));

  // the launch rule keeps the record port to one read a cycle
  p_one_record_read: assert property (@(posedge clk) disable iff (!rst_n)
    !(rd_order && rd_event));

  // event flags belong to a report that passed
  p_event_flags: assert property (@(posedge clk) disable iff (!rst_n)
    (wot_used_p10 || wot_close_p10 || wot_unmark_p10) |-> d_event);

  // the early close flags agree with the full checks of both versions
  p_close_early: assert property (@(posedge clk) disable iff (!rst_n)
    c_report |-> wot_ev_close_p9 == check_close);

  p_close_passed: assert property (@(posedge clk) disable iff (!rst_n)
    (wot_close_p10 || wot_unmark_p10) |-> !wot_fail_p10);

  // A retire or INDEX clear reads the index at P0, which the key B read of a
  // replace launched one cycle earlier holds; the launch rule keeps them apart.
  a_index_port: assume property (@(posedge clk) disable iff (!rst_n)
    !(index_read_b && index_read_command));

  // every ECC finding reaches the report queue
  p_ecc_none_lost: assert property (@(posedge clk) disable iff (!rst_n)
    !ecc_lost);

  p_reason_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({wot_fail_p10, wot_reason_p10, wot_ctl_done}));

  // an ORDER read of a FREE record gives its state and generation alone
  p_free_read: assert property (@(posedge clk) disable iff (!rst_n)
    order_read_p11 && order_read_state == 3'd0 |-> wot_ctl_rdata[2:0] == 3'd0 && wot_ctl_rdata[511:20] == '0);

  // Index sets of an order's keys. Set bit j is the parity of the key AND
  // T[j+67:j], and the index takes the low SET_W bits of the 13-bit sets.
  localparam SET_W = $clog2(INDEX_SETS);
  `include "sur_defs.vh"
  `include "sur_hash_ref.svh"

  wire [51:0] order_sets = order_sets_ref(op_session_p0, op_client_id_p0, op_orig_id_p0);
  wire [12:0] client_set0 = order_sets[0+:13];
  wire [12:0] client_set1 = order_sets[13+:13];
  wire [12:0] orig_set0   = order_sets[26+:13];
  wire [12:0] orig_set1   = order_sets[39+:13];

  p_client_sets: assert property (@(posedge clk) disable iff (!rst_n)
    order_p0 |-> op_sets_p0[0+:SET_W] == client_set0[SET_W-1:0] && op_sets_p0[13+:SET_W] == client_set1[SET_W-1:0]);

  p_orig_sets: assert property (@(posedge clk) disable iff (!rst_n)
    order_p0 |-> op_sets_p0[26+:SET_W] == orig_set0[SET_W-1:0] && op_sets_p0[39+:SET_W] == orig_set1[SET_W-1:0]);

  // The launch picks the index read set by bits 4, 1 and 0 of the kinds that
  // read the index, so those bits must keep parting the five codes.
  initial begin
    if (SUR_OP_NEW[4] || SUR_OP_NEW[1] || SUR_OP_CANCEL[4] || !SUR_OP_CANCEL[1] || SUR_OP_REPLACE[4]
        || !SUR_OP_REPLACE[1] || !SUR_OP_CTL_ORDER_RETIRE[4] || SUR_OP_CTL_ORDER_RETIRE[0]
        || !SUR_OP_CTL_CLEAR[4] || !SUR_OP_CTL_CLEAR[0])
      $error("sur_wot_chk: the kind codes no longer part by bits 4, 1 and 0, which the index read set of the launch relies on");
  end

endmodule

bind sur_wot sur_wot_chk #(
  .ORDERS(ORDERS),
  .INDEX_SETS(INDEX_SETS)
) u_wot_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid_p0(op_valid_p0),
  .op_kind_p0(op_kind_p0),
  .op_side_p0(op_desc_p0[SUR_D_SIDE+:8]),
  .op_session_p0(op_session_p0),
  .op_client_id_p0(op_desc_p0[SUR_D_CLORDID+:SUR_CLORDID_W]),
  .op_orig_id_p0(op_desc_p0[SUR_D_ORIG_ID+:SUR_CLORDID_W]),
  .op_sets_p0(op_sets_p0),
  .wot_init_done(wot_init_done),
  .wot_fail_p10(wot_fail_p10),
  .wot_reason_p10(wot_reason_p10),
  .wot_ctl_done(wot_ctl_done),
  .wot_ctl_rdata(wot_ctl_rdata),
  .order_read_p11(cur_valid[ST_LAST] && cur_kind[ST_LAST*SUR_OP_W+:SUR_OP_W] == SUR_OP_CTL_ORDER_READ),
  .order_read_state(cur_rec[ST_LAST*SUR_ORD_W+SUR_ORD_STATE+:SUR_STATE_W]),
  .idx_rd_en(idx_rd_en),
  .rec_rd_en(rec_rd_en),
  .bus_idx_we(bus_idx_we),
  .bus_rec_we(bus_rec_we),
  .bus_pend_we(bus_pend_we),
  .bus_take(bus_take),
  .bus_give(bus_give),
  .spare_valid(spare_valid),
  .spare_token(spare_token),
  .free_count(free_count),
  .ari_notional_p9(ari_notional_p9),
  .ari_price_p9(ari_price_p9),
  .bus_rec_data(bus_rec_data),
  .target_p11(cur_valid[ST_LAST] && (cur_kind[ST_LAST*SUR_OP_W+:SUR_OP_W] == SUR_OP_CANCEL
                                     || cur_kind[ST_LAST*SUR_OP_W+:SUR_OP_W] == SUR_OP_REPLACE)),
  .target_sell(cur_rec[ST_LAST*SUR_ORD_W+SUR_ORD_SIDE]),
  .target_short(cur_rec[ST_LAST*SUR_ORD_W+SUR_ORD_SHORT]),
  .check_target(cur_valid[ST_CHECK] && (u_decide.c_kind == SUR_OP_CANCEL || u_decide.c_kind == SUR_OP_REPLACE)),
  .check_replacement(u_decide.c_found_a && u_decide.c_live && u_decide.c_rec[SUR_ORD_REPLACEMENT]
                     && u_decide.a_rec[SUR_ORD_REPLACEMENT] && u_decide.a_rec[SUR_ORD_W + SUR_ORD_REPLACEMENT]),
  .rd_order(u_pipe.rd_order),
  .rd_event(u_pipe.rd_event),
  .d_event(u_decide.d_event),
  .wot_used_p10(wot_used_p10),
  .wot_close_p10(wot_close_p10),
  .wot_unmark_p10(wot_unmark_p10),
  .c_report(u_decide.c_report),
  .wot_ev_close_p9(wot_ev_close_p9),
  .check_close(u_decide.u_event.v_close),
  .index_read_b(u_launch.idx_rd_b),
  .index_read_command(op_valid_p0 && (u_launch.p0_retire || u_launch.p0_clear)),
  .ecc_lost(ecc_lost)
);
