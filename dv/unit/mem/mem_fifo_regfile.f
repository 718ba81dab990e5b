rtl/sur_rst_sync.v
rtl/sur_ram_1r1w.v
rtl/sur_fifo.v
-f dv/models/models.f
dv/checkers/sur_fifo_chk.sv
dv/unit/mem/mem_watchdog.sv
dv/unit/mem/mem_fifo_env.sv
dv/unit/mem/tb_mem_fifo_regfile.sv
