// Assertions bound into sur_thr

module sur_thr_chk #(
  parameter PRINT_W = 175
) (
  input        clk,
  input        rst_n,
  input        op_valid_p0,
  input        order_p0,
  input [7:0]  side_p0,
  input        order_p1,
  input        order_p10,
  input        read_p8,
  input        table_rd_valid,
  input        table_wr_en,
  input        write_allowed_p11,
  input        print_take_p11,
  input [1:0]  print_side_p11,
  input        thr_fail_p10,
  input [7:0]  thr_reason_p10,
  input        thr_dbe_p10,
  input        thr_stall,
  input        thr_init_done,
  input        thr_ecc_valid,
  input        thr_ecc_double,
  input [3:0]  thr_ecc_table,
  input        init_rise,
  input [31:0] count_q,
  input [31:0] age_count_q,
  input        clear_p11,
  input        thr_ctl_done,
  input [3:0]  thr_ctl_status,
  input        ecc_lost,
  input [16*64-1:0] session_buckets,
  input [15:0] session_take,
  input        walk_rewrite,
  input [63:0] walk_bucket,
  input [63:0] rewrite_bucket,
  input [PRINT_W-1:0] walk_print,
  input [PRINT_W-1:0] rewrite_print
);

`include "sur_defs.vh"

  function automatic bit thr_reason(input [7:0] reason);
    return reason inside {SUR_RSN_ECC, SUR_RSN_KILL_GLOBAL, SUR_RSN_KILL_SESSION, SUR_RSN_KILL_ACCOUNT,
                          SUR_RSN_THROTTLE_SESS, SUR_RSN_THROTTLE_ACCT, SUR_RSN_REPEAT};
  endfunction

  // decision outputs
  a_fail_reason: assert property (@(posedge clk) disable iff (!rst_n)
    thr_fail_p10 == (thr_reason_p10 != SUR_RSN_NONE));

  a_fail_order: assert property (@(posedge clk) disable iff (!rst_n)
    thr_fail_p10 |-> order_p10);

  a_reason_code: assert property (@(posedge clk) disable iff (!rst_n)
    thr_fail_p10 |-> thr_reason(thr_reason_p10));

  a_dbe_reason: assert property (@(posedge clk) disable iff (!rst_n)
    thr_dbe_p10 |-> (order_p10 && thr_reason_p10 == SUR_RSN_ECC));

  a_reason_dbe: assert property (@(posedge clk) disable iff (!rst_n)
    (order_p10 && thr_reason_p10 == SUR_RSN_ECC) |-> thr_dbe_p10);

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({thr_fail_p10, thr_reason_p10, thr_dbe_p10, thr_stall, thr_init_done, thr_ecc_valid}));

  // The forwarding covers one order every other cycle and no more.
  a_order_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    !(order_p0 && order_p1));

  a_launch_init: assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_p0 |-> thr_init_done);

  // table reads return at P8, and only orders and BUCKET clears write
  a_read_latency: assert property (@(posedge clk) disable iff (!rst_n)
    table_rd_valid == read_p8);

  a_write_order: assert property (@(posedge clk) disable iff (!rst_n)
    table_wr_en |-> write_allowed_p11);

  // an accepted order leaves its own side code in the fingerprint
  a_print_side: assert property (@(posedge clk) disable iff (!rst_n)
    print_take_p11 |-> print_side_p11 == $past(side_p0[1:0], 11)
                       && $past(side_p0, 11) inside {SUR_SIDE_BUY, SUR_SIDE_SELL, SUR_SIDE_SHORT});

  a_ecc_table: assert property (@(posedge clk) disable iff (!rst_n)
    thr_ecc_valid |-> (thr_ecc_table == SUR_TID_BUCKET && !$isunknown(thr_ecc_double)));

  // at most one refill a cycle
  a_refill_step: assert property (@(posedge clk) disable iff (!rst_n)
    !init_rise |=> (count_q == $past(count_q) || count_q == $past(count_q) + 32'd1));

  a_refill_start: assert property (@(posedge clk) disable iff (!rst_n)
    init_rise |=> count_q == 32'd0);

  // one result per BUCKET clear, at P11
  a_ctl_done: assert property (@(posedge clk) disable iff (!rst_n)
    thr_ctl_done == clear_p11);

  a_ctl_status: assert property (@(posedge clk) disable iff (!rst_n)
    thr_ctl_done |-> (!$isunknown(thr_ctl_status) && thr_ctl_status[2:0] == 3'b000));

  // the report queue never drops a finding
  a_ecc_lost: assert property (@(posedge clk) disable iff (!rst_n)
    !ecc_lost);

  // Old buckets are rewritten full, with the mark at the R copy. A rewrite must
  // land only where every operation already sees a full bucket, which is from a
  // mark 2^31 refills old, with room for the refills of the operations in flight.
  localparam logic [31:0] REWRITE_AGE = 32'hC000_0000;
  localparam logic [31:0] FULL_AGE    = 32'h8000_0000 + 32'd64;

  function automatic bit old_bucket(input [63:0] bucket, input [31:0] count);
    return bucket[31:0] != 32'd0 && count - bucket[63:32] >= REWRITE_AGE;
  endfunction

  function automatic bit reads_full(input [63:0] bucket, input [31:0] count);
    return count - bucket[63:32] >= FULL_AGE;
  endfunction

  for (genvar s = 0; s < 16; s++) begin : gen_session
    a_session_rewrite: assert property (@(posedge clk) disable iff (!rst_n)
      old_bucket(session_buckets[s*64 +: 64], age_count_q) && !session_take[s]
      |=> session_buckets[s*64 +: 64] == {$past(age_count_q), 32'd0});

    a_session_kept: assert property (@(posedge clk) disable iff (!rst_n)
      !old_bucket(session_buckets[s*64 +: 64], age_count_q) && !session_take[s]
      |=> $stable(session_buckets[s*64 +: 64]));

    a_session_full: assert property (@(posedge clk) disable iff (!rst_n)
      old_bucket(session_buckets[s*64 +: 64], age_count_q) |-> reads_full(session_buckets[s*64 +: 64], count_q));
  end

  a_walk_rewrite: assert property (@(posedge clk) disable iff (!rst_n)
    walk_rewrite |-> walk_bucket[31:0] != 32'd0 && reads_full(walk_bucket, count_q));

  a_walk_word: assert property (@(posedge clk) disable iff (!rst_n)
    walk_rewrite |-> rewrite_bucket == {age_count_q, 32'd0} && rewrite_print == walk_print);

endmodule

bind sur_thr sur_thr_chk #(
  .PRINT_W(SUR_BK_W - 64)
) u_thr_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid_p0(op_valid_p0),
  .order_p0(order_p0),
  .side_p0(op_desc_p0[SUR_D_SIDE+:8]),
  .order_p1(rec_q[1][R_ORDER]),
  .order_p10(rec_q[10][R_ORDER]),
  .read_p8(rec_q[8][R_ORDER] & rec_q[8][R_ACCOUNT_OK]),
  .table_rd_valid(table_rd_valid),
  .table_wr_en(table_wr_en),
  .write_allowed_p11((rec_q[11][R_ORDER] | rec_q[11][R_CLEAR]) & rec_q[11][R_ACCOUNT_OK]),
  .print_take_p11(print_take11),
  .print_side_p11(table_wr_data[SUR_BK_SIDE+:SUR_BK_SIDE_W]),
  .thr_fail_p10(thr_fail_p10),
  .thr_reason_p10(thr_reason_p10),
  .thr_dbe_p10(thr_dbe_p10),
  .thr_stall(thr_stall),
  .thr_init_done(thr_init_done),
  .thr_ecc_valid(thr_ecc_valid),
  .thr_ecc_double(thr_ecc_double),
  .thr_ecc_table(thr_ecc_table),
  .init_rise(init_rise),
  .count_q(count_q),
  .age_count_q(age_count_q),
  .clear_p11(rec_q[11][R_CLEAR]),
  .thr_ctl_done(thr_ctl_done),
  .thr_ctl_status(thr_ctl_status),
  .ecc_lost(ecc_lost),
  .session_buckets({session_q[15], session_q[14], session_q[13], session_q[12], session_q[11], session_q[10],
                    session_q[9], session_q[8], session_q[7], session_q[6], session_q[5], session_q[4],
                    session_q[3], session_q[2], session_q[1], session_q[0]}),
  .session_take({16{session_take11}} & (16'd1 << session11)),
  .walk_rewrite(u_table.scrub.s2_rewrite),
  .walk_bucket(walk_data[63:0]),
  .rewrite_bucket(walk_rewrite_data[63:0]),
  .walk_print(walk_data[SUR_BK_W-1:64]),
  .rewrite_print(walk_rewrite_data[SUR_BK_W-1:64])
);
