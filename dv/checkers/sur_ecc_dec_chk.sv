// Checks bound into every sur_ecc_dec
module sur_ecc_dec_chk #(
  parameter int DATA_W = 64,
  parameter int CHECK_W = 8
) (
  input logic [DATA_W-1:0]  data,
  input logic [CHECK_W-1:0] check,
  input logic [DATA_W-1:0]  data_fixed,
  input logic [CHECK_W-1:0] syndrome,
  input logic [CHECK_W/8-1:0] lane_single,
  input logic               single,
  input logic               double
);

  logic [CHECK_W-1:0] check_fixed;

  sur_ecc_enc #(.DATA_W(DATA_W)) u_enc (
    .data (data_fixed),
    .check(check_fixed)
  );

  // Each lane with a single is corrected to the codeword one bit away, and a
  // clean word has a zero syndrome. The decoder has no clock, so these are
  // deferred assertions.
  always_comb begin
    if (!$isunknown({data, check})) begin
      if (single && !double)
        a_single_fixed: assert final ($countones({data_fixed ^ data, check_fixed ^ check}) ==
                                      $countones(lane_single));
      if (!single && !double)
        a_clean: assert final (syndrome == '0 && data_fixed == data);
    end
  end

endmodule

bind sur_ecc_dec sur_ecc_dec_chk #(
  .DATA_W(DATA_W),
  .CHECK_W(CHECK_W)
) u_sur_ecc_dec_chk (
  .data(data),
  .check(check),
  .data_fixed(data_fixed),
  .syndrome(syndrome),
  .lane_single(lane_single),
  .single(single),
  .double(double)
);
