// Classes of the top-level testbench
package sur_tb_pkg;

`include "sur_defs.vh"
`include "sur_regs.vh"
`include "sur_tb_types.svh"
`include "sur_tb_thr_model.svh"
`include "sur_tb_model.svh"
`include "sur_tb_cover.svh"
`include "sur_tb_scoreboard.svh"
`include "sur_tb_agents.svh"
`include "sur_tb_exch.svh"
`include "sur_tb_env.svh"
`include "sur_tb_exch_check.svh"
`include "sur_tb_tests.svh"
`include "sur_tb_tests_wash.svh"
`include "sur_tb_tests_thr.svh"
`include "sur_tb_tests_scrub.svh"
`include "sur_tb_tests_recov.svh"
`include "sur_tb_tests_reuse.svh"
`include "sur_tb_tests_axil.svh"
`include "sur_tb_tests_long.svh"
`include "sur_tb_tests_locate.svh"
`include "sur_tb_tests_cover.svh"
`include "sur_tb_tests_wash_rules.svh"
`include "sur_tb_tests_fill.svh"
`include "sur_tb_tests_dense.svh"

endpackage
