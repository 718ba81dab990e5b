// Simulation model of the ASAP7 fakeram7_256x32 macro
module fakeram7_256x32 (
  input clk,
  input ce_in,
  input we_in,
  input [7:0] addr_in,
  input [31:0] wd_in,
  output reg [31:0] rd_out
);

  reg [31:0] memory [0:255];

  integer word;

  // An unknown enable, write enable or address may have written any word, so
  // the whole array goes unknown. The read port is undefined after a write.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || ^addr_in === 1'bx))) begin
      for (word = 0; word < 256; word = word + 1)
        memory[word] <= {32{1'bx}};
      rd_out <= {32{1'bx}};
    end else if (ce_in) begin
      if (we_in) begin
        memory[addr_in] <= wd_in;
        rd_out <= {32{1'bx}};
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

  // error injection for testbenches
  task flip;
    input [7:0] address;
    input [4:0] bit_index;
    begin
      memory[address][bit_index] = ~memory[address][bit_index];
    end
  endtask

endmodule
