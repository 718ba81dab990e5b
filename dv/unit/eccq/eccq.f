+incdir+rtl/include
rtl/sur_ecc_q.v
dv/checkers/sur_ecc_q_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/eccq/eccq_env.sv
dv/unit/eccq/tb_sur_ecc_q.sv
