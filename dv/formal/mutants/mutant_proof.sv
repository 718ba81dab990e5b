// Miter of the original and the mutated module, started from reset
module mutant_proof (
  input logic clk,
  input logic rst_n
);

  logic trigger;
  logic started = 1'b0;

  miter u_miter (
    .in_clk(clk),
    .in_rst_n(rst_n),
    .trigger(trigger)
  );

  always_ff @(posedge clk)
    started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
    assert (!trigger);
  end

endmodule
