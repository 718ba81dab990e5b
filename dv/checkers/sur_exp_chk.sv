// Assertions bound into sur_exp and its helpers

module sur_exp_chk (
  input              clk,
  input              rst_n,
  input              op_valid_p0,
  input [4:0]        op_kind_p0,
  input              vdt_commit_p11,
  input              exp_fail_p10,
  input [7:0]        exp_reason_p10,
  input              exp_dbe_p10,
  input              exp_init_done,
  input              exp_stall,
  input              exp_ctl_done,
  input [3:0]        exp_ctl_status,
  input              exp_ecc_valid,
  input              exp_ecc_double,
  input [3:0]        exp_ecc_table,
  input              order_p10,
  input              report_p10,
  input              ecc_lost
);

`include "sur_defs.vh"

  localparam CTL_DELAY = SUR_P_COMMIT;

  reg [CTL_DELAY:1] control_q;

  wire control_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_CTL_EXP_READ)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_READ)
                                 | (op_kind_p0 == SUR_OP_CTL_EXP_WRITE)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_WRITE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      control_q <= '0;
    else
      control_q <= {control_q[CTL_DELAY-1:1], control_p0};
  end

  // decision outputs
  a_fail_reason: assert property (@(posedge clk) disable iff (!rst_n)
    exp_fail_p10 == (exp_reason_p10 != SUR_RSN_NONE));

  a_fail_order: assert property (@(posedge clk) disable iff (!rst_n)
    exp_fail_p10 |-> order_p10);

  // an execution report fails nothing here and flags its errors on dbe alone
  a_dbe_reason: assert property (@(posedge clk) disable iff (!rst_n)
    (exp_dbe_p10 && order_p10) |-> exp_reason_p10 == SUR_RSN_ECC);

  a_dbe_kind: assert property (@(posedge clk) disable iff (!rst_n)
    exp_dbe_p10 |-> (order_p10 || report_p10));

  a_reason_dbe: assert property (@(posedge clk) disable iff (!rst_n)
    (order_p10 && exp_reason_p10 == SUR_RSN_ECC) |-> exp_dbe_p10);

  a_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({exp_fail_p10, exp_reason_p10, exp_dbe_p10, exp_stall, exp_init_done,
                 exp_ctl_done, exp_ecc_valid}));

  // launches only after the init sweep
  a_launch_init: assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_p0 |-> exp_init_done);

  // one result per table command, at P11
  a_ctl_done: assert property (@(posedge clk) disable iff (!rst_n)
    exp_ctl_done == control_q[CTL_DELAY]);

  a_ctl_status_known: assert property (@(posedge clk) disable iff (!rst_n)
    exp_ctl_done |-> !$isunknown(exp_ctl_status));

  a_ecc_table: assert property (@(posedge clk) disable iff (!rst_n)
    exp_ecc_valid |-> (exp_ecc_table == SUR_TID_EXPOSURE || exp_ecc_table == SUR_TID_POSITION));

  a_ecc_known: assert property (@(posedge clk) disable iff (!rst_n)
    exp_ecc_valid |-> !$isunknown({exp_ecc_double, exp_ecc_table}));

  // the report queue never drops a finding
  a_ecc_lost: assert property (@(posedge clk) disable iff (!rst_n)
    !ecc_lost);

endmodule

// Table reads return at P8 and writes go out only on commit
module sur_exp_table_chk #(
  parameter TABLES = 1
) (
  input              clk,
  input              rst_n,
  input              expected,
  input [TABLES-1:0] returned,
  input [TABLES-1:0] write,
  input              commit_p11
);

  a_read_latency: assert property (@(posedge clk) disable iff (!rst_n)
    returned == {TABLES{expected}});

  a_write_commit: assert property (@(posedge clk) disable iff (!rst_n)
    |write |-> commit_p11);

  a_one_write: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(write));

endmodule

bind sur_exp sur_exp_chk u_exp_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid_p0(op_valid_p0),
  .op_kind_p0(op_kind_p0),
  .vdt_commit_p11(vdt_commit_p11),
  .exp_fail_p10(exp_fail_p10),
  .exp_reason_p10(exp_reason_p10),
  .exp_dbe_p10(exp_dbe_p10),
  .exp_init_done(exp_init_done),
  .exp_stall(exp_stall),
  .exp_ctl_done(exp_ctl_done),
  .exp_ctl_status(exp_ctl_status),
  .exp_ecc_valid(exp_ecc_valid),
  .exp_ecc_double(exp_ecc_double),
  .exp_ecc_table(exp_ecc_table),
  .order_p10(flag_q[10][F_ORDER]),
  .report_p10(flag_q[10][F_REPORT]),
  .ecc_lost(ecc_lost)
);

bind sur_exp_acc sur_exp_table_chk #(
  .TABLES(1)
) u_acc_chk (
  .clk(clk),
  .rst_n(rst_n),
  .expected(rec8[R_VALID]),
  .returned(table_rd_valid),
  .write(table_wr_en),
  .commit_p11(commit_p11)
);

bind sur_exp_pos sur_exp_table_chk #(
  .TABLES(2)
) u_pos_chk (
  .clk(clk),
  .rst_n(rst_n),
  .expected(rec8[R_VALID]),
  .returned(table_rd_valid),
  .write(table_wr_en),
  .commit_p11(commit_p11)
);
