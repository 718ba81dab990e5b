// SECDED check and correction, one Hsiao (72,64) code per 64-bit lane
//
// We recompute the check bits and compare them with the stored ones. A
// syndrome equal to a data column flips that data bit, and a one-hot
// syndrome marks an error in a check bit, which leaves the data alone. Any
// other nonzero syndrome, including an odd one that names no stored bit,
// is reported as a double error and is not corrected.
module sur_ecc_dec (
  data,
  check,
  data_fixed,
  syndrome,
  lane_single,
  lane_double,
  single,
  double
);

  parameter DATA_W = 64;

  localparam LANES = (DATA_W + 63) / 64;
  localparam CHECK_W = 8 * LANES;

  input [DATA_W-1:0] data;
  input [CHECK_W-1:0] check;
  output [DATA_W-1:0] data_fixed;
  output [CHECK_W-1:0] syndrome;
  output [LANES-1:0] lane_single;
  output [LANES-1:0] lane_double;
  output single;
  // The port name double is fixed by the interface. Verilator warns because it
  // is a C++ keyword and renames it only in its own output.
  /* verilator lint_off SYMRSVDWORD */
  output double;
  /* verilator lint_on SYMRSVDWORD */

  `include "sur_ecc_hsiao.vh"

  function one_hot;
    input [7:0] value;
    integer shift;
    begin
      one_hot = 1'b0;
      for (shift = 0; shift < 8; shift = shift + 1) one_hot = one_hot | (value == (8'h01 << shift));
    end
  endfunction

  wire [CHECK_W-1:0] check_expected;
  wire [ DATA_W-1:0] flip;

  sur_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check_expected)
  );

  assign syndrome = check_expected ^ check;

  genvar lane;
  genvar position;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : lanes
      localparam BASE = 64 * lane;
      localparam VALID = (DATA_W - BASE < 64) ? DATA_W - BASE : 64;

      wire [7:0] lane_syndrome;
      wire data_error;
      wire check_error;

      assign lane_syndrome = syndrome[8*lane+:8];

      for (position = 0; position < VALID; position = position + 1) begin : bits
        assign flip[BASE+position] = (lane_syndrome == SUR_ECC_COLUMNS[8*position+:8]);
      end

      assign data_error        = |flip[BASE+:VALID];
      assign check_error       = one_hot(lane_syndrome);
      assign lane_single[lane] = data_error | check_error;
      assign lane_double[lane] = (lane_syndrome != 8'h00) & ~data_error & ~check_error;
    end
  endgenerate

  assign data_fixed = data ^ flip;
  assign single     = |lane_single;
  assign double     = |lane_double;

endmodule
