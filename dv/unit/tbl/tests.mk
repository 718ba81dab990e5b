# sur_tbl unit tests

TESTS += tbl_random
tbl_random_FILES := dv/unit/tbl/tbl.f
tbl_random_TOP := tb_sur_tbl
tbl_random_C :=
tbl_random_ARGS := +scenario=random
tbl_random_SEEDS := 1

TESTS += tbl_same_key
tbl_same_key_FILES := dv/unit/tbl/tbl.f
tbl_same_key_TOP := tb_sur_tbl
tbl_same_key_C :=
tbl_same_key_ARGS := +scenario=same_key
tbl_same_key_SEEDS := 1

TESTS += tbl_two_keys
tbl_two_keys_FILES := dv/unit/tbl/tbl.f
tbl_two_keys_TOP := tb_sur_tbl
tbl_two_keys_C :=
tbl_two_keys_ARGS := +scenario=two_keys
tbl_two_keys_SEEDS := 1

TESTS += tbl_aligned
tbl_aligned_FILES := dv/unit/tbl/tbl.f
tbl_aligned_TOP := tb_sur_tbl
tbl_aligned_C :=
tbl_aligned_ARGS := +scenario=aligned
tbl_aligned_SEEDS := 1

TESTS += tbl_scrub_race
tbl_scrub_race_FILES := dv/unit/tbl/tbl.f
tbl_scrub_race_TOP := tb_sur_tbl
tbl_scrub_race_C :=
tbl_scrub_race_ARGS := +scenario=scrub_race
tbl_scrub_race_SEEDS := 1

TESTS += tbl_ecc
tbl_ecc_FILES := dv/unit/tbl/tbl.f
tbl_ecc_TOP := tb_sur_tbl
tbl_ecc_C :=
tbl_ecc_ARGS := +scenario=ecc
tbl_ecc_SEEDS := 1

TESTS += tbl_init
tbl_init_FILES := dv/unit/tbl/tbl.f
tbl_init_TOP := tb_sur_tbl
tbl_init_C :=
tbl_init_ARGS := +scenario=init
tbl_init_SEEDS := 1

TESTS += tbl_reset
tbl_reset_FILES := dv/unit/tbl/tbl.f
tbl_reset_TOP := tb_sur_tbl
tbl_reset_C :=
tbl_reset_ARGS := +scenario=reset
tbl_reset_SEEDS := 1

TESTS += tbl_raw
tbl_raw_FILES := dv/unit/tbl/tbl.f
tbl_raw_TOP := tb_sur_tbl
tbl_raw_C :=
tbl_raw_ARGS := +scenario=raw
tbl_raw_SEEDS := 1

# full-size table, for the length of the init sweep
TESTS += tbl_init_full
tbl_init_full_FILES := dv/unit/tbl/tbl_full.f
tbl_init_full_TOP := tb_sur_tbl
tbl_init_full_C :=
tbl_init_full_ARGS := +scenario=init
tbl_init_full_SEEDS := 1

# 256-bit words, four ECC lanes
TESTS += tbl_random_wide
tbl_random_wide_FILES := dv/unit/tbl/tbl_wide.f
tbl_random_wide_TOP := tb_sur_tbl
tbl_random_wide_C :=
tbl_random_wide_ARGS := +scenario=random
tbl_random_wide_SEEDS := 1

TESTS += tbl_ecc_wide
tbl_ecc_wide_FILES := dv/unit/tbl/tbl_wide.f
tbl_ecc_wide_TOP := tb_sur_tbl
tbl_ecc_wide_C :=
tbl_ecc_wide_ARGS := +scenario=ecc
tbl_ecc_wide_SEEDS := 1

TESTS += tbl_scrub_walk
tbl_scrub_walk_FILES := dv/unit/tbl/tbl.f
tbl_scrub_walk_TOP := tb_sur_tbl
tbl_scrub_walk_C :=
tbl_scrub_walk_ARGS := +scenario=scrub_walk
tbl_scrub_walk_SEEDS := 1 2

# SCRUB_ALONE, with the walk inputs it ignores driven against it
TESTS += tbl_random_alone
tbl_random_alone_FILES := dv/unit/tbl/tbl_alone.f
tbl_random_alone_TOP := tb_sur_tbl
tbl_random_alone_C :=
tbl_random_alone_ARGS := +scenario=random
tbl_random_alone_SEEDS := 1

TESTS += tbl_scrub_race_alone
tbl_scrub_race_alone_FILES := dv/unit/tbl/tbl_alone.f
tbl_scrub_race_alone_TOP := tb_sur_tbl
tbl_scrub_race_alone_C :=
tbl_scrub_race_alone_ARGS := +scenario=scrub_race
tbl_scrub_race_alone_SEEDS := 1

TESTS += tbl_ecc_alone
tbl_ecc_alone_FILES := dv/unit/tbl/tbl_alone.f
tbl_ecc_alone_TOP := tb_sur_tbl
tbl_ecc_alone_C :=
tbl_ecc_alone_ARGS := +scenario=ecc
tbl_ecc_alone_SEEDS := 1

TESTS += tbl_scrub_walk_alone
tbl_scrub_walk_alone_FILES := dv/unit/tbl/tbl_alone.f
tbl_scrub_walk_alone_TOP := tb_sur_tbl
tbl_scrub_walk_alone_C :=
tbl_scrub_walk_alone_ARGS := +scenario=scrub_walk
tbl_scrub_walk_alone_SEEDS := 1
