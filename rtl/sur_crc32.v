// Reflected CRC-32 (zlib polynomial) over BYTES bytes in one cycle
//
// Each output bit is the XOR of a fixed set of input bits. We find those sets
// at elaboration from the shift register's response to a single one, which
// leaves a flat XOR network for synthesis. There is no initial value or final
// inversion here, so zlib's crc32 of a buffer is the inverted result of a run
// that starts from 32'hFFFFFFFF.
module sur_crc32 (
  crc_in,
  data,
  crc_out
);

  parameter BYTES = 32;

  localparam DATA_W = 8 * BYTES;
  localparam INPUTS = DATA_W + 32;
  localparam [31:0] POLYNOMIAL = 32'hEDB88320;

  input [31:0] crc_in;
  input [DATA_W-1:0] data;
  output [31:0] crc_out;

  // inputs that feed one output bit, data first
  function [INPUTS-1:0] input_mask;
    input [31:0] polynomial;
    input integer target;
    integer shifts;
    reg [31:0] state;
    begin
      input_mask = {INPUTS{1'b0}};

      // A one fed into bit 0 and shifted n times is what data bit DATA_W - n
      // leaves behind. crc_in bit j reaches bit 0 after j shifts, where data
      // bit j enters, and bits above DATA_W only shift down.
      state      = 32'd1;
      for (shifts = 1; shifts <= DATA_W; shifts = shifts + 1) begin
        state                     = (state >> 1) ^ ({32{state[0]}} & polynomial);
        input_mask[DATA_W-shifts] = state[target];
        if (DATA_W - shifts < 32) input_mask[2*DATA_W-shifts] = state[target];
      end
      if (target + DATA_W < 32) input_mask[2*DATA_W+target] = 1'b1;
    end
  endfunction

  wire [INPUTS-1:0] inputs;

  assign inputs = {crc_in, data};

  genvar out_bit;

  generate
    for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : bits
      localparam [INPUTS-1:0] MASK = input_mask(POLYNOMIAL, out_bit);
      assign crc_out[out_bit] = ^(inputs & MASK);
    end
  endgenerate

endmodule
