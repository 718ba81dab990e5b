// The throttle class of the top-level model, for the unit testbench to run beside the unit
package sur_thr_cross_pkg;

`include "sur_defs.vh"
`include "sur_tb_thr_model.svh"

endpackage
