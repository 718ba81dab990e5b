// CRC-32 matrix against zlib over one and two beats, and the standard check value
module tb_mem_crc;

  import "DPI-C" function int unsigned sur_crc32_bytes(input bit [511:0] data, input int len);
  import "DPI-C" function int unsigned sur_crc32_update(input int unsigned crc,
                                                        input bit [511:0] data, input int len);
  import "DPI-C" function int unsigned sur_zlib_crc32(input byte unsigned data[], input int len);

  localparam int VECTORS = 2000;

  logic clk;
  int checks;
  int errors;

  logic [31:0] first_in;
  logic [255:0] first_data;
  logic [31:0] first_out;
  logic [223:0] second_data;
  logic [31:0] second_out;
  logic [71:0] digits;
  logic [31:0] digits_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // a 60-byte descriptor body taken as a 32-byte beat and a 28-byte beat
  sur_crc32 #(
    .BYTES(32)
  ) u_crc_first (
    .crc_in(first_in),
    .data(first_data),
    .crc_out(first_out)
  );

  sur_crc32 #(
    .BYTES(28)
  ) u_crc_second (
    .crc_in(first_out),
    .data(second_data),
    .crc_out(second_out)
  );

  sur_crc32 #(
    .BYTES(9)
  ) u_crc_digits (
    .crc_in(32'hFFFF_FFFF),
    .data(digits),
    .crc_out(digits_out)
  );

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(checks)
  );

  function automatic logic [255:0] random_beat();
    logic [255:0] beat;
    for (int i = 0; i < 8; i++)
      beat[32*i +: 32] = $urandom;
    return beat;
  endfunction

  task automatic compare(input logic [31:0] actual, input logic [31:0] expected, input string what);
    checks++;
    if (actual !== expected) begin
      errors++;
      $error("%s: CRC %h, zlib %h", what, actual, expected);
    end
  endtask

  // one vector: a full first beat, then the 28 bytes that end a descriptor
  task automatic check_vector(input logic [255:0] beat_one, input logic [223:0] beat_two,
                              input logic [31:0] start);
    bit [511:0] bytes;
    int unsigned first_zlib;
    first_in = start;
    first_data = beat_one;
    second_data = beat_two;
    @(negedge clk);
    bytes = {32'd0, beat_two, beat_one};
    first_zlib = sur_crc32_bytes(bytes, 32);
    if (start == 32'hFFFF_FFFF) begin
      compare(~first_out, first_zlib, "32 bytes");
      compare(~second_out, sur_crc32_bytes(bytes, 60), "60 bytes");
      compare(~second_out, sur_crc32_update(first_zlib, {288'd0, beat_two}, 28),
              "28 bytes after 32");
    end else begin
      // A start value other than all ones continues an earlier zlib result.
      compare(~first_out, sur_crc32_update(~start, bytes, 32), "32 bytes continued");
    end
  endtask

  initial begin
    byte unsigned text[9];
    bit [511:0] text_bits;

    checks = 0;
    errors = 0;
    first_in = '0;
    first_data = '0;
    second_data = '0;
    digits = '0;

    // check value of the ASCII digits 1 to 9, byte 0 first
    for (int i = 0; i < 9; i++) begin
      text[i] = 8'h31 + 8'(i);
      digits[8*i +: 8] = text[i];
    end
    text_bits = {440'd0, digits};
    @(negedge clk);
    compare(~digits_out, 32'hCBF4_3926, "check value");
    compare(sur_crc32_bytes(text_bits, 9), 32'hCBF4_3926, "fixed-width helper");
    compare(sur_zlib_crc32(text, 9), 32'hCBF4_3926, "open-array helper");

    check_vector('0, '0, 32'hFFFF_FFFF);
    check_vector('1, '1, 32'hFFFF_FFFF);
    check_vector('0, '0, 32'h0000_0000);
    for (int i = 0; i < VECTORS; i++)
      check_vector(random_beat(), 224'(random_beat()), 32'hFFFF_FFFF);
    for (int i = 0; i < VECTORS / 4; i++)
      check_vector(random_beat(), 224'(random_beat()), $urandom);

    $display("tb_mem_crc: %0d checks", checks);
    if (errors != 0)
      $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
