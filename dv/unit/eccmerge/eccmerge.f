+incdir+rtl/include
rtl/sur_fifo.v
rtl/sur_ecc_merge.v
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_ecc_merge_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/eccmerge/eccmerge_env.sv
dv/unit/eccmerge/tb_sur_ecc_merge.sv
