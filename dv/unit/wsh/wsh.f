+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/unit/wsh
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ram_1r1w.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_fifo.v
rtl/sur_ecc_q.v
rtl/sur_lap_join.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
rtl/sur_hash.v
-f rtl/sur_wsh.f
dv/checkers/sur_tbl_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_wsh_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/wsh/tb_sur_wsh.sv
