// sur_ram_sp with registered pins, on macros of four rows and on flops
module tb_mem_ram_pins;

  logic clk;
  logic [1:0] done;
  int progress [2];
  int errors [2];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_ram_env #(
    .DEPTH(8192),
    .WIDTH(100),
    .OPERATIONS(6000),
    .INJECTIONS(120),
    .EXPECTED_KIND(1),
    .REG_PINS(1)
  ) u_env_tiles (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  mem_ram_env #(
    .DEPTH(24),
    .WIDTH(100),
    .REG_PINS(1)
  ) u_env_flops (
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
