// SECDED check bits, one Hsiao (72,64) code per 64-bit lane
module sur_ecc_enc (
  data,
  check
);

  parameter DATA_W = 64;

  localparam LANES = (DATA_W + 63) / 64;
  localparam CHECK_W = 8 * LANES;
  localparam PADDED_W = 64 * LANES;

  input [DATA_W-1:0] data;
  output [CHECK_W-1:0] check;

  `include "sur_ecc_hsiao.vh"

  // data bits covered by one check bit
  function [63:0] row_mask;
    input integer check_bit;
    integer column;
    begin
      row_mask = 64'd0;
      for (column = 0; column < 64; column = column + 1) row_mask[column] = SUR_ECC_COLUMNS[8*column+check_bit];
    end
  endfunction

  wire [PADDED_W-1:0] data_padded;

  genvar lane;
  genvar row;

  generate
    if (PADDED_W > DATA_W) begin : pad
      assign data_padded = {{(PADDED_W - DATA_W) {1'b0}}, data};
    end else begin : no_pad
      assign data_padded = data;
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : lanes
      for (row = 0; row < 8; row = row + 1) begin : rows
        localparam [63:0] MASK = row_mask(row);
        assign check[8*lane+row] = ^(data_padded[64*lane+:64] & MASK);
      end
    end
  endgenerate

endmodule
