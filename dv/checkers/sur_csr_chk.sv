// Assertions bound into sur_csr and its ECC block
module sur_csr_chk (
  input         clk,
  input         rst_n,
  input         s_axil_awvalid,
  input         s_axil_awready,
  input  [15:0] s_axil_awaddr,
  input         s_axil_wvalid,
  input         s_axil_wready,
  input  [31:0] s_axil_wdata,
  input  [3:0]  s_axil_wstrb,
  input         s_axil_bvalid,
  input         s_axil_bready,
  input  [1:0]  s_axil_bresp,
  input         s_axil_arvalid,
  input         s_axil_arready,
  input  [15:0] s_axil_araddr,
  input         s_axil_rvalid,
  input         s_axil_rready,
  input  [31:0] s_axil_rdata,
  input  [1:0]  s_axil_rresp,
  input         irq,
  input         evt_ctl_ack,
  input         csr_ctl_req,
  input  [4:0]  csr_ctl_kind,
  input  [3:0]  csr_ctl_table,
  input         csr_ctl_write,
  input  [15:0] csr_ctl_addr,
  input  [511:0] csr_ctl_data,
  input         csr_ntc_valid,
  input  [127:0] csr_ntc_data,
  input         csr_seq_we,
  input         vdt_alarm_valid,
  input  [7:0]  vdt_alarm_code,

  // internal state of the unit
  input         tbl_busy,
  input  [3:0]  irq_status,
  input  [3:0]  irq_enable
);

`include "sur_defs.vh"
`include "sur_regs.vh"

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reset

  // Sampled at the falling edge. A reset that is low from time zero gives the
  // simulator no negedge, so the registers hold their start values until the
  // first rising edge runs the reset branch, where silicon clears them at once.
  a_quiet_in_reset: assert property (@(negedge clk) disable iff (1'b0) !rst_n |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid
    && !irq && !csr_ctl_req && !csr_ntc_valid && !csr_seq_we)
    else $error("%m: an output is active in reset");

  a_known: assert property (!$isunknown({s_axil_awready, s_axil_wready, s_axil_arready,
                                         s_axil_bvalid, s_axil_rvalid, irq, csr_ctl_req,
                                         csr_ntc_valid, csr_seq_we}))
    else $error("%m: a handshake or strobe output is unknown");

  // ---------------------------------------------------------------------------
  // AXI4-Lite, master side

  m_aw_stable: assert property (s_axil_awvalid && !s_axil_awready |=>
                                s_axil_awvalid && $stable(s_axil_awaddr))
    else $error("%m: master dropped or changed a write address before awready");
  m_w_stable: assert property (s_axil_wvalid && !s_axil_wready |=>
                               s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}))
    else $error("%m: master dropped or changed write data before wready");
  m_ar_stable: assert property (s_axil_arvalid && !s_axil_arready |=>
                                s_axil_arvalid && $stable(s_axil_araddr))
    else $error("%m: master dropped or changed a read address before arready");

  // ---------------------------------------------------------------------------
  // AXI4-Lite, slave side

  a_b_stable: assert property (s_axil_bvalid && !s_axil_bready |=>
                               s_axil_bvalid && $stable(s_axil_bresp))
    else $error("%m: write response dropped or changed before bready");
  a_r_stable: assert property (s_axil_rvalid && !s_axil_rready |=>
                               s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
    else $error("%m: read response dropped or changed before rready");
  a_b_resp_code: assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10})
    else $error("%m: bresp %b is neither OKAY nor SLVERR", s_axil_bresp);
  a_r_resp_code: assert property (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10})
    else $error("%m: rresp %b is neither OKAY nor SLVERR", s_axil_rresp);

  // Handshake counts: one response per request, and one response at a time.
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  a_b_has_request: assert property (s_axil_bvalid |-> aw_count > b_count && w_count > b_count)
    else $error("%m: write response without a write address and data");
  a_r_has_request: assert property (s_axil_rvalid |-> ar_count > r_count)
    else $error("%m: read response without a read address");
  a_write_open: assert property (aw_count - b_count <= 2 && w_count - b_count <= 2)
    else $error("%m: more than one write waits beside the open response");
  a_read_open: assert property (ar_count - r_count <= 1)
    else $error("%m: more than one read open");

  // Response bound. A write is owed its response from the cycle after its
  // later handshake until bvalid, and a read from the cycle after its address
  // until rvalid, so SUR_AXIL_WAIT owed cycles in a row with the master ready
  // mean a late response.
  logic b_owed;
  logic r_owed;

  assign b_owed = aw_count > b_count + s_axil_bvalid && w_count > b_count + s_axil_bvalid;
  assign r_owed = ar_count > r_count + s_axil_rvalid;

  a_b_wait: assert property (b_owed && s_axil_bready |-> ##[0:SUR_AXIL_WAIT-1] !(b_owed && s_axil_bready))
    else $error("%m: no write response %0d cycles after the write, with bready high", SUR_AXIL_WAIT);
  a_r_wait: assert property (r_owed && s_axil_rready |-> ##[0:SUR_AXIL_WAIT-1] !(r_owed && s_axil_rready))
    else $error("%m: no read response %0d cycles after the read address, with rready high", SUR_AXIL_WAIT);

  // nor is an address or data beat held back while no transfer of its kind is open
  a_aw_taken: assert property (s_axil_awvalid && aw_count == b_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_awready)
    else $error("%m: write address held back %0d cycles with no write open", SUR_AXIL_WAIT);
  a_w_taken: assert property (s_axil_wvalid && w_count == b_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_wready)
    else $error("%m: write data held back %0d cycles with no write open", SUR_AXIL_WAIT);
  a_ar_taken: assert property (s_axil_arvalid && ar_count == r_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_arready)
    else $error("%m: read address held back %0d cycles with no read open", SUR_AXIL_WAIT);

  // ---------------------------------------------------------------------------
  // Table commands

  a_req_held: assert property (csr_ctl_req && !evt_ctl_ack |=> csr_ctl_req
                               && $stable({csr_ctl_kind, csr_ctl_table, csr_ctl_write,
                                           csr_ctl_addr, csr_ctl_data}))
    else $error("%m: table command changed or withdrawn before its ack");
  a_ack_ends_req: assert property (evt_ctl_ack |-> csr_ctl_req ##1 !csr_ctl_req)
    else $error("%m: ack without a request, or request held after its ack");
  a_req_busy: assert property (csr_ctl_req |-> tbl_busy)
    else $error("%m: table command raised while not busy");

  // The units take the command's fields at any stage up to its done, so they
  // hold still for as long as the command is busy.
  a_busy_held: assert property (tbl_busy && $past(tbl_busy) |->
                                $stable({csr_ctl_kind, csr_ctl_table, csr_ctl_write, csr_ctl_addr,
                                         csr_ctl_data}))
    else $error("%m: table command fields changed while the command was busy");

  a_req_kind: assert property (csr_ctl_req |->
    (csr_ctl_table inside {SUR_TID_ACCOUNT, SUR_TID_LIMIT, SUR_TID_GROUP, SUR_TID_SYMBOL}
       && csr_ctl_kind == SUR_OP_NONE)
    || (csr_ctl_table == SUR_TID_LOCK && csr_ctl_write && csr_ctl_kind == SUR_OP_CTL_LOCK_CLEAR)
    || (csr_ctl_table == SUR_TID_LOCK && !csr_ctl_write && csr_ctl_kind == SUR_OP_CTL_LOCK_READ)
    || (csr_ctl_table == SUR_TID_EXPOSURE && csr_ctl_addr < SUR_ACCOUNTS
        && csr_ctl_kind == (csr_ctl_write ? SUR_OP_CTL_EXP_WRITE : SUR_OP_CTL_EXP_READ))
    || (csr_ctl_table == SUR_TID_POSITION && csr_ctl_addr < SUR_ACCOUNTS
        && csr_ctl_kind == (csr_ctl_write ? SUR_OP_CTL_POS_WRITE : SUR_OP_CTL_POS_READ))
    || (csr_ctl_table == SUR_TID_ORDER && csr_ctl_addr < SUR_ORDERS
        && csr_ctl_kind == (csr_ctl_write ? SUR_OP_CTL_ORDER_RETIRE : SUR_OP_CTL_ORDER_READ))
    || (csr_ctl_table == SUR_TID_WASH && csr_ctl_addr[14:12] == 3'd0
        && csr_ctl_kind == (csr_ctl_write ? SUR_OP_CTL_CLEAR : SUR_OP_CTL_WASH_READ))
    || (csr_ctl_table == SUR_TID_INDEX && csr_ctl_write && csr_ctl_addr[14:13] == 2'd0
        && csr_ctl_kind == SUR_OP_CTL_CLEAR)
    || (csr_ctl_table == SUR_TID_BUCKET && csr_ctl_write && csr_ctl_addr < SUR_ACCOUNTS
        && csr_ctl_kind == SUR_OP_CTL_CLEAR)
    || (csr_ctl_table == SUR_TID_EXECID && csr_ctl_write && csr_ctl_addr < SUR_EXECID_SETS
        && csr_ctl_kind == SUR_OP_CTL_CLEAR)
    || (csr_ctl_table == SUR_TID_LOCATE && csr_ctl_write && csr_ctl_addr < SUR_ACCOUNTS
        && csr_ctl_kind == SUR_OP_CTL_LOCATE))
    else $error("%m: table %0d write %0d launched with kind %0d", csr_ctl_table, csr_ctl_write,
                csr_ctl_kind);

  // ---------------------------------------------------------------------------
  // Notices and interrupt

  a_notice_code: assert property (csr_ntc_valid |->
    (csr_ntc_data[SUR_R_KIND +: 8] == SUR_RJ_ALARM && csr_ntc_data[SUR_R_REASON +: 8] == SUR_RSN_ECC_DOUBLE)
    || (csr_ntc_data[SUR_R_KIND +: 8] == SUR_RJ_NOTICE && csr_ntc_data[SUR_R_REASON +: 8] == SUR_RSN_ECC_SINGLE))
    else $error("%m: notice beat with kind %0d reason %h", csr_ntc_data[SUR_R_KIND +: 8],
                csr_ntc_data[SUR_R_REASON +: 8]);
  a_notice_detail: assert property (csr_ntc_valid |-> csr_ntc_data[127:116] == 12'd0)
    else $error("%m: notice detail word has bits above the table id");

  a_irq: assert property (1'b1 |=> irq == $past(|(irq_status & irq_enable)))
    else $error("%m: irq does not follow IRQ_STATUS and IRQ_ENABLE");

  // ALARM follows the event alarms 0x40 to 0x47 and nothing else
  a_alarm_set: assert property (vdt_alarm_valid && vdt_alarm_code inside {[8'h40:8'h47]} |=>
                                irq_status[SUR_IRQ_ALARM])
    else $error("%m: an event alarm did not set IRQ_STATUS.ALARM");
  a_alarm_cause: assert property ($rose(irq_status[SUR_IRQ_ALARM]) |->
                                  $past(vdt_alarm_valid && vdt_alarm_code inside {[8'h40:8'h47]}))
    else $error("%m: IRQ_STATUS.ALARM set without an event alarm");

endmodule

// Doubles are never dropped in the notice queue of the ECC block
module sur_csr_ecc_chk (
  input       clk,
  input       rst_n,
  input [5:0] report_valid,
  input [5:0] report_double,
  input [5:0] admit
);

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  a_double_kept: assert property ((report_valid & report_double & ~admit) == 6'd0)
    else $error("%m: a double-bit error alarm was dropped");

endmodule

bind sur_csr sur_csr_chk u_sur_csr_chk (
  .clk(clk),
  .rst_n(rst_n),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_awaddr(s_axil_awaddr),
  .s_axil_wvalid(s_axil_wvalid),
  .s_axil_wready(s_axil_wready),
  .s_axil_wdata(s_axil_wdata),
  .s_axil_wstrb(s_axil_wstrb),
  .s_axil_bvalid(s_axil_bvalid),
  .s_axil_bready(s_axil_bready),
  .s_axil_bresp(s_axil_bresp),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_araddr(s_axil_araddr),
  .s_axil_rvalid(s_axil_rvalid),
  .s_axil_rready(s_axil_rready),
  .s_axil_rdata(s_axil_rdata),
  .s_axil_rresp(s_axil_rresp),
  .irq(irq),
  .evt_ctl_ack(evt_ctl_ack),
  .csr_ctl_req(csr_ctl_req),
  .csr_ctl_kind(csr_ctl_kind),
  .csr_ctl_table(csr_ctl_table),
  .csr_ctl_write(csr_ctl_write),
  .csr_ctl_addr(csr_ctl_addr),
  .csr_ctl_data(csr_ctl_data),
  .csr_ntc_valid(csr_ntc_valid),
  .csr_ntc_data(csr_ntc_data),
  .csr_seq_we(csr_seq_we),
  .vdt_alarm_valid(vdt_alarm_valid),
  .vdt_alarm_code(vdt_alarm_code),
  .tbl_busy(tbl_busy),
  .irq_status(irq_status),
  .irq_enable(irq_enable)
);

bind sur_csr_ecc sur_csr_ecc_chk u_sur_csr_ecc_chk (
  .clk(clk),
  .rst_n(rst_n),
  .report_valid(report_valid),
  .report_double(report_double),
  .admit(admit)
);
