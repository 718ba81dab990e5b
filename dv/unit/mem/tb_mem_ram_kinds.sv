// sur_ram_sp on each remaining macro kind, up to a full 32K x 300 table
module tb_mem_ram_kinds;

  logic clk;
  logic [2:0] done;
  int progress [3];
  int errors [3];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mem_ram_env #(
    .DEPTH(4096),
    .WIDTH(256),
    .OPERATIONS(3000),
    .EXPECTED_KIND(0)
  ) u_env_4096x256 (
    .clk(clk),
    .done(done[0]),
    .progress(progress[0]),
    .errors(errors[0])
  );

  mem_ram_env #(
    .DEPTH(32768),
    .WIDTH(300),
    .OPERATIONS(6000),
    .EXPECTED_KIND(1)
  ) u_env_32768x300 (
    .clk(clk),
    .done(done[1]),
    .progress(progress[1]),
    .errors(errors[1])
  );

  // shallower than one macro
  mem_ram_env #(
    .DEPTH(16),
    .WIDTH(300),
    .OPERATIONS(1000),
    .EXPECTED_KIND(3)
  ) u_env_16x300 (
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
