+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/unit/mem
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
rtl/sur_mul.v
rtl/sur_exp_acc.v
rtl/sur_exp_pos.v
rtl/sur_ecc_q.v
rtl/sur_lap_join.v
rtl/sur_hash.v
rtl/sur_exp.v
dv/checkers/sur_tbl_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_exp_chk.sv
dv/unit/exp/tb_sur_exp.sv
