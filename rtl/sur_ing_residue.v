// Sum of per-nibble residues, congruent to the value modulo MODULUS
module sur_ing_residue (
  value,
  sum
);

  parameter VALUE_W = 32;
  parameter MODULUS = 5;
  parameter SUM_W = 16;
  parameter FIRST_NIBBLE = 0;

  localparam NIBBLES = (VALUE_W + 3) / 4;
  localparam ENTRY_W = SUM_W;

  input [VALUE_W-1:0] value;
  output [SUM_W-1:0] sum;

  // (digit * 16^position) mod modulus, by doubling and subtracting
  function [ENTRY_W-1:0] table_entry;
    input integer table_digit;
    input integer table_position;
    input integer modulus;
    integer weight;
    integer residue;
    integer step;
    begin
      weight = 1;
      for (step = 0; step < 4 * table_position; step = step + 1) begin
        weight = 2 * weight;
        if (weight >= modulus) weight = weight - modulus;
      end
      residue = 0;
      for (step = 0; step < table_digit; step = step + 1) begin
        residue = residue + weight;
        if (residue >= modulus) residue = residue - modulus;
      end
      table_entry = residue[ENTRY_W-1:0];
    end
  endfunction

  wire [      4*NIBBLES-1:0] padded;
  wire [NIBBLES*ENTRY_W-1:0] entries;

  assign padded = {{(4 * NIBBLES - VALUE_W) {1'b0}}, value};

  // Each nibble picks (nibble * 16^position) mod MODULUS from a constant
  // table, so the sum stays below NIBBLES * MODULUS. FIRST_NIBBLE places the
  // value higher up in a wider word.
  genvar position;
  genvar digit;

  generate
    for (position = 0; position < NIBBLES; position = position + 1) begin : nibbles
      wire [16*ENTRY_W-1:0] table_bits;

      for (digit = 0; digit < 16; digit = digit + 1) begin : digits
        localparam [ENTRY_W-1:0] ENTRY = table_entry(digit, FIRST_NIBBLE + position, MODULUS);
        assign table_bits[digit*ENTRY_W+:ENTRY_W] = ENTRY;
      end

      assign entries[position*ENTRY_W+:ENTRY_W] = table_bits[padded[4*position+:4]*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  // adder tree, written as one sum so synthesis can build it carry-save
  reg     [SUM_W-1:0] total;
  integer             index;

  always @* begin
    total = {SUM_W{1'b0}};
    for (index = 0; index < NIBBLES; index = index + 1) total = total + entries[index*ENTRY_W+:ENTRY_W];
  end

  assign sum = total;

endmodule
