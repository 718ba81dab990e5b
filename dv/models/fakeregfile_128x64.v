// Simulation model of the ASAP7 fakeregfile_128x64 macro (one read and one write port)
module fakeregfile_128x64 (
  input rclk,
  input wclk,
  input ren_in,
  input wen_in,
  input [6:0] raddr_in,
  input [6:0] waddr_in,
  input [63:0] wdata_in,
  input [63:0] wmask_in,
  output reg [63:0] rdata_out
);

  reg [63:0] memory [0:127];

  integer word;

  // Set mask bits select the bits written. An unknown write enable or
  // address may have written any word, so the whole array goes unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < 128; word = word + 1)
        memory[word] <= {64{1'bx}};
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Reading the word that is being written returns unknown data.
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx))
      rdata_out <= {64{1'bx}};
    else if (ren_in && wen_in && raddr_in == waddr_in)
      rdata_out <= {64{1'bx}};
    else if (ren_in)
      rdata_out <= memory[raddr_in];
  end

  // error injection for testbenches
  task flip;
    input [6:0] address;
    input [5:0] bit_index;
    begin
      memory[address][bit_index] = ~memory[address][bit_index];
    end
  endtask

endmodule
