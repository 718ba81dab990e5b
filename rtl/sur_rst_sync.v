// Reset synchronizer: asynchronous assert, release after two clock edges
module sur_rst_sync (
  clk,
  rst_n,
  rst_n_sync
);

  input clk;
  input rst_n;
  output rst_n_sync;

  reg first_stage;
  // Bound checkers sample the synchronized reset in their disable iff
  // clauses, which Verilator reports as a synchronous use of this flop.
  /* verilator lint_off SYNCASYNCNET */
  reg second_stage;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_stage  <= 1'b0;
      second_stage <= 1'b0;
    end else begin
      first_stage  <= 1'b1;
      second_stage <= first_stage;
    end
  end

  assign rst_n_sync = second_stage;

endmodule
