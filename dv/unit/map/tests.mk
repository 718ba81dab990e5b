TESTS += map_directed
map_directed_FILES := dv/unit/map/map.f
map_directed_TOP := tb_sur_map
map_directed_C :=
map_directed_ARGS := +scenario=directed
map_directed_SEEDS := 1

TESTS += map_random
map_random_FILES := dv/unit/map/map.f
map_random_TOP := tb_sur_map
map_random_C :=
map_random_ARGS := +scenario=random +operations=40000
map_random_SEEDS := 1 2

TESTS += map_random_start
map_random_start_FILES := dv/unit/map/map.f
map_random_start_TOP := tb_sur_map
map_random_start_C :=
map_random_start_ARGS := +scenario=random +operations=5000
map_random_start_SEEDS := 1
map_random_start_RANDOM_START := sur_map

TESTS += map_rec_ram
map_rec_ram_FILES := dv/unit/map/rec_ram.f
map_rec_ram_TOP := tb_sur_rec_ram
map_rec_ram_C :=
map_rec_ram_ARGS :=
map_rec_ram_SEEDS := 1

TESTS += map_report_burst
map_report_burst_FILES := dv/unit/map/map.f
map_report_burst_TOP := tb_sur_map
map_report_burst_C :=
map_report_burst_ARGS := +scenario=report_burst +operations=200
map_report_burst_SEEDS := 1 2

TESTS += map_scrub
map_scrub_FILES := dv/unit/map/map.f
map_scrub_TOP := tb_sur_map
map_scrub_C :=
map_scrub_ARGS := +scenario=scrub +operations=200
map_scrub_SEEDS := 1 2
