// Set hashes of one key in the two sub-tables of a hashed table: bit j of set s
// is the parity of the key AND bits [j+KEY_W-1:j] of SUR_HASH_Ts, a Toeplitz
// matrix over GF(2). Each set bit is an XOR tree of about half the key bits.
module sur_hash (
  key,
  set0,
  set1
);

  `include "sur_defs.vh"

  parameter KEY_W = 68;
  parameter SET_W = 13;

  input [KEY_W-1:0] key;
  output [SET_W-1:0] set0;
  output [SET_W-1:0] set1;

  genvar j;
  generate
    for (j = 0; j < SET_W; j = j + 1) begin : gen_bit
      assign set0[j] = ^(key & SUR_HASH_T0[j+:KEY_W]);
      assign set1[j] = ^(key & SUR_HASH_T1[j+:KEY_W]);
    end
  endgenerate

endmodule
