// Assertions bound into sur_arith
module sur_arith_chk #(
  parameter int SYMBOLS = 16384,
  parameter int SOURCES = 1,
  parameter int SCRUBS = 1
) (
  input                clk,
  input                rst_n,
  input                op_valid_p0,
  input [4:0]          op_kind_p0,
  input [319:0]        op_desc_p0,
  input                ctl_valid_p0,
  input [3:0]          ctl_table_p0,
  input                ari_fail_p10,
  input [7:0]          ari_reason_p10,
  input                ari_dbe_p10,
  input                ari_init_done,
  input                ari_ctl_done,
  input [3:0]          ari_ctl_status,
  input                ari_ecc_valid,
  input                ari_ecc_double,
  input [3:0]          ari_ecc_table,
  input [63:0]         ari_price_p9,
  input                ari_stall,
  input                report_lost,
  input [SOURCES-1:0]  report_push,
  input [SCRUBS-1:0]   scrub_push,
  input                static_scrub_read,
  input                reference_scrub_read,
  input                static_scrub_decode,
  input                static_scrub_double,
  input                static_writeback,
  input                reference_scrub_decode,
  input                reference_scrub_double,
  input                reference_writeback
);

`include "sur_defs.vh"

  logic checked_p0;
  logic symbol_ctl_p0;
  logic reference_p0;

  assign checked_p0 = op_valid_p0 && (op_kind_p0 == SUR_OP_NEW || op_kind_p0 == SUR_OP_REPLACE);
  assign symbol_ctl_p0 = ctl_valid_p0 && ctl_table_p0 == SUR_TID_SYMBOL;
  assign reference_p0 = op_valid_p0 && op_kind_p0 == SUR_OP_EV_REF_PRICE;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // the symbol table has one port, taken at P0 by orders and control operations alike
  a_one_symbol_access: assert property (!(checked_p0 && symbol_ctl_p0));
  a_init_first:        assert property ((checked_p0 || symbol_ctl_p0 || reference_p0) |-> ari_init_done);

  // a reference price writes its word without reading it, never beside a symbol command
  a_reference_apart:   assert property (!(reference_p0 && symbol_ctl_p0));
  a_reference_symbol:  assert property (reference_p0 |-> op_desc_p0[SUR_E_SYMBOL +: 16] < SYMBOLS);
  a_reference_price:   assert property (reference_p0 |-> $signed(op_desc_p0[SUR_E_PRICE +: 64]) > 0);

  // results at P10
  a_fail_rule:         assert property (ari_fail_p10 == (ari_reason_p10 != SUR_RSN_NONE));
  a_reason_set:        assert property (ari_reason_p10 inside {SUR_RSN_NONE, SUR_RSN_ECC,
                                          SUR_RSN_SYMBOL_UNKNOWN, SUR_RSN_SYMBOL_RULE,
                                          SUR_RSN_REF_MISSING, SUR_RSN_REF_STALE, SUR_RSN_COLLAR,
                                          SUR_RSN_QTY_LIMIT, SUR_RSN_NOTIONAL_RANGE,
                                          SUR_RSN_NOTIONAL_LIMIT});
  a_reason_cause:      assert property (ari_fail_p10 |-> $past(checked_p0, 10));
  a_dbe_is_ecc:        assert property (ari_dbe_p10 |-> ari_reason_p10 == SUR_RSN_ECC);

  // a limit order's notional uses its own price
  a_limit_price:       assert property (checked_p0 && op_desc_p0[SUR_D_ORD_TYPE +: 8] != SUR_ORD_MARKET
                                        |-> ##9 ari_price_p9 == $past(op_desc_p0[SUR_D_PRICE +: 64], 9));

  // one control result per symbol operation, three cycles after launch
  a_ctl_answered:      assert property (symbol_ctl_p0 |-> ##3 ari_ctl_done);
  a_ctl_cause:         assert property (ari_ctl_done |-> $past(symbol_ctl_p0, 3));
  a_ctl_status:        assert property (ari_ctl_done |-> !ari_ctl_status[2]
                                                         && !(ari_ctl_status[0] && ari_ctl_status[1]));

  // one finding per SYMBOL read, whichever of its parts failed, two cycles after the read
  a_read_one_report:   assert property ($countones(report_push) <= 1);
  a_read_report_cause: assert property (|report_push |-> $past(checked_p0 || symbol_ctl_p0, 2));

  // the parts of a word are scrubbed in one read and give one finding
  a_scrub_together:    assert property (static_scrub_read == reference_scrub_read);
  a_scrub_one_report:  assert property ($countones(scrub_push) <= 1);

  // Each table holds one scrub read until its write-back is done or dropped,
  // so the other part's flag of the latest decode belongs to that write-back.
  logic static_other_double;
  logic reference_other_double;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_other_double    <= 1'b0;
      reference_other_double <= 1'b0;
    end else begin
      if (static_scrub_decode) static_other_double <= reference_scrub_decode && reference_scrub_double;
      if (reference_scrub_decode) reference_other_double <= static_scrub_decode && static_scrub_double;
    end
  end

  // no part of a double word is written back
  a_static_kept:       assert property (static_writeback |-> !static_other_double);
  a_reference_kept:    assert property (reference_writeback |-> !reference_other_double);

  a_ecc_table:         assert property (ari_ecc_valid |-> ari_ecc_table == SUR_TID_SYMBOL);
  a_report_room:       assert property (!report_lost);
  a_outputs_known:     assert property (!$isunknown({ari_fail_p10, ari_reason_p10, ari_dbe_p10,
                                                     ari_ctl_done, ari_ecc_valid, ari_ecc_double,
                                                     ari_init_done, ari_stall}));

endmodule

bind sur_arith sur_arith_chk #(
  .SYMBOLS(SYMBOLS),
  .SOURCES(REPORT_SOURCES),
  .SCRUBS (REPORT_SCRUBS)
) u_chk (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .op_valid_p0            (op_valid_p0),
  .op_kind_p0             (op_kind_p0),
  .op_desc_p0             (op_desc_p0),
  .ctl_valid_p0           (ctl_valid_p0),
  .ctl_table_p0           (ctl_table_p0),
  .ari_fail_p10           (ari_fail_p10),
  .ari_reason_p10         (ari_reason_p10),
  .ari_dbe_p10            (ari_dbe_p10),
  .ari_init_done          (ari_init_done),
  .ari_ctl_done           (ari_ctl_done),
  .ari_ctl_status         (ari_ctl_status),
  .ari_ecc_valid          (ari_ecc_valid),
  .ari_ecc_double         (ari_ecc_double),
  .ari_ecc_table          (ari_ecc_table),
  .ari_price_p9           (ari_price_p9),
  .ari_stall              (ari_stall),
  .report_lost            (u_reports.lost),
  .report_push            (report_push),
  .scrub_push             (scrub_push),
  .static_scrub_read      (u_symbol.scrub_read),
  .reference_scrub_read   (u_reference.scrub_read),
  .static_scrub_decode    (u_symbol.scrub_decode_valid),
  .static_scrub_double    (u_symbol.scrub_double),
  .static_writeback       (u_symbol.writeback),
  .reference_scrub_decode (u_reference.scrub_decode_valid),
  .reference_scrub_double (u_reference.scrub_double),
  .reference_writeback    (u_reference.writeback)
);
