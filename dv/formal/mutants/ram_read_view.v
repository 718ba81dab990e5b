// Read data of sur_ram_sp as its users see it, in the cycle after a read only
module ram_read_view (
  clk,
  rst_n,
  en,
  we,
  addr,
  wdata,
  rdata_seen
);

  parameter DEPTH = 128;
  parameter WIDTH = 64;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input rst_n;
  input en;
  input we;
  input [AW-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata_seen;

  wire [WIDTH-1:0] rdata;
  reg read_q;

  sur_ram_sp #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk(clk),
    .en(en),
    .we(we),
    .addr(addr),
    .wdata(wdata),
    .rdata(rdata)
  );

  // no read is pending out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n)
      read_q <= 1'b0;
    else
      read_q <= en & ~we;
  end

  assign rdata_seen = read_q ? rdata : {WIDTH{1'b0}};

endmodule
