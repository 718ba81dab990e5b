// Assertions bound into sur_exp and its helpers

module sur_exp_chk #(
  parameter KEY_W = 28,
  parameter SET_W = 14
) (
  input              clk,
  input              rst_n,
  input              op_valid_p0,
  input [4:0]        op_kind_p0,
  input [KEY_W-1:0]  key_p0,
  input [SET_W-1:0]  set0_p0,
  input [SET_W-1:0]  set1_p0,
  input              report_p4,
  input [KEY_W-1:0]  event_key_p4,
  input [SET_W-1:0]  event_set0_p4,
  input [SET_W-1:0]  event_set1_p4,
  input              pos_read_valid,
  input [KEY_W-1:0]  pos_read_key,
  input [SET_W-1:0]  pos_read_set0,
  input [SET_W-1:0]  pos_read_set1,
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

  `include "sur_hash_ref.svh"

  function automatic [SET_W-1:0] toeplitz(input [KEY_W-1:0] key, input int sub);
    return SET_W'(hash_ref(key, KEY_W, SET_W, sub));
  endfunction

  wire pos_key_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_NEW)
                                 | (op_kind_p0 == SUR_OP_REPLACE)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_READ)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_WRITE)
                                 | (op_kind_p0 == SUR_OP_CTL_LOCATE));

  reg [CTL_DELAY:1] control_q;

  wire control_p0 = op_valid_p0 & ((op_kind_p0 == SUR_OP_CTL_EXP_READ)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_READ)
                                 | (op_kind_p0 == SUR_OP_CTL_EXP_WRITE)
                                 | (op_kind_p0 == SUR_OP_CTL_POS_WRITE)
                                 | (op_kind_p0 == SUR_OP_CTL_LOCATE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      control_q <= '0;
    else
      control_q <= {control_q[CTL_DELAY-1:1], control_p0};
  end

  // position sets: an order or table command at P0, an event's key at P4,
  // and the pair handed to the position table at its read
  a_sets_p0: assert property (@(posedge clk) disable iff (!rst_n)
    pos_key_p0 |-> (set0_p0 == toeplitz(key_p0, 0) && set1_p0 == toeplitz(key_p0, 1)));

  a_sets_event_p4: assert property (@(posedge clk) disable iff (!rst_n)
    report_p4 |-> (event_set0_p4 == toeplitz(event_key_p4, 0)
                   && event_set1_p4 == toeplitz(event_key_p4, 1)));

  a_sets_read: assert property (@(posedge clk) disable iff (!rst_n)
    pos_read_valid |-> (pos_read_set0 == toeplitz(pos_read_key, 0)
                        && pos_read_set1 == toeplitz(pos_read_key, 1)));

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

bind sur_exp sur_exp_chk #(
  .KEY_W(KEY_W),
  .SET_W(SET_W)
) u_exp_chk (
  .clk(clk),
  .rst_n(rst_n),
  .op_valid_p0(op_valid_p0),
  .op_kind_p0(op_kind_p0),
  .key_p0(key_p0),
  .set0_p0(set0_p0),
  .set1_p0(set1_p0),
  .report_p4(report_p4),
  .event_key_p4(event_key_p4),
  .event_set0_p4(event_set0_p4),
  .event_set1_p4(event_set1_p4),
  .pos_read_valid(u_pos.read_valid),
  .pos_read_key(u_pos.read_key),
  .pos_read_set0(u_pos.read_set0),
  .pos_read_set1(u_pos.read_set1),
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

// LOCATE outcomes and the open short of short sales
module sur_exp_pos_chk #(
  parameter POS_W = 288,
  parameter REC_W = 64,
  parameter R_VALID = 0,
  parameter R_RESERVE = 1,
  parameter R_EVENT = 2,
  parameter R_SHORT = 8,
  parameter R_LOCATE = 9
) (
  input             clk,
  input             rst_n,
  input [REC_W-1:0] rec9,
  input [REC_W-1:0] rec10,
  input [REC_W-1:0] rec11,
  input [POS_W-1:0] own_start9,
  input [POS_W-1:0] chain_start9,
  input [POS_W-1:0] own_record9,
  input [POS_W-1:0] chain_record9,
  input             commit_p11,
  input [1:0]       write,
  input             found_p11,
  input             missing_p11,
  input             double_p11
);

`include "sur_defs.vh"

  reg own_kept10_q;
  reg chain_kept10_q;

  wire locate11 = rec11[R_VALID] & rec11[R_LOCATE];

  // The open short stays within the open sell quantity, unless it was above
  // it before or a field wrapped because software wrote figures that the
  // live orders do not add up to.
  function automatic bit short_kept(input [POS_W-1:0] start, input [POS_W-1:0] result, input bit event_op);
    logic [63:0] start_sell;
    logic [63:0] result_sell;
    logic [63:0] start_short;
    logic [63:0] result_short;
    bit wrapped;
    start_sell   = start[SUR_POS_OPEN_SELL +: 64];
    result_sell  = result[SUR_POS_OPEN_SELL +: 64];
    start_short  = 64'(start[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W]);
    result_short = 64'(result[SUR_POS_OPEN_SHORT +: SUR_OPEN_SHORT_W]);
    wrapped = event_op ? (result_sell > start_sell || result_short > start_short)
                       : (result_sell < start_sell || result_short < start_short);
    return start_short > start_sell || wrapped || result_short <= result_sell;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_kept10_q   <= 1'b1;
      chain_kept10_q <= 1'b1;
    end else begin
      own_kept10_q   <= short_kept(own_start9, own_record9, rec9[R_EVENT]);
      chain_kept10_q <= short_kept(chain_start9, chain_record9, rec9[R_EVENT]);
    end
  end

  // orders and events of short sales, in the version the commit picks
  a_short_within_sell: assert property (@(posedge clk) disable iff (!rst_n)
    (rec10[R_VALID] && (rec10[R_RESERVE] || (rec10[R_EVENT] && rec10[R_SHORT])))
      |-> (commit_p11 ? chain_kept10_q : own_kept10_q));

  // a LOCATE that ends NOT_FOUND, or stops at a double-bit error, writes nothing
  a_locate_not_found: assert property (@(posedge clk) disable iff (!rst_n)
    (locate11 && !found_p11) |-> write == 2'b00);

  a_locate_double: assert property (@(posedge clk) disable iff (!rst_n)
    (locate11 && !found_p11) |-> (missing_p11 != double_p11));

  // with no double-bit error and room, a LOCATE always writes
  a_locate_writes: assert property (@(posedge clk) disable iff (!rst_n)
    (locate11 && commit_p11 && !double_p11 && !missing_p11) |-> write != 2'b00);

endmodule

bind sur_exp_pos sur_exp_pos_chk #(
  .POS_W(SUR_POS_W),
  .REC_W(REC_W),
  .R_VALID(R_VALID),
  .R_RESERVE(R_RESERVE),
  .R_EVENT(R_EVENT),
  .R_SHORT(R_SHORT),
  .R_LOCATE(R_LOCATE)
) u_pos_short_chk (
  .clk(clk),
  .rst_n(rst_n),
  .rec9(rec9),
  .rec10(rec10),
  .rec11(rec_q[SUR_P_COMMIT]),
  .own_start9(base_record9),
  .chain_start9(chain_start9),
  .own_record9(own_record9),
  .chain_record9(chain_record9),
  .commit_p11(commit_p11),
  .write(table_wr_en),
  .found_p11(found11_q),
  .missing_p11(missing11_q),
  .double_p11(double11_q)
);
