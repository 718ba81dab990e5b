// SECDED encoder and decoder at one, two and four lanes
module tb_mem_ecc;

  logic clk;
  logic [2:0] done;
  int checks [3];
  int errors [3];
  int progress;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_ecc_env #(
    .DATA_W(64),
    .WORDS(3)
  ) u_env_64 (
    .clk(clk),
    .done(done[0]),
    .checks(checks[0]),
    .errors(errors[0])
  );

  mem_ecc_env #(
    .DATA_W(100),
    .WORDS(2)
  ) u_env_100 (
    .clk(clk),
    .done(done[1]),
    .checks(checks[1]),
    .errors(errors[1])
  );

  mem_ecc_env #(
    .DATA_W(256),
    .WORDS(1)
  ) u_env_256 (
    .clk(clk),
    .done(done[2]),
    .checks(checks[2]),
    .errors(errors[2])
  );

  assign progress = checks[0] + checks[1] + checks[2];

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress)
  );

  initial begin
    wait (done === 3'b111);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
