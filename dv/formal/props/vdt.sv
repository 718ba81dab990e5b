// Every packet that sur_vdt sees launched leaves as exactly one verdict beat,
// at P22 (c24), while both outputs are ready
module vdt_proof (
  input logic         clk,
  input logic         rst_n,
  input logic         offer,
  input logic         other_valid,
  input logic [4:0]   packet_kind,
  input logic [4:0]   other_kind,
  input logic [7:0]   op_reason_p0,
  input logic [3:0]   op_session_p0,
  input logic [319:0] op_desc_p0,
  input logic [31:0]  op_stamp_p0,
  input logic [5:0]   fail_p10,
  input logic [47:0]  reason_p10,
  input logic [31:0]  wot_detail_p10,
  input logic         wot_used_p10,
  input logic         exp_dbe_p10,
  input logic         wsh_dbe_p10,
  input logic         wsh_cancel_p10,
  input logic [31:0]  wot_token_p11,
  input logic [31:0]  wot_orig_token_p11,
  input logic [15:0]  wsh_cancel_mask_p11,
  input logic [575:0] wsh_cancel_slots_p11,
  input logic         csr_ntc_valid,
  input logic [127:0] csr_ntc_data
);

  localparam int LAUNCH = 2;
  localparam int VERDICT = 22;

  logic         vdt_commit_p11, vdt_mark_p11, vdt_credit_ok, vdt_count_valid, vdt_ntc_drop, vdt_alarm_valid;
  logic [7:0]   vdt_reason_p11, vdt_count_reason, vdt_alarm_code;
  logic         m_egr_tvalid, m_egr_tlast, m_rej_tvalid, m_rej_tlast;
  logic [255:0] m_egr_tdata;
  logic [3:0]   m_egr_tdest;
  logic [31:0]  m_egr_tuser;
  logic [127:0] m_rej_tdata;

  // Ingress
  // A packet is taken at c0 only with credit and launches at c2.
  logic [LAUNCH:1] packet_at;
  logic            taken;
  logic            packet;
  logic            op_valid_p0;
  logic [4:0]      op_kind_p0;

  assign taken  = offer && vdt_credit_ok;
  assign packet = packet_at[LAUNCH];

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) packet_at <= '0;
    else packet_at <= {packet_at[LAUNCH-1:1], taken};

  assign op_valid_p0 = packet || other_valid;
  assign op_kind_p0  = packet ? packet_kind : other_kind;

  always_comb begin
    assume (!packet || packet_kind inside {5'd1, 5'd2, 5'd3, 5'd4});
    assume (!packet || op_desc_p0[7:0] inside {8'd1, 8'd2, 8'd3});
    assume (packet || !other_valid || !(other_kind inside {5'd1, 5'd2, 5'd3, 5'd4}));
    assume (!csr_ntc_valid || csr_ntc_data[7:0] == 8'd3);
  end

  sur_vdt dut (
    .clk(clk), .rst_n(rst_n), .op_valid_p0(op_valid_p0), .op_kind_p0(op_kind_p0), .op_reason_p0(op_reason_p0),
    .op_session_p0(op_session_p0), .op_desc_p0(op_desc_p0), .op_stamp_p0(op_stamp_p0), .ing_valid_c2(packet),
    .ing_busy(|packet_at[LAUNCH-1:1] || taken),
    .map_fail_p10(fail_p10[0]), .map_reason_p10(reason_p10[7:0]),
    .ari_fail_p10(fail_p10[1]), .ari_reason_p10(reason_p10[15:8]),
    .wot_fail_p10(fail_p10[2]), .wot_reason_p10(reason_p10[23:16]), .wot_detail_p10(wot_detail_p10),
    .wot_used_p10(wot_used_p10),
    .exp_fail_p10(fail_p10[3]), .exp_reason_p10(reason_p10[31:24]), .exp_dbe_p10(exp_dbe_p10),
    .wsh_fail_p10(fail_p10[4]), .wsh_reason_p10(reason_p10[39:32]), .wsh_dbe_p10(wsh_dbe_p10),
    .wsh_cancel_p10(wsh_cancel_p10),
    .thr_fail_p10(fail_p10[5]), .thr_reason_p10(reason_p10[47:40]),
    .wot_token_p11(wot_token_p11), .wot_orig_token_p11(wot_orig_token_p11),
    .wsh_cancel_mask_p11(wsh_cancel_mask_p11), .wsh_cancel_slots_p11(wsh_cancel_slots_p11),
    .csr_ntc_valid(csr_ntc_valid), .csr_ntc_data(csr_ntc_data),
    .vdt_commit_p11(vdt_commit_p11), .vdt_mark_p11(vdt_mark_p11), .vdt_reason_p11(vdt_reason_p11),
    .vdt_credit_ok(vdt_credit_ok), .vdt_count_valid(vdt_count_valid), .vdt_count_reason(vdt_count_reason),
    .vdt_ntc_drop(vdt_ntc_drop), .vdt_alarm_valid(vdt_alarm_valid), .vdt_alarm_code(vdt_alarm_code),
    .m_egr_tvalid(m_egr_tvalid), .m_egr_tready(1'b1), .m_egr_tdata(m_egr_tdata), .m_egr_tlast(m_egr_tlast),
    .m_egr_tdest(m_egr_tdest), .m_egr_tuser(m_egr_tuser),
    .m_rej_tvalid(m_rej_tvalid), .m_rej_tready(1'b1), .m_rej_tdata(m_rej_tdata), .m_rej_tlast(m_rej_tlast)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // Verdict beats against the launches 22 cycles before
  logic [VERDICT:1] launched_at;
  logic             egress_verdict, reject_verdict;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) launched_at <= '0;
    else launched_at <= {launched_at[VERDICT-1:1], packet};

  assign egress_verdict = m_egr_tvalid && m_egr_tdata[7:0] != 8'd4;
  assign reject_verdict = m_rej_tvalid && m_rej_tdata[7:0] == 8'd1;

  always_comb
    if (started) begin
      assert (!(egress_verdict && reject_verdict));
      assert ((egress_verdict || reject_verdict) == launched_at[VERDICT]);
    end

endmodule
