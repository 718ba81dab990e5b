// SECDED of sur_ecc_enc and sur_ecc_dec at 64 data bits
//
// A solver does not finish the double-error case with symbolic data in one
// step, because it must see through two XOR trees. We prove it in parts that
// chain: the syndrome of a word with one bit flipped is its syndrome XOR that
// of the bit alone, the flags depend on the syndrome only, and every pair of
// flipped bits in the zero codeword is flagged double.
module secded_proof (
  input logic [63:0] data,
  input logic [71:0] one_error,
  input logic [71:0] other_error,
  input logic [71:0] any_word,
  input logic [71:0] same_word
);

  function automatic int ones(input logic [71:0] bits);
    ones = 0;
    for (int i = 0; i < 72; i++) ones += bits[i];
  endfunction

  logic [7:0]  check;
  logic [71:0] word;

  sur_ecc_enc #(.DATA_W(64)) u_enc (.data(data), .check(check));
  assign word = {check, data};

  // decoders: [0] codeword with one flip, [1] any word, [2] any word with one
  // flip, [3] the flip alone, [4] the zero codeword with two flips, [5] a
  // word of the same syndrome as [1], [6] the codeword, [7] the zero word
  logic [71:0] seen [8];
  logic [63:0] fixed [8];
  logic [7:0]  syndrome [8];
  logic        single [8];
  logic        double [8];
  logic [0:0]  lane_single [8];
  logic [0:0]  lane_double [8];

  assign seen[0] = word ^ one_error;
  assign seen[1] = any_word;
  assign seen[2] = any_word ^ one_error;
  assign seen[3] = one_error;
  assign seen[4] = one_error ^ other_error;
  assign seen[5] = same_word;
  assign seen[6] = word;
  assign seen[7] = '0;

  for (genvar k = 0; k < 8; k++) begin : decoders
    sur_ecc_dec #(.DATA_W(64)) u_dec (
      .data(seen[k][63:0]), .check(seen[k][71:64]), .data_fixed(fixed[k]), .syndrome(syndrome[k]),
      .lane_single(lane_single[k]), .lane_double(lane_double[k]), .single(single[k]), .double(double[k])
    );
  end

  always_comb begin
    assume (ones(one_error) == 1 && ones(other_error) == 1 && one_error != other_error);
    assume (syndrome[5] == syndrome[1]);

    // codewords clean
    assert (syndrome[6] == 8'd0 && syndrome[7] == 8'd0);

    // every single flip in a codeword corrected
    assert (fixed[0] == data && single[0] && !double[0]);

    // one more flip adds the syndrome of that bit
    assert (syndrome[2] == (syndrome[1] ^ syndrome[3]));

    // flags by syndrome alone
    assert (single[5] == single[1] && double[5] == double[1]);

    // every pair of flips flagged double
    assert (double[4] && !single[4]);
  end

endmodule
