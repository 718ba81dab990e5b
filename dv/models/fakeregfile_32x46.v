// Simulation model of the ASAP7 fakeregfile_32x46 macro (one read and one write port)
module fakeregfile_32x46 (
  input rclk,
  input wclk,
  input ren_in,
  input wen_in,
  input [4:0] raddr_in,
  input [4:0] waddr_in,
  input [45:0] wdata_in,
  input [45:0] wmask_in,
  output reg [45:0] rdata_out
);

  reg [45:0] memory [0:31];

  integer word;

  // Set mask bits select the bits written. An unknown write enable or
  // address may have written any word, so the whole array goes unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < 32; word = word + 1)
        memory[word] <= {46{1'bx}};
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Reading the word that is being written returns unknown data.
  always @(posedge rclk) begin
    if (ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx))
      rdata_out <= {46{1'bx}};
    else if (ren_in && wen_in && raddr_in == waddr_in)
      rdata_out <= {46{1'bx}};
    else if (ren_in)
      rdata_out <= memory[raddr_in];
  end

  // error injection for testbenches
  task flip;
    input [4:0] address;
    input [5:0] bit_index;
    begin
      memory[address][bit_index] = ~memory[address][bit_index];
    end
  endtask

endmodule
