// Assertions bound into sur_map
module sur_map_chk (
  input        clk,
  input        rst_n,
  input        op_valid_p0,
  input [4:0]  op_kind_p0,
  input        ctl_valid_p0,
  input [3:0]  ctl_table_p0,
  input        vdt_commit_p11,
  input        map_fail_p10,
  input [7:0]  map_reason_p10,
  input        map_dbe_p10,
  input        map_group_known_p2,
  input        map_account_kill_p3,
  input        map_long_sale_p5,
  input        map_init_done,
  input        map_ctl_done,
  input [3:0]  map_ctl_status,
  input        map_ecc_valid,

  // internal state of the unit
  input        order_p2,
  input        account_long_sale_p2,
  input        account_result,
  input        record_result,
  input        lock_result,
  input        lock_write_commit,
  input        lock_data_use,
  input        lock_data_valid,
  input        lock_use_p10,
  input        event_p10,
  input        event_lock_p10,
  input        lock_write_always,
  input        lock_view_have_p10,
  input        report_lost,
  input        scrub_hold,
  input        lock_err_valid,
  input        lock_err_scrub
);

`include "sur_defs.vh"

  logic order_p0;
  logic side_p0;
  logic lock_op_p0;

  assign order_p0 = op_valid_p0 && (op_kind_p0 inside {SUR_OP_NEW, SUR_OP_CANCEL, SUR_OP_REPLACE});
  assign side_p0 = ctl_valid_p0 && (ctl_table_p0 inside {SUR_TID_ACCOUNT, SUR_TID_LIMIT, SUR_TID_GROUP});
  assign lock_op_p0 = op_valid_p0 && (op_kind_p0 inside {SUR_OP_CTL_LOCK_CLEAR, SUR_OP_CTL_LOCK_READ});

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // Control operations on the account, limit and group tables use the port
  // of an order's read stage, so they never share a launch with an order.
  a_no_shared_order:   assert property (!(order_p0 && side_p0));
  a_init_first:        assert property ((order_p0 || side_p0 || lock_op_p0) |-> map_init_done);

  // results at P10
  a_fail_rule:         assert property (map_fail_p10 == (map_reason_p10 != SUR_RSN_NONE));
  a_reason_set:        assert property (map_reason_p10 inside {SUR_RSN_NONE, SUR_RSN_ECC,
                                          SUR_RSN_ACCOUNT_UNKNOWN, SUR_RSN_ACCOUNT_LOCKED});
  a_reason_cause:      assert property (map_fail_p10 |-> $past(order_p0, 10));
  a_dbe_is_ecc:        assert property (map_dbe_p10 |-> map_reason_p10 == SUR_RSN_ECC);

  // events never fail here, and one that locks writes its word whatever the verdict unit decides
  // the long-sale flag of the account record an order read, three cycles later
  a_long_sale:         assert property (order_p2 |-> ##3 map_long_sale_p5 == $past(account_long_sale_p2, 3));

  a_event_passes:      assert property (event_p10 |-> !map_fail_p10 && !map_dbe_p10);
  a_event_locks:       assert property (event_lock_p10 && lock_use_p10 |=> lock_write_always);

  // The reason of the operation behind a lock clear is registered before the
  // clear reaches P11, on the promise that control slot operations commit.
  a_clear_commits:     assert property (lock_write_commit |-> vdt_commit_p11);

  // lock words arrive exactly at the stage where they are merged, and every
  // user of the lock bits has its word by P10
  a_lock_latency:      assert property (lock_data_use |-> lock_data_valid);
  a_lock_view:         assert property (lock_use_p10 |-> lock_view_have_p10);

  // one control operation in flight at a time
  a_one_result:        assert property ($onehot0({account_result, record_result, lock_result}));
  a_ctl_status:        assert property (map_ctl_done |-> !map_ctl_status[2]
                                                        && !(map_ctl_status[0] && map_ctl_status[1]));

  a_report_room:       assert property (!report_lost);
  // the lock table keeps its scrub findings back while the queue holds the walk
  a_scrub_held:        assert property ($past(scrub_hold) |-> !(lock_err_valid && lock_err_scrub));
  a_outputs_known:     assert property (!$isunknown({map_fail_p10, map_reason_p10, map_dbe_p10,
                                                     map_ctl_done, map_ecc_valid, map_init_done,
                                                     map_group_known_p2, map_account_kill_p3}));
  a_long_sale_known:   assert property (order_p2 |-> ##3 !$isunknown(map_long_sale_p5));

endmodule

bind sur_map sur_map_chk u_chk (
  .clk                (clk),
  .rst_n              (rst_n),
  .op_valid_p0        (op_valid_p0),
  .op_kind_p0         (op_kind_p0),
  .ctl_valid_p0       (ctl_valid_p0),
  .ctl_table_p0       (ctl_table_p0),
  .vdt_commit_p11     (vdt_commit_p11),
  .map_fail_p10       (map_fail_p10),
  .map_reason_p10     (map_reason_p10),
  .map_dbe_p10        (map_dbe_p10),
  .map_group_known_p2 (map_group_known_p2),
  .map_account_kill_p3(map_account_kill_p3),
  .map_long_sale_p5   (map_long_sale_p5),
  .order_p2           (order_at[2]),
  .account_long_sale_p2(account_record_p2[SUR_ACC_LONG_SALE]),
  .map_init_done      (map_init_done),
  .map_ctl_done       (map_ctl_done),
  .map_ctl_status     (map_ctl_status),
  .map_ecc_valid      (map_ecc_valid),
  .account_result     (ctl_account_at[2]),
  .record_result      (ctl_limit_at[4] | ctl_group_at[4]),
  .lock_result        (lock_clear_at[10] | lock_read_at[10]),
  .lock_write_commit  (lock_write_commit_q),
  .lock_data_use      (lock_use_at[LOCK_DATA_STAGE]),
  .lock_data_valid    (unused_lock_rd_valid),
  .lock_use_p10       (lock_use_at[10]),
  .event_p10          (event_at[10]),
  .event_lock_p10     (event_lock_p10),
  .lock_write_always  (lock_write_always_q),
  .lock_view_have_p10 (view_p10[VIEW_HAVE]),
  .report_lost        (u_reports.lost),
  .scrub_hold         (scrub_hold),
  .lock_err_valid     (lock_err_valid),
  .lock_err_scrub     (lock_err_scrub)
);
