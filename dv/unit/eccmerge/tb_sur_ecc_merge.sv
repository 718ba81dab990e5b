// Unit testbench of sur_ecc_merge: the FIFOs of sur_wot sized by the rule, and
// the same FIFOs four cycles short for the lost flag
module tb_sur_ecc_merge;

  logic clk;
  logic [1:0] done;
  int checks [2];
  int errors [2];
  int progress;
  string scenario;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";

  eccmerge_env #(
    .SHORT(0)
  ) u_env (
    .clk(clk),
    .scenario(scenario),
    .done(done[0]),
    .checks(checks[0]),
    .errors(errors[0])
  );

  eccmerge_env #(
    .SHORT(1)
  ) u_env_short (
    .clk(clk),
    .scenario(scenario),
    .done(done[1]),
    .checks(checks[1]),
    .errors(errors[1])
  );

  assign progress = checks.sum();

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress)
  );

  initial begin
    wait (done === 2'b11);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
