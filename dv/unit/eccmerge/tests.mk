# sur_ecc_merge unit tests

TESTS += eccmerge_all_sources
eccmerge_all_sources_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_all_sources_TOP := tb_sur_ecc_merge
eccmerge_all_sources_C :=
eccmerge_all_sources_ARGS := +scenario=all_sources
eccmerge_all_sources_SEEDS := 1

TESTS += eccmerge_full
eccmerge_full_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_full_TOP := tb_sur_ecc_merge
eccmerge_full_C :=
eccmerge_full_ARGS := +scenario=full
eccmerge_full_SEEDS := 1

TESTS += eccmerge_stall
eccmerge_stall_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_stall_TOP := tb_sur_ecc_merge
eccmerge_stall_C :=
eccmerge_stall_ARGS := +scenario=stall
eccmerge_stall_SEEDS := 1

TESTS += eccmerge_scrub
eccmerge_scrub_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_scrub_TOP := tb_sur_ecc_merge
eccmerge_scrub_C :=
eccmerge_scrub_ARGS := +scenario=scrub
eccmerge_scrub_SEEDS := 1

TESTS += eccmerge_lost
eccmerge_lost_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_lost_TOP := tb_sur_ecc_merge
eccmerge_lost_C :=
eccmerge_lost_ARGS := +scenario=lost
eccmerge_lost_SEEDS := 1

TESTS += eccmerge_random
eccmerge_random_FILES := dv/unit/eccmerge/eccmerge.f
eccmerge_random_TOP := tb_sur_ecc_merge
eccmerge_random_C :=
eccmerge_random_ARGS := +scenario=random
eccmerge_random_SEEDS := 1 2 3
