// AXI4-Lite slave of the control port
//
// The write address and write data are caught in holding registers in either
// order, and the register file performs the write once both are held and the
// previous response has been taken. A read address is held until the register
// file answers. One transfer per channel is open at a time.
module sur_csr_axil (
  clk,
  rst_n,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_awaddr,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_bresp,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_araddr,
  s_axil_rvalid,
  s_axil_rready,
  s_axil_rdata,
  s_axil_rresp,
  wr_req,
  wr_addr,
  wr_data,
  wr_strb,
  wr_done,
  wr_error,
  rd_start,
  rd_addr,
  rd_done,
  rd_data,
  rd_error
);

  `include "sur_regs.vh"

  input clk;
  input rst_n;
  input s_axil_awvalid;
  output s_axil_awready;
  input [SUR_AXI_ADDR_W-1:0] s_axil_awaddr;
  input s_axil_wvalid;
  output s_axil_wready;
  input [SUR_AXI_DATA_W-1:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  output s_axil_bvalid;
  input s_axil_bready;
  output [1:0] s_axil_bresp;
  input s_axil_arvalid;
  output s_axil_arready;
  input [SUR_AXI_ADDR_W-1:0] s_axil_araddr;
  output s_axil_rvalid;
  input s_axil_rready;
  output [SUR_AXI_DATA_W-1:0] s_axil_rdata;
  output [1:0] s_axil_rresp;
  output wr_req;
  output [SUR_AXI_ADDR_W-1:0] wr_addr;
  output [SUR_AXI_DATA_W-1:0] wr_data;
  output [3:0] wr_strb;
  input wr_done;
  input wr_error;
  output rd_start;
  output [SUR_AXI_ADDR_W-1:0] rd_addr;
  input rd_done;
  input [SUR_AXI_DATA_W-1:0] rd_data;
  input rd_error;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Low in reset, so that every ready stays low until the reset has ended.
  reg alive;

  reg aw_full;
  reg [SUR_AXI_ADDR_W-1:0] aw_addr;
  reg w_full;
  reg [SUR_AXI_DATA_W-1:0] w_data;
  reg [3:0] w_strb;
  reg b_valid;
  reg [1:0] b_resp;
  reg ar_full;
  reg ar_new;
  reg [SUR_AXI_ADDR_W-1:0] ar_addr;
  reg r_valid;
  reg [SUR_AXI_DATA_W-1:0] r_data;
  reg [1:0] r_resp;

  wire aw_take;
  wire w_take;
  wire ar_take;

  assign s_axil_awready = alive && !aw_full;
  assign s_axil_wready  = alive && !w_full;
  assign s_axil_arready = alive && !ar_full && !r_valid;

  assign aw_take        = s_axil_awvalid && s_axil_awready;
  assign w_take         = s_axil_wvalid && s_axil_wready;
  assign ar_take        = s_axil_arvalid && s_axil_arready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  // write channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      aw_addr <= {SUR_AXI_ADDR_W{1'b0}};
      w_full  <= 1'b0;
      w_data  <= {SUR_AXI_DATA_W{1'b0}};
      w_strb  <= 4'd0;
      b_valid <= 1'b0;
      b_resp  <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end else if (wr_done) begin
        aw_full <= 1'b0;
      end

      if (w_take) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end else if (wr_done) begin
        w_full <= 1'b0;
      end

      if (wr_done) begin
        b_valid <= 1'b1;
        b_resp  <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid <= 1'b0;
      end
    end
  end

  assign wr_req        = aw_full && w_full && !b_valid;
  assign wr_addr       = aw_addr;
  assign wr_data       = w_data;
  assign wr_strb       = w_strb;

  assign s_axil_bvalid = b_valid;
  assign s_axil_bresp  = b_resp;

  // read channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full <= 1'b0;
      ar_new  <= 1'b0;
      ar_addr <= {SUR_AXI_ADDR_W{1'b0}};
      r_valid <= 1'b0;
      r_data  <= {SUR_AXI_DATA_W{1'b0}};
      r_resp  <= RESP_OKAY;
    end else begin
      ar_new <= ar_take;
      if (ar_take) begin
        ar_full <= 1'b1;
        ar_addr <= s_axil_araddr;
      end else if (rd_done) begin
        ar_full <= 1'b0;
      end

      if (rd_done) begin
        r_valid <= 1'b1;
        r_data  <= rd_data;
        r_resp  <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        r_valid <= 1'b0;
      end
    end
  end

  assign rd_start      = ar_new;
  assign rd_addr       = ar_addr;

  assign s_axil_rvalid = r_valid;
  assign s_axil_rdata  = r_data;
  assign s_axil_rresp  = r_resp;

endmodule
