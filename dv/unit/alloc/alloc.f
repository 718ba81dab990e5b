+incdir+rtl/include
+incdir+dv/unit/mem
-f dv/models/models.f
rtl/sur_ram_1r1w.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_wot_free.v
rtl/sur_wot_alloc.v
dv/checkers/sur_wot_free_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/alloc/tb_sur_wot_alloc.sv
