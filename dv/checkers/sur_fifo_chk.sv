// Protocol checks bound into every sur_fifo
module sur_fifo_chk #(
  parameter int DEPTH = 16,
  parameter int CW = 5
) (
  input logic clk,
  input logic rst_n,
  input logic push,
  input logic pop,
  input logic empty,
  input logic full,
  input logic [CW-1:0] count
);

  // Pushing while full is illegal even in a cycle that also pops.
  push_while_full: assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
    else $error("%m: push while full");

  pop_while_empty: assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
    else $error("%m: pop while empty");

  controls_known: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
    else $error("%m: push or pop unknown");

  flags_match_count: assert property (@(posedge clk) disable iff (!rst_n)
    (empty == (count == 0)) && (full == (count == CW'(DEPTH))))
    else $error("%m: empty or full disagrees with count %0d", count);

  count_step: assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> count == CW'($past(count) + CW'($past(push)) - CW'($past(pop))))
    else $error("%m: count moved from %0d to %0d", $past(count), count);

endmodule

bind sur_fifo sur_fifo_chk #(
  .DEPTH(DEPTH),
  .CW(CW)
) u_sur_fifo_chk (
  .clk(clk),
  .rst_n(rst_n),
  .push(push),
  .pop(pop),
  .empty(empty),
  .full(full),
  .count(count)
);
