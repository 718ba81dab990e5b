+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ram_sp.v
rtl/sur_ecc_enc.v
rtl/sur_ecc_dec.v
rtl/sur_tbl_wbuf.v
rtl/sur_tbl_scrub.v
rtl/sur_tbl.v
dv/checkers/sur_tbl_chk.sv
dv/unit/tbl/tbl_params_pkg.sv
dv/unit/tbl/tbl_if.sv
dv/unit/tbl/tbl_env_pkg.sv
dv/unit/tbl/tb_sur_tbl.sv
