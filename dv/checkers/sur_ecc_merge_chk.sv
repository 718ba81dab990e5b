// Assertions of the per-source ECC report FIFOs and their drain
module sur_ecc_merge_chk #(
  parameter int SOURCES = 4,
  parameter int FIRST = 4
) (
  input logic               clk,
  input logic               rst_n,
  input logic [SOURCES-1:0] ready,
  input logic [SOURCES-1:0] grant,
  input logic [SOURCES-1:0] err_valid,
  input logic [SOURCES-1:0] full,
  input logic [SOURCES-1:0] source_stall,
  input logic [SOURCES-1:0] source_hold,
  input logic               out_valid,
  input logic               stall,
  input logic               scrub_hold,
  input logic               lost
);

  wire first_ready = (FIRST < SOURCES) && ready[FIRST % SOURCES];

  // drain: one report a cycle from a FIFO that holds one
  p_one_grant: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(grant));

  p_grant_ready: assert property (@(posedge clk) disable iff (!rst_n)
    (grant & ~ready) == '0);

  p_work_conserving: assert property (@(posedge clk) disable iff (!rst_n)
    (ready != '0) |-> (grant != '0));

  p_out_valid: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> out_valid == $past(grant != '0));

  p_first_served: assert property (@(posedge clk) disable iff (!rst_n)
    first_ready |-> grant[FIRST % SOURCES]);

  // a waiting source is served within one round while the first one is idle
  generate
    for (genvar g = 0; g < SOURCES; g++) begin : gen_source
      if (g != FIRST) begin : gen_round
        p_round: assert property (@(posedge clk) disable iff (!rst_n)
          ready[g] && !first_ready |-> ##[0:SOURCES-1] (grant[g] || first_ready));
      end
    end
  endgenerate

  // marks and the lost flag from the cycle before
  p_stall: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> stall == $past(source_stall != '0));

  p_hold: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> scrub_hold == $past(source_hold != '0));

  p_lost: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> lost == $past((err_valid & full) != '0));

  p_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({grant, out_valid, stall, scrub_hold, lost}));

endmodule

bind sur_ecc_merge sur_ecc_merge_chk #(
  .SOURCES(SOURCES),
  .FIRST(FIRST)
) u_sur_ecc_merge_chk (
  .clk(clk),
  .rst_n(rst_n),
  .ready(ready),
  .grant(grant),
  .err_valid(err_valid),
  .full(full),
  .source_stall(source_stall),
  .source_hold(source_hold),
  .out_valid(out_valid),
  .stall(stall),
  .scrub_hold(scrub_hold),
  .lost(lost)
);
