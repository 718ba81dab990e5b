// Fails a test whose progress count stops moving or that runs too long
module mem_watchdog #(
  parameter int STALL_CYCLES = 20000,
  parameter int MAX_CYCLES = 5000000
) (
  input logic clk,
  input int progress
);

  int last_progress;
  int stalled;
  int cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (progress != last_progress) begin
      last_progress <= progress;
      stalled <= 0;
    end else begin
      stalled <= stalled + 1;
    end
    if (stalled >= STALL_CYCLES)
      $fatal(1, "watchdog: no progress for %0d cycles", STALL_CYCLES);
    if (cycles >= MAX_CYCLES)
      $fatal(1, "watchdog: still running after %0d cycles", MAX_CYCLES);
  end

endmodule
