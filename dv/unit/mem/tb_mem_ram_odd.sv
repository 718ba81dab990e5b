// sur_ram_sp on macros at depths that leave the last macro row partly used
module tb_mem_ram_odd;

  logic clk;
  logic [1:0] done;
  int progress [2];
  int errors [2];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_ram_env #(
    .DEPTH(1000),
    .WIDTH(72),
    .OPERATIONS(6000),
    .EXPECTED_KIND(2)
  ) u_env_1000x72 (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  mem_ram_env #(
    .DEPTH(300),
    .WIDTH(128),
    .OPERATIONS(3000),
    .EXPECTED_KIND(4)
  ) u_env_300x128 (
    .clk(clk),
    .done(done[1]),
    .progress(progress[1]),
    .errors(errors[1])
  );

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress[0] + progress[1])
  );

  initial begin
    wait (done === 2'b11);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
