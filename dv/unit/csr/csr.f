+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_csr_axil.v
rtl/sur_csr_ecc.v
rtl/sur_csr_cmd.v
rtl/sur_csr_count.v
rtl/sur_lap_join.v
rtl/sur_csr.v
dv/checkers/sur_csr_chk.sv
dv/unit/csr/tb_sur_csr.sv
