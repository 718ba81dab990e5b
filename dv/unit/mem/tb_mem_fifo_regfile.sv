// sur_fifo regfile builds, one per regfile kind
module tb_mem_fifo_regfile;

  logic clk;
  logic [2:0] done;
  int progress [3];
  int errors [3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_fifo_env #(
    .WIDTH(200),
    .DEPTH(64),
    .EXPECTED_KIND(1)
  ) u_env_64x200 (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  // three macro rows, the last partly used
  mem_fifo_env #(
    .WIDTH(40),
    .DEPTH(300),
    .EXPECTED_KIND(0)
  ) u_env_300x40 (
    .clk(clk),
    .done(done[1]),
    .progress(progress[1]),
    .errors(errors[1])
  );

  mem_fifo_env #(
    .WIDTH(140),
    .DEPTH(32),
    .EXPECTED_KIND(2)
  ) u_env_32x140 (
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
