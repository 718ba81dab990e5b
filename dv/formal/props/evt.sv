// The event queue of sur_evt drains while its watermark holds order ingress:
// once the hold has stood for DRAIN_LEAD cycles, with no table stall and no
// table command waiting, an event launches in every cycle while two wait
module evt_proof (
  input logic         clk,
  input logic         rst_n,
  input logic         s_evt_tvalid,
  input logic [255:0] s_evt_tdata,
  input logic         s_evt_tlast,
  input logic [0:0]   s_evt_tuser,
  input logic         offer,
  input logic [4:0]   ing_kind_c2,
  input logic [7:0]   ing_reason_c2,
  input logic [3:0]   ing_session_c2,
  input logic [319:0] ing_desc_c2,
  input logic         tbl_stall,
  input logic         tbl_init_done
);

  localparam int LAUNCH = 2;
  localparam int DRAIN_LEAD = 7;

  logic         s_evt_tready, op_valid_p0, ctl_valid_p0, ctl_write_p0, evt_ctl_ack, evt_order_hold, evt_init_done;
  logic [4:0]   op_kind_p0;
  logic [7:0]   op_reason_p0;
  logic [3:0]   op_session_p0, ctl_table_p0;
  logic [319:0] op_desc_p0;
  logic [63:0]  op_time_p0;
  logic [31:0]  op_stamp_p0, evt_stamp;
  logic [15:0]  ctl_addr_p0;
  logic [63:0]  ctl_data_p0;

  // Order ingress
  // A packet is taken at c0 only while the hold is low and launches at c2.
  logic [LAUNCH:1] packet_at;
  logic            taken;

  assign taken = offer && !evt_order_hold;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) packet_at <= '0;
    else packet_at <= {packet_at[LAUNCH-1:1], taken};

  sur_evt #(.SYMBOLS(64)) dut (
    .clk(clk), .rst_n(rst_n), .time_ns(64'd0), .s_evt_tvalid(s_evt_tvalid), .s_evt_tready(s_evt_tready),
    .s_evt_tdata(s_evt_tdata), .s_evt_tlast(s_evt_tlast), .s_evt_tuser(s_evt_tuser),
    .ing_valid_c2(packet_at[LAUNCH]), .ing_kind_c2(ing_kind_c2), .ing_reason_c2(ing_reason_c2),
    .ing_session_c2(ing_session_c2), .ing_desc_c2(ing_desc_c2), .ing_busy(|packet_at || taken),
    .csr_ctl_req(1'b0), .csr_ctl_kind(5'd0), .csr_ctl_table(4'd0), .csr_ctl_write(1'b0), .csr_ctl_addr(16'd0),
    .csr_ctl_data(64'd0), .tbl_stall(tbl_stall), .tbl_init_done(tbl_init_done),
    .op_valid_p0(op_valid_p0), .op_kind_p0(op_kind_p0), .op_reason_p0(op_reason_p0),
    .op_session_p0(op_session_p0), .op_desc_p0(op_desc_p0), .op_time_p0(op_time_p0), .op_stamp_p0(op_stamp_p0),
    .ctl_valid_p0(ctl_valid_p0), .ctl_table_p0(ctl_table_p0), .ctl_write_p0(ctl_write_p0),
    .ctl_addr_p0(ctl_addr_p0), .ctl_data_p0(ctl_data_p0), .evt_ctl_ack(evt_ctl_ack),
    .evt_order_hold(evt_order_hold), .evt_init_done(evt_init_done), .evt_stamp(evt_stamp)
  );

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // the init sweep ends once
  logic init_seen;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) init_seen <= 1'b0;
    else if (tbl_init_done) init_seen <= 1'b1;
  always_comb assume (!init_seen || tbl_init_done);

  // Cycles that the hold has stood with the tables free
  logic [3:0] held;
  logic       event_launch;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) held <= '0;
    else if (!evt_order_hold || tbl_stall) held <= '0;
    else if (held != 4'hf) held <= held + 1'b1;

  assign event_launch = op_valid_p0 && op_kind_p0 >= 5'd8 && op_kind_p0 <= 5'd19;

  // An event that arrives in an empty queue is staged first, so we ask for a
  // launch only where two operations were waiting in the cycle before.
  logic [7:0] backlog_before;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) backlog_before <= '0;
    else backlog_before <= dut.backlog;

  always_comb
    if (started && held >= DRAIN_LEAD && !tbl_stall && backlog_before >= 2) assert (event_launch);

endmodule
