// Stand-in for sur_ecc_q in the mutant proofs that shows each finding only with its push
module sur_ecc_q (
  clk,
  rst_n,
  push,
  push_data,
  scrub_push,
  scrub_data,
  scrub_hold,
  out_valid,
  out_data,
  stall,
  lost
);

  `include "sur_defs.vh"

  parameter SOURCES = 4;
  parameter SCRUBS = 1;
  parameter DEPTH = 32;
  parameter STALL_LEVEL = 4;
  parameter SCRUB_LEVEL = 2;

  input clk;
  input rst_n;
  input [SOURCES-1:0] push;
  input [SOURCES*SUR_ER_W-1:0] push_data;
  input [SCRUBS-1:0] scrub_push;
  input [SCRUBS*SUR_ER_W-1:0] scrub_data;
  output scrub_hold;
  output out_valid;
  output [SUR_ER_W-1:0] out_data;
  output stall;
  output lost;

  // The queue drops the data of a source that does not push, so we pass it on
  // as zero then and a stale data register does not show as a difference.
  wire [SOURCES*SUR_ER_W-1:0] push_seen;
  wire [SCRUBS*SUR_ER_W-1:0] scrub_seen;

  genvar g;
  generate
    for (g = 0; g < SOURCES; g = g + 1) begin : gen_push
      assign push_seen[g*SUR_ER_W+:SUR_ER_W] = push[g] ? push_data[g*SUR_ER_W+:SUR_ER_W] : {SUR_ER_W{1'b0}};
    end
    for (g = 0; g < SCRUBS; g = g + 1) begin : gen_scrub
      assign scrub_seen[g*SUR_ER_W+:SUR_ER_W] = scrub_push[g] ? scrub_data[g*SUR_ER_W+:SUR_ER_W] : {SUR_ER_W{1'b0}};
    end
  endgenerate

  report_pins #(
    .SOURCES(SOURCES),
    .SCRUBS(SCRUBS),
    .ENTRY_W(SUR_ER_W)
  ) u_pins (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_seen),
    .scrub_push(scrub_push),
    .scrub_data(scrub_seen),
    .scrub_hold(scrub_hold),
    .out_valid(out_valid),
    .out_data(out_data),
    .stall(stall),
    .lost(lost)
  );

endmodule
