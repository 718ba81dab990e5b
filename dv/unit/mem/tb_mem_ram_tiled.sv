// sur_ram_sp on macros at 1024 x 300, with injection by absolute path through generate blocks
module tb_mem_ram_tiled;

  logic clk;
  logic done;
  int progress;
  int errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The RAM sits under a generate block, as it does inside the table units.
  for (genvar bank = 0; bank < 1; bank++) begin : banks
    mem_ram_env #(
      .DEPTH(1024),
      .WIDTH(300),
      .OPERATIONS(6000),
      .INJECTIONS(120),
      .EXPECTED_KIND(3)
    ) u_env (
      .clk(clk),
      .done(done),
      .progress(progress),
      .errors(errors)
    );
  end

  mem_watchdog u_watchdog (
    .clk(clk),
    .progress(progress)
  );

  initial begin
    wait (done === 1'b1);

    // Word 1023 sits in the last macro row and bit 299 in the last column.
    tb_mem_ram_tiled.banks[0].u_env.read_check(1023);
    tb_mem_ram_tiled.banks[0].u_env.cycle(1'b1, 1'b1, 1023, '0);
    tb_mem_ram_tiled.banks[0].u_env.dut.inject(1023, 299, 0);
    tb_mem_ram_tiled.banks[0].u_env.note_flip(1023, 299);
    tb_mem_ram_tiled.banks[0].u_env.note_flip(1023, 0);
    tb_mem_ram_tiled.banks[0].u_env.read_check(1023);
    if (tb_mem_ram_tiled.banks[0].u_env.rdata !== {1'b1, 298'd0, 1'b1})
      $fatal(1, "injection by absolute path gave %h", tb_mem_ram_tiled.banks[0].u_env.rdata);
    if (errors != 0)
      $fatal(1, "%0d mismatches", errors);

    $display("TEST PASSED");
    $finish;
  end

endmodule
