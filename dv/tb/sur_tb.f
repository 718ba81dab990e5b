+incdir+rtl/include
+incdir+dv/checkers
+incdir+dv/tb
-f rtl/sur.f
-f dv/models/models.f
dv/checkers/sur_arith_chk.sv
dv/checkers/sur_csr_chk.sv
dv/checkers/sur_evt_chk.sv
dv/checkers/sur_exp_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_ecc_merge_chk.sv
dv/checkers/sur_ing_chk.sv
dv/checkers/sur_map_chk.sv
dv/checkers/sur_tbl_chk.sv
dv/checkers/sur_thr_chk.sv
dv/checkers/sur_vdt_chk.sv
dv/checkers/sur_wot_chk.sv
dv/checkers/sur_wot_free_chk.sv
dv/checkers/sur_rec_ram_chk.sv
dv/checkers/sur_wsh_chk.sv
dv/checkers/sur_top_chk.sv
dv/checkers/sur_ecc_q_chk.sv
dv/checkers/sur_top_init_chk.sv
dv/tb/sur_tb_if.sv
dv/tb/sur_tb_pkg.sv
dv/tb/tb_top.sv
