+incdir+rtl/include
+incdir+dv/unit/mem
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
rtl/sur_wot_xid.v
dv/checkers/sur_tbl_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/xid/tb_sur_wot_xid.sv
