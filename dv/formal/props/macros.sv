// RAM macros for the proofs
//
// Each macro keeps only its lowest `FORMAL_WORDS words and asserts that no
// enabled access reaches above them, so a proof at a small depth sees exactly
// the RAM it would see with the full macro. With `FORMAL_FREE_DATA the macros
// keep nothing and return any data, for proofs that must not depend on it.
`ifndef FORMAL_WORDS
`define FORMAL_WORDS 8
`endif

module formal_ram_1r1w #(
  parameter int AW = 5,
  parameter int W = 46
) (
  input  logic          clk,
  input  logic          ren,
  input  logic          wen,
  input  logic [AW-1:0] raddr,
  input  logic [AW-1:0] waddr,
  input  logic [W-1:0]  wdata,
  input  logic [W-1:0]  wmask,
  output logic [W-1:0]  rdata
);

  localparam int WORDS = `FORMAL_WORDS;
  localparam int KEPT = $clog2(WORDS);

  logic [W-1:0] memory [WORDS];
  (* anyseq *) logic [W-1:0] any_data;

  always_comb begin
    if (ren) assert (int'(raddr) < WORDS);
    if (wen) assert (int'(waddr) < WORDS);
  end

`ifdef FORMAL_FREE_DATA
  always_ff @(posedge clk)
    if (ren) rdata <= any_data;
`else
  always_ff @(posedge clk) begin
    if (wen) memory[waddr[KEPT-1:0]] <= (memory[waddr[KEPT-1:0]] & ~wmask) | (wdata & wmask);

    // a read of the word being written is undefined
    if (ren && wen && raddr == waddr) rdata <= any_data;
    else if (ren) rdata <= memory[raddr[KEPT-1:0]];
  end
`endif

endmodule

module formal_ram_sp #(
  parameter int AW = 8,
  parameter int W = 32
) (
  input  logic          clk,
  input  logic          ce,
  input  logic          we,
  input  logic [AW-1:0] addr,
  input  logic [W-1:0]  wd,
  output logic [W-1:0]  rd
);

  localparam int WORDS = `FORMAL_WORDS;
  localparam int KEPT = $clog2(WORDS);

  logic [W-1:0] memory [WORDS];
  (* anyseq *) logic [W-1:0] any_data;

  always_comb
    if (ce) assert (int'(addr) < WORDS);

`ifdef FORMAL_FREE_DATA
  always_ff @(posedge clk)
    if (ce) rd <= any_data;
`else
  always_ff @(posedge clk)
    if (ce) begin
      // the read port is undefined after a write
      if (we) memory[addr[KEPT-1:0]] <= wd;
      rd <= we ? any_data : memory[addr[KEPT-1:0]];
    end
`endif

endmodule

`define FORMAL_REGFILE(NAME, ADDR_BITS, BITS) \
module NAME ( \
  input rclk, input wclk, input ren_in, input wen_in, \
  input [ADDR_BITS-1:0] raddr_in, input [ADDR_BITS-1:0] waddr_in, \
  input [BITS-1:0] wdata_in, input [BITS-1:0] wmask_in, output [BITS-1:0] rdata_out); \
  formal_ram_1r1w #(.AW(ADDR_BITS), .W(BITS)) u_ram (.clk(rclk), .ren(ren_in), .wen(wen_in), .raddr(raddr_in), \
    .waddr(waddr_in), .wdata(wdata_in), .wmask(wmask_in), .rdata(rdata_out)); \
endmodule

`define FORMAL_SRAM(NAME, ADDR_BITS, BITS) \
module NAME (input clk, input ce_in, input we_in, input [ADDR_BITS-1:0] addr_in, input [BITS-1:0] wd_in, \
  output [BITS-1:0] rd_out); \
  formal_ram_sp #(.AW(ADDR_BITS), .W(BITS)) u_ram (.clk(clk), .ce(ce_in), .we(we_in), .addr(addr_in), .wd(wd_in), \
    .rd(rd_out)); \
endmodule

`FORMAL_REGFILE(fakeregfile_32x46, 5, 46)
`FORMAL_REGFILE(fakeregfile_64x64, 6, 64)
`FORMAL_REGFILE(fakeregfile_128x64, 7, 64)
`FORMAL_SRAM(fakeram7_256x32, 8, 32)
`FORMAL_SRAM(fakeram7_256x256, 8, 256)
`FORMAL_SRAM(fakeram7_2048x39, 11, 39)
`FORMAL_SRAM(fakeram_256x64, 8, 64)
`FORMAL_SRAM(fakeram_256x128, 8, 128)
