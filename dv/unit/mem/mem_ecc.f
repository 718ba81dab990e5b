+incdir+rtl/include
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
dv/checkers/sur_ecc_dec_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/mem/mem_ecc_env.sv
dv/unit/mem/tb_mem_ecc.sv
