rtl/sur_ram_sp.v
-f dv/models/models.f
dv/unit/mem/mem_watchdog.sv
dv/unit/mem/mem_ram_env.sv
dv/unit/mem/tb_mem_ram_pins.sv
