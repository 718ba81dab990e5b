// Checks of the reset release and the init sweep bound into sur_top
module sur_top_init_chk (
  input logic clk,
  input logic rst_n,
  input logic rst_n_sync,
  input logic s_ord_tready,
  input logic s_evt_tready,
  input logic [5:0] init_done
);

  // the synchronizer holds the internal reset for two edges after rst_n rises
  a_sync_two:   assert property (@(posedge clk) $rose(rst_n) |-> !rst_n_sync ##1 !rst_n_sync);

  // no stream port is ready before every table has swept
  a_sweep_all:  assert property (@(posedge clk) disable iff (!rst_n_sync)
                                 s_ord_tready || s_evt_tready |-> &init_done);

endmodule

bind sur_top sur_top_init_chk u_sur_top_init_chk (
  .clk(clk),
  .rst_n(rst_n),
  .rst_n_sync(rst_n_sync),
  .s_ord_tready(s_ord_tready),
  .s_evt_tready(s_evt_tready),
  .init_done({map_init_done, ari_init_done, wot_init_done, exp_init_done, wsh_init_done, thr_init_done})
);
