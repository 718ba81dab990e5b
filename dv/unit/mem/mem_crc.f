rtl/sur_crc32.v
dv/unit/mem/mem_watchdog.sv
dv/unit/mem/tb_mem_crc.sv
