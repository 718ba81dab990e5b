+incdir+rtl/include
+incdir+dv/checkers
rtl/sur_crc32.v
rtl/sur_ing_residue.v
rtl/sur_hash.v
rtl/sur_ing.v
dv/checkers/sur_ing_chk.sv
dv/unit/ing/tb_sur_ing.sv
