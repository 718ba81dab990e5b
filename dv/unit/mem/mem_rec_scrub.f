+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_ram_sp.v
rtl/sur_rec_ram.v
dv/checkers/sur_rec_ram_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/mem/mem_rec_scrub_env.sv
dv/unit/mem/tb_mem_rec_scrub.sv
