+incdir+rtl/include
+incdir+dv/unit/mem
+incdir+dv/tb
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
-f rtl/sur_thr.f
dv/checkers/sur_tbl_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_thr_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/thr/thr_cross_pkg.sv
dv/unit/thr/tb_sur_thr.sv
