// Scrub walk of sur_rec_ram at one, two and four banks
module tb_mem_rec_scrub;

  logic clk;
  logic [2:0] done;
  int checks [3];
  int errors [3];
  int progress;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_rec_scrub_env #(
    .DEPTH(12),
    .DATA_W(70)
  ) u_env_one (
    .clk(clk),
    .done(done[0]),
    .checks(checks[0]),
    .errors(errors[0])
  );

  mem_rec_scrub_env #(
    .DEPTH(25),
    .DATA_W(70)
  ) u_env_two (
    .clk(clk),
    .done(done[1]),
    .checks(checks[1]),
    .errors(errors[1])
  );

  mem_rec_scrub_env #(
    .DEPTH(60),
    .DATA_W(40)
  ) u_env_four (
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
