+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_ram_sp.v
rtl/sur_rec_ram.v
dv/unit/map/tb_sur_rec_ram.sv
