// Unit testbench of sur_ecc_q: three queues sized by the rule, one of them at
// exactly the rule, and one overfilled
module tb_sur_ecc_q;

  logic clk;
  logic [3:0] done;
  int checks [4];
  int errors [4];
  int progress;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  eccq_env #(
    .SOURCES(4),
    .SCRUBS(1),
    .STALL_LEVEL(4),
    .SCRUB_LEVEL(2)
  ) u_env_small (
    .clk(clk),
    .done(done[0]),
    .checks(checks[0]),
    .errors(errors[0])
  );

  eccq_env #(
    .SOURCES(9),
    .SCRUBS(5),
    .STALL_LEVEL(6),
    .SCRUB_LEVEL(3)
  ) u_env_wide (
    .clk(clk),
    .done(done[1]),
    .checks(checks[1]),
    .errors(errors[1])
  );

  eccq_env #(
    .SOURCES(4),
    .SCRUBS(2),
    .STALL_LEVEL(4),
    .SCRUB_LEVEL(2),
    .DEPTH(8),
    .OVERFILL(1)
  ) u_env_over (
    .clk(clk),
    .done(done[2]),
    .checks(checks[2]),
    .errors(errors[2])
  );

  // 1 + 4 x 15 + 1 + 2 = 64 entries, the rule with nothing to round up
  eccq_env #(
    .SOURCES(4),
    .SCRUBS(1),
    .STALL_LEVEL(1),
    .SCRUB_LEVEL(1),
    .WORST(1)
  ) u_env_tight (
    .clk(clk),
    .done(done[3]),
    .checks(checks[3]),
    .errors(errors[3])
  );

  assign progress = checks.sum();

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress)
  );

  initial begin
    wait (done === 4'b1111);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
