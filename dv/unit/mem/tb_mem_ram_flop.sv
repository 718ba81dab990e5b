// sur_ram_sp flop builds, the largest one and two odd shapes
module tb_mem_ram_flop;

  logic clk;
  logic [2:0] done;
  int progress [3];
  int errors [3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_ram_env #(
    .DEPTH(64),
    .WIDTH(64)
  ) u_env_64x64 (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  mem_ram_env #(
    .DEPTH(24),
    .WIDTH(100)
  ) u_env_24x100 (
    .clk(clk),
    .done(done[1]),
    .progress(progress[1]),
    .errors(errors[1])
  );

  mem_ram_env #(
    .DEPTH(1),
    .WIDTH(7),
    .OPERATIONS(200),
    .INJECTIONS(10)
  ) u_env_1x7 (
    .clk(clk),
    .done(done[2]),
    .progress(progress[2]),
    .errors(errors[2])
  );

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress[0] + progress[1] + progress[2])
  );

  initial begin
    wait (done === 3'b111);
    if (errors.sum() != 0)
      $fatal(1, "%0d mismatches", errors.sum());
    $display("TEST PASSED");
    $finish;
  end

endmodule
