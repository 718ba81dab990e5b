+incdir+rtl/include
-f dv/models/models.f
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
rtl/sur_evt.v
dv/checkers/sur_fifo_chk.sv
dv/checkers/sur_evt_chk.sv
dv/unit/evt/tb_sur_evt.sv
