// Reject data of sur_vdt as the stream sink sees it, while its valid is high only
module vdt_reject_view (
  clk,
  rst_n,
  op_valid_p0,
  op_kind_p0,
  op_reason_p0,
  op_session_p0,
  op_desc_p0,
  op_stamp_p0,
  ing_valid_c2,
  ing_busy,
  map_fail_p10,
  map_reason_p10,
  ari_fail_p10,
  ari_reason_p10,
  wot_fail_p10,
  wot_reason_p10,
  wot_detail_p10,
  wot_used_p10,
  exp_fail_p10,
  exp_reason_p10,
  exp_dbe_p10,
  wsh_fail_p10,
  wsh_reason_p10,
  wsh_dbe_p10,
  wsh_cancel_p10,
  thr_fail_p10,
  thr_reason_p10,
  wot_token_p11,
  wot_orig_token_p11,
  wsh_cancel_mask_p11,
  wsh_cancel_slots_p11,
  csr_ntc_valid,
  csr_ntc_data,
  vdt_commit_p11,
  vdt_mark_p11,
  vdt_reason_p11,
  vdt_credit_ok,
  vdt_count_valid,
  vdt_count_reason,
  vdt_ntc_drop,
  vdt_alarm_valid,
  vdt_alarm_code,
  m_egr_tvalid,
  m_egr_tready,
  m_egr_tdata,
  m_egr_tlast,
  m_egr_tdest,
  m_egr_tuser,
  m_rej_tvalid,
  m_rej_tready,
  m_rej_tdata_seen,
  m_rej_tlast
);

  `include "sur_defs.vh"

  input clk;
  input rst_n;
  input op_valid_p0;
  input [SUR_OP_W-1:0] op_kind_p0;
  input [SUR_REASON_W-1:0] op_reason_p0;
  input [SUR_SESSION_W-1:0] op_session_p0;
  input [SUR_DESC_KEEP_W-1:0] op_desc_p0;
  input [SUR_STAMP_W-1:0] op_stamp_p0;
  input ing_valid_c2;
  input ing_busy;
  input map_fail_p10;
  input [SUR_REASON_W-1:0] map_reason_p10;
  input ari_fail_p10;
  input [SUR_REASON_W-1:0] ari_reason_p10;
  input wot_fail_p10;
  input [SUR_REASON_W-1:0] wot_reason_p10;
  input [31:0] wot_detail_p10;
  input wot_used_p10;
  input exp_fail_p10;
  input [SUR_REASON_W-1:0] exp_reason_p10;
  input exp_dbe_p10;
  input wsh_fail_p10;
  input [SUR_REASON_W-1:0] wsh_reason_p10;
  input wsh_dbe_p10;
  input wsh_cancel_p10;
  input thr_fail_p10;
  input [SUR_REASON_W-1:0] thr_reason_p10;
  input [SUR_TOKEN_W-1:0] wot_token_p11;
  input [SUR_TOKEN_W-1:0] wot_orig_token_p11;
  input [SUR_WASH_SLOTS-1:0] wsh_cancel_mask_p11;
  input [SUR_WASH_SLOTS*SUR_GC_W-1:0] wsh_cancel_slots_p11;
  input csr_ntc_valid;
  input [127:0] csr_ntc_data;
  output vdt_commit_p11;
  output vdt_mark_p11;
  output [SUR_REASON_W-1:0] vdt_reason_p11;
  output vdt_credit_ok;
  output vdt_count_valid;
  output [SUR_REASON_W-1:0] vdt_count_reason;
  output vdt_ntc_drop;
  output vdt_alarm_valid;
  output [SUR_REASON_W-1:0] vdt_alarm_code;
  output m_egr_tvalid;
  input m_egr_tready;
  output [255:0] m_egr_tdata;
  output m_egr_tlast;
  output [3:0] m_egr_tdest;
  output [31:0] m_egr_tuser;
  output m_rej_tvalid;
  input m_rej_tready;
  output [127:0] m_rej_tdata_seen;
  output m_rej_tlast;

  wire [127:0] m_rej_tdata;

  sur_vdt u_vdt (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid_p0(op_valid_p0),
      .op_kind_p0(op_kind_p0),
      .op_reason_p0(op_reason_p0),
      .op_session_p0(op_session_p0),
      .op_desc_p0(op_desc_p0),
      .op_stamp_p0(op_stamp_p0),
      .ing_valid_c2(ing_valid_c2),
      .ing_busy(ing_busy),
      .map_fail_p10(map_fail_p10),
      .map_reason_p10(map_reason_p10),
      .ari_fail_p10(ari_fail_p10),
      .ari_reason_p10(ari_reason_p10),
      .wot_fail_p10(wot_fail_p10),
      .wot_reason_p10(wot_reason_p10),
      .wot_detail_p10(wot_detail_p10),
      .wot_used_p10(wot_used_p10),
      .exp_fail_p10(exp_fail_p10),
      .exp_reason_p10(exp_reason_p10),
      .exp_dbe_p10(exp_dbe_p10),
      .wsh_fail_p10(wsh_fail_p10),
      .wsh_reason_p10(wsh_reason_p10),
      .wsh_dbe_p10(wsh_dbe_p10),
      .wsh_cancel_p10(wsh_cancel_p10),
      .thr_fail_p10(thr_fail_p10),
      .thr_reason_p10(thr_reason_p10),
      .wot_token_p11(wot_token_p11),
      .wot_orig_token_p11(wot_orig_token_p11),
      .wsh_cancel_mask_p11(wsh_cancel_mask_p11),
      .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
      .csr_ntc_valid(csr_ntc_valid),
      .csr_ntc_data(csr_ntc_data),
      .vdt_commit_p11(vdt_commit_p11),
      .vdt_mark_p11(vdt_mark_p11),
      .vdt_reason_p11(vdt_reason_p11),
      .vdt_credit_ok(vdt_credit_ok),
      .vdt_count_valid(vdt_count_valid),
      .vdt_count_reason(vdt_count_reason),
      .vdt_ntc_drop(vdt_ntc_drop),
      .vdt_alarm_valid(vdt_alarm_valid),
      .vdt_alarm_code(vdt_alarm_code),
      .m_egr_tvalid(m_egr_tvalid),
      .m_egr_tready(m_egr_tready),
      .m_egr_tdata(m_egr_tdata),
      .m_egr_tlast(m_egr_tlast),
      .m_egr_tdest(m_egr_tdest),
      .m_egr_tuser(m_egr_tuser),
      .m_rej_tvalid(m_rej_tvalid),
      .m_rej_tready(m_rej_tready),
      .m_rej_tdata(m_rej_tdata),
      .m_rej_tlast(m_rej_tlast)
  );

  assign m_rej_tdata_seen = m_rej_tvalid ? m_rej_tdata : 128'd0;

endmodule
