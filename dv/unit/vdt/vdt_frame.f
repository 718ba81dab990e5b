+incdir+rtl/include
+incdir+dv/checkers
rtl/sur_crc32.v
rtl/sur_ing_residue.v
rtl/sur_hash.v
rtl/sur_ing.v
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
rtl/sur_evt.v
rtl/sur_vdt_cancel.v
rtl/sur_vdt.v
-f dv/models/models.f
dv/checkers/sur_ing_chk.sv
dv/checkers/sur_evt_chk.sv
dv/checkers/sur_vdt_chk.sv
dv/checkers/sur_fifo_chk.sv
dv/unit/vdt/tb_sur_frame.sv
