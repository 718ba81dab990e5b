// sur_fifo flop builds
module tb_mem_fifo_flop;

  logic clk;
  logic [2:0] done;
  int progress [3];
  int errors [3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_fifo_env #(
    .WIDTH(32),
    .DEPTH(16)
  ) u_env_16x32 (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  mem_fifo_env #(
    .WIDTH(8),
    .DEPTH(5)
  ) u_env_5x8 (
    .clk(clk),
    .done(done[1]),
    .progress(progress[1]),
    .errors(errors[1])
  );

  mem_fifo_env #(
    .WIDTH(3),
    .DEPTH(1),
    .OPERATIONS(4000)
  ) u_env_1x3 (
    .clk(clk),
    .done(done[2]),
    .progress(progress[2]),
    .errors(errors[2])
  );

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress.sum())
  );

  initial begin
    wait (done === 3'b111);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
