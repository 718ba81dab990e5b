// Port bundle of sur_top, shared by the testbench classes
interface sur_tb_if (
  input logic clk
);

  logic            rst_n;
  logic [63:0]     time_ns;
  longint unsigned cycle;

  logic         s_ord_tvalid;
  logic         s_ord_tready;
  logic [255:0] s_ord_tdata;
  logic         s_ord_tlast;
  logic [4:0]   s_ord_tuser;

  logic         s_evt_tvalid;
  logic         s_evt_tready;
  logic [255:0] s_evt_tdata;
  logic         s_evt_tlast;
  logic [0:0]   s_evt_tuser;

  logic         m_egr_tvalid;
  logic         m_egr_tready;
  logic [255:0] m_egr_tdata;
  logic         m_egr_tlast;
  logic [3:0]   m_egr_tdest;
  logic [31:0]  m_egr_tuser;

  logic         m_rej_tvalid;
  logic         m_rej_tready;
  logic [127:0] m_rej_tdata;
  logic         m_rej_tlast;

  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [15:0]  s_axil_awaddr;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [31:0]  s_axil_wdata;
  logic [3:0]   s_axil_wstrb;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [15:0]  s_axil_araddr;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;

  logic         irq;

endinterface
