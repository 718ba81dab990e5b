// sur_top around its synthesized netlist, for the top-level testbench

module sur_top #(
  parameter ACCOUNTS   = 16384,
  parameter GROUPS     = 4096,
  parameter LIMITS     = 4096,
  parameter SYMBOLS    = 16384,
  parameter ORDERS     = 32768,
  parameter INDEX_SETS = 8192,
  parameter POS_SETS   = 16384,
  parameter WASH_SETS  = 4096
) (
  input          clk,
  input          rst_n,
  input  [ 63:0] time_ns,
  input          s_ord_tvalid,
  output         s_ord_tready,
  input  [255:0] s_ord_tdata,
  input          s_ord_tlast,
  input  [  4:0] s_ord_tuser,
  input          s_evt_tvalid,
  output         s_evt_tready,
  input  [255:0] s_evt_tdata,
  input          s_evt_tlast,
  input  [  0:0] s_evt_tuser,
  output         m_egr_tvalid,
  input          m_egr_tready,
  output [255:0] m_egr_tdata,
  output         m_egr_tlast,
  output [  3:0] m_egr_tdest,
  output [ 31:0] m_egr_tuser,
  output         m_rej_tvalid,
  input          m_rej_tready,
  output [127:0] m_rej_tdata,
  output         m_rej_tlast,
  input          s_axil_awvalid,
  output         s_axil_awready,
  input  [ 15:0] s_axil_awaddr,
  input          s_axil_wvalid,
  output         s_axil_wready,
  input  [ 31:0] s_axil_wdata,
  input  [  3:0] s_axil_wstrb,
  output         s_axil_bvalid,
  input          s_axil_bready,
  output [  1:0] s_axil_bresp,
  input          s_axil_arvalid,
  output         s_axil_arready,
  input  [ 15:0] s_axil_araddr,
  output         s_axil_rvalid,
  input          s_axil_rready,
  output [ 31:0] s_axil_rdata,
  output [  1:0] s_axil_rresp,
  output         irq
);

  // The netlist was synthesized at fixed table sizes, so the parameters only
  // tell the testbench which sizes to model.
  sur_top_netlist u_netlist (.*);

  // The testbench counts internal stalls for its cover points. The netlist
  // keeps none of these names, so they read as idle and those bins stay empty.
  wire tbl_stall = 1'b0;
  wire thr_stall = 1'b0;
  wire wsh_stall = 1'b0;
  wire exp_stall = 1'b0;
  wire wot_stall = 1'b0;
  wire ari_stall = 1'b0;
  wire map_stall = 1'b0;

  if (1) begin : u_evt
    wire [15:0] backlog = 16'd0;
  end

endmodule
