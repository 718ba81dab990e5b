# Unit tests of the memory and datapath leaf modules

TESTS += mem_ecc
mem_ecc_FILES := dv/unit/mem/mem_ecc.f
mem_ecc_TOP := tb_mem_ecc
mem_ecc_C :=
mem_ecc_SEEDS := 1 2 3

TESTS += mem_crc
mem_crc_FILES := dv/unit/mem/mem_crc.f
mem_crc_TOP := tb_mem_crc
mem_crc_C := dv/c/sur_dpi.c
mem_crc_SEEDS := 1 2 3

TESTS += mem_ram_flop
mem_ram_flop_FILES := dv/unit/mem/mem_ram_flop.f
mem_ram_flop_TOP := tb_mem_ram_flop
mem_ram_flop_C :=
mem_ram_flop_SEEDS := 1 2 3

TESTS += mem_ram_pins
mem_ram_pins_FILES := dv/unit/mem/mem_ram_pins.f
mem_ram_pins_TOP := tb_mem_ram_pins
mem_ram_pins_C :=
mem_ram_pins_SEEDS := 1 2 3

TESTS += mem_ram_tiled
mem_ram_tiled_FILES := dv/unit/mem/mem_ram_tiled.f
mem_ram_tiled_TOP := tb_mem_ram_tiled
mem_ram_tiled_C :=
mem_ram_tiled_SEEDS := 1 2 3

TESTS += mem_ram_odd
mem_ram_odd_FILES := dv/unit/mem/mem_ram_odd.f
mem_ram_odd_TOP := tb_mem_ram_odd
mem_ram_odd_C :=
mem_ram_odd_SEEDS := 1 2 3

TESTS += mem_ram_kinds
mem_ram_kinds_FILES := dv/unit/mem/mem_ram_kinds.f
mem_ram_kinds_TOP := tb_mem_ram_kinds
mem_ram_kinds_C :=
mem_ram_kinds_SEEDS := 1 2 3

TESTS += mem_fifo_flop
mem_fifo_flop_FILES := dv/unit/mem/mem_fifo_flop.f
mem_fifo_flop_TOP := tb_mem_fifo_flop
mem_fifo_flop_C :=
mem_fifo_flop_SEEDS := 1 2 3

TESTS += mem_fifo_regfile
mem_fifo_regfile_FILES := dv/unit/mem/mem_fifo_regfile.f
mem_fifo_regfile_TOP := tb_mem_fifo_regfile
mem_fifo_regfile_C :=
mem_fifo_regfile_SEEDS := 1 2 3

TESTS += mem_rec_scrub
mem_rec_scrub_FILES := dv/unit/mem/mem_rec_scrub.f
mem_rec_scrub_TOP := tb_mem_rec_scrub
mem_rec_scrub_C :=
mem_rec_scrub_SEEDS := 1 2 3
