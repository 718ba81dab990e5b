// Assertions bound onto the ports of sur_top
module sur_top_chk #(
  parameter ORDERS = 32768
) (
  input         clk,
  input         rst_n,
  input         s_ord_tvalid,
  input         s_ord_tready,
  input [255:0] s_ord_tdata,
  input         s_ord_tlast,
  input [4:0]   s_ord_tuser,
  input         s_evt_tvalid,
  input         s_evt_tready,
  input [255:0] s_evt_tdata,
  input         s_evt_tlast,
  input [0:0]   s_evt_tuser,
  input         m_egr_tvalid,
  input         m_egr_tready,
  input [255:0] m_egr_tdata,
  input         m_egr_tlast,
  input [3:0]   m_egr_tdest,
  input [31:0]  m_egr_tuser,
  input         m_rej_tvalid,
  input         m_rej_tready,
  input [127:0] m_rej_tdata,
  input         m_rej_tlast,
  input         s_axil_awvalid,
  input         s_axil_awready,
  input [15:0]  s_axil_awaddr,
  input         s_axil_wvalid,
  input         s_axil_wready,
  input [31:0]  s_axil_wdata,
  input [3:0]   s_axil_wstrb,
  input         s_axil_bvalid,
  input         s_axil_bready,
  input [1:0]   s_axil_bresp,
  input         s_axil_arvalid,
  input         s_axil_arready,
  input [15:0]  s_axil_araddr,
  input         s_axil_rvalid,
  input         s_axil_rready,
  input [31:0]  s_axil_rdata,
  input [1:0]   s_axil_rresp,
  input         irq
);

`include "sur_defs.vh"
`include "sur_regs.vh"

  // The init sweep writes four words of the order records a cycle, so no stream port may be ready
  // before this many cycles after the internal reset ends.
  localparam int MIN_SWEEP = ORDERS / 4;

  logic [15:0] since_reset;
  logic        stream_taken;
  logic        taken_at_read;
  logic        read_is_status;
  logic        write_addr_pending;
  logic        write_data_pending;
  logic        read_pending;

  // edges with rst_n high since it last fell, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      since_reset <= '0;
    else if (since_reset != 16'hFFFF)
      since_reset <= since_reset + 16'd1;
  end

  // A stream transfer since reset, noted when a read address is taken. The register is sampled
  // at or after that cycle, so a transfer before it means INIT_DONE must read 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_taken   <= 1'b0;
      taken_at_read  <= 1'b0;
      read_is_status <= 1'b0;
    end else begin
      if ((s_ord_tvalid && s_ord_tready) || (s_evt_tvalid && s_evt_tready))
        stream_taken <= 1'b1;
      if (s_axil_arvalid && s_axil_arready) begin
        read_is_status <= {s_axil_araddr[15:2], 2'b00} == SUR_REG_STATUS;
        taken_at_read  <= stream_taken;
      end
    end
  end

  // outstanding AXI4-Lite transfers, one of each kind at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_pending <= 1'b0;
      write_data_pending <= 1'b0;
      read_pending       <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        write_addr_pending <= 1'b0;
        write_data_pending <= 1'b0;
      end else begin
        if (s_axil_awvalid && s_axil_awready)
          write_addr_pending <= 1'b1;
        if (s_axil_wvalid && s_axil_wready)
          write_data_pending <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready)
        read_pending <= 1'b0;
      else if (s_axil_arvalid && s_axil_arready)
        read_pending <= 1'b1;
    end
  end

  // AXI4-Lite transfers so far, for the response bound
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;
  logic        b_owed;
  logic        r_owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + (s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + (s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + (s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + (s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + (s_axil_rvalid && s_axil_rready);
    end
  end

  // owed from the cycle after the later handshake until the response is valid
  assign b_owed = aw_count > b_count + s_axil_bvalid && w_count > b_count + s_axil_bvalid;
  assign r_owed = ar_count > r_count + s_axil_rvalid;

  // Edges seen while rst_n is low. The units' flops take the synchronized reset
  // on its falling edge. From a random start state that output can already be low,
  // so the simulator applies the reset only at the first clock edge, where a real
  // flop is cleared at once. The first edge of a reset is therefore not checked.
  logic [1:0] edges_in_reset = 2'd0;

  always_ff @(posedge clk) begin
    if (rst_n)
      edges_in_reset <= 2'd0;
    else if (edges_in_reset != 2'd3)
      edges_in_reset <= edges_in_reset + 2'd1;
  end

  // reset
  always @(posedge clk) begin
    if ((!rst_n && edges_in_reset >= 2'd1) || (rst_n && since_reset < 16'd2)) begin
      a_quiet_in_reset: assert (!s_ord_tready && !s_evt_tready && !m_egr_tvalid && !m_rej_tvalid &&
                                !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready &&
                                !s_axil_rvalid && !irq)
        else $error("sur_top: an output is active in reset or in the two cycles after it (ready %b%b%b%b%b, valid %b%b%b%b, irq %b)",
                    s_ord_tready, s_evt_tready, s_axil_awready, s_axil_wready, s_axil_arready, m_egr_tvalid,
                    m_rej_tvalid, s_axil_bvalid, s_axil_rvalid, irq);
    end
    if (rst_n && since_reset < 16'(MIN_SWEEP + 2)) begin
      a_no_stream_in_sweep: assert (!s_ord_tready && !s_evt_tready)
        else $error("sur_top: a stream input is ready %0d cycles after reset, before the init sweep can end",
                    since_reset);
    end
    if (rst_n && s_axil_rvalid && s_axil_rready && read_is_status && !s_axil_rdata[SUR_STATUS_INIT_DONE]) begin
      a_no_stream_before_init: assert (!taken_at_read)
        else $error("sur_top: a stream transfer was taken before STATUS.INIT_DONE read 1");
    end
  end

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n);

  // stream payloads hold while valid waits for ready
  a_ord_hold: assert property (s_ord_tvalid && !s_ord_tready |=>
                               s_ord_tvalid && $stable(s_ord_tdata) && $stable(s_ord_tlast) && $stable(s_ord_tuser));
  a_evt_hold: assert property (s_evt_tvalid && !s_evt_tready |=>
                               s_evt_tvalid && $stable(s_evt_tdata) && $stable(s_evt_tlast) && $stable(s_evt_tuser));
  a_egr_hold: assert property (m_egr_tvalid && !m_egr_tready |=>
                               m_egr_tvalid && $stable(m_egr_tdata) && $stable(m_egr_tlast) && $stable(m_egr_tdest) &&
                               $stable(m_egr_tuser));
  a_rej_hold: assert property (m_rej_tvalid && !m_rej_tready |=>
                               m_rej_tvalid && $stable(m_rej_tdata) && $stable(m_rej_tlast));
  a_egr_last: assert property (m_egr_tvalid |-> m_egr_tlast);
  a_rej_last: assert property (m_rej_tvalid |-> m_rej_tlast);

  // AXI4-Lite handshakes
  a_aw_hold: assert property (s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(s_axil_awaddr));
  a_w_hold:  assert property (s_axil_wvalid && !s_axil_wready |=>
                              s_axil_wvalid && $stable(s_axil_wdata) && $stable(s_axil_wstrb));
  a_b_hold:  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_ar_hold: assert property (s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(s_axil_araddr));
  a_r_hold:  assert property (s_axil_rvalid && !s_axil_rready |=>
                              s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp));
  a_b_after_write: assert property (s_axil_bvalid |-> write_addr_pending && write_data_pending);
  a_r_after_read:  assert property (s_axil_rvalid |-> read_pending);
  a_bresp_legal:   assert property (s_axil_bvalid |-> s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
  a_rresp_legal:   assert property (s_axil_rvalid |-> s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);

  // every response within SUR_AXIL_WAIT cycles while the master is ready
  a_b_wait: assert property (b_owed && s_axil_bready |-> ##[0:SUR_AXIL_WAIT-1] !(b_owed && s_axil_bready))
    else $error("sur_top: no write response %0d cycles after the write, with bready high", SUR_AXIL_WAIT);
  a_r_wait: assert property (r_owed && s_axil_rready |-> ##[0:SUR_AXIL_WAIT-1] !(r_owed && s_axil_rready))
    else $error("sur_top: no read response %0d cycles after the read address, with rready high", SUR_AXIL_WAIT);

  // nor is an address or data beat held back while no transfer of its kind is open
  a_aw_taken: assert property (s_axil_awvalid && aw_count == b_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_awready)
    else $error("sur_top: write address held back %0d cycles with no write open", SUR_AXIL_WAIT);
  a_w_taken: assert property (s_axil_wvalid && w_count == b_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_wready)
    else $error("sur_top: write data held back %0d cycles with no write open", SUR_AXIL_WAIT);
  a_ar_taken: assert property (s_axil_arvalid && ar_count == r_count |-> ##[0:SUR_AXIL_WAIT-1] s_axil_arready)
    else $error("sur_top: read address held back %0d cycles with no read open", SUR_AXIL_WAIT);

  // known outputs
  a_irq_known:     assert property (!$isunknown(irq));
  a_valid_known:   assert property (!$isunknown({s_ord_tready, s_evt_tready, m_egr_tvalid, m_rej_tvalid,
                                                 s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                                                 s_axil_rvalid}));
  a_egr_known:     assert property (m_egr_tvalid |-> !$isunknown({m_egr_tdata, m_egr_tlast, m_egr_tdest, m_egr_tuser}));
  a_rej_known:     assert property (m_rej_tvalid |-> !$isunknown({m_rej_tdata, m_rej_tlast}));
  a_rdata_known:   assert property (s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp}));

endmodule

bind sur_top sur_top_chk #(
  .ORDERS (ORDERS)
) u_top_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .s_ord_tvalid   (s_ord_tvalid),
  .s_ord_tready   (s_ord_tready),
  .s_ord_tdata    (s_ord_tdata),
  .s_ord_tlast    (s_ord_tlast),
  .s_ord_tuser    (s_ord_tuser),
  .s_evt_tvalid   (s_evt_tvalid),
  .s_evt_tready   (s_evt_tready),
  .s_evt_tdata    (s_evt_tdata),
  .s_evt_tlast    (s_evt_tlast),
  .s_evt_tuser    (s_evt_tuser),
  .m_egr_tvalid   (m_egr_tvalid),
  .m_egr_tready   (m_egr_tready),
  .m_egr_tdata    (m_egr_tdata),
  .m_egr_tlast    (m_egr_tlast),
  .m_egr_tdest    (m_egr_tdest),
  .m_egr_tuser    (m_egr_tuser),
  .m_rej_tvalid   (m_rej_tvalid),
  .m_rej_tready   (m_rej_tready),
  .m_rej_tdata    (m_rej_tdata),
  .m_rej_tlast    (m_rej_tlast),
  .s_axil_awvalid (s_axil_awvalid),
  .s_axil_awready (s_axil_awready),
  .s_axil_awaddr  (s_axil_awaddr),
  .s_axil_wvalid  (s_axil_wvalid),
  .s_axil_wready  (s_axil_wready),
  .s_axil_wdata   (s_axil_wdata),
  .s_axil_wstrb   (s_axil_wstrb),
  .s_axil_bvalid  (s_axil_bvalid),
  .s_axil_bready  (s_axil_bready),
  .s_axil_bresp   (s_axil_bresp),
  .s_axil_arvalid (s_axil_arvalid),
  .s_axil_arready (s_axil_arready),
  .s_axil_araddr  (s_axil_araddr),
  .s_axil_rvalid  (s_axil_rvalid),
  .s_axil_rready  (s_axil_rready),
  .s_axil_rdata   (s_axil_rdata),
  .s_axil_rresp   (s_axil_rresp),
  .irq            (irq)
);
