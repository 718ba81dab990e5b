// Join of scrub laps: one pulse once every input has pulsed since the last one
module sur_lap_join (
  clk,
  rst_n,
  lap_in,
  all_seen,
  lap_out
);

  parameter WIDTH = 2;

  input clk;
  input rst_n;
  input [WIDTH-1:0] lap_in;
  // the last missing lap comes in this cycle
  output all_seen;
  output lap_out;

  reg  [WIDTH-1:0] seen;
  reg              lap_q;

  wire [WIDTH-1:0] seen_next;

  assign seen_next = seen | lap_in;
  assign all_seen  = &seen_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen  <= {WIDTH{1'b0}};
      lap_q <= 1'b0;
    end else begin
      seen  <= all_seen ? {WIDTH{1'b0}} : seen_next;
      lap_q <= all_seen;
    end
  end

  assign lap_out = lap_q;

endmodule
