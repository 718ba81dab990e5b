+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_ram_sp.v
rtl/sur_rec_ram.v
rtl/sur_mul.v
rtl/sur_ecc_q.v
rtl/sur_lap_join.v
rtl/sur_arith.v
dv/checkers/sur_arith_chk.sv
dv/checkers/sur_rec_ram_chk.sv
dv/unit/arith/tb_sur_arith.sv
