+incdir+rtl/include
rtl/sur_mul.v
dv/unit/arith/tb_sur_mul.sv
