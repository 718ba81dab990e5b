# sur_wot_xid unit tests

TESTS += xid_consecutive
xid_consecutive_FILES := dv/unit/xid/xid.f
xid_consecutive_TOP := tb_sur_wot_xid
xid_consecutive_C :=
xid_consecutive_ARGS := +scenario=consecutive +count=600
xid_consecutive_SEEDS := 1

TESTS += xid_evict
xid_evict_FILES := dv/unit/xid/xid.f
xid_evict_TOP := tb_sur_wot_xid
xid_evict_C :=
xid_evict_ARGS := +scenario=evict +count=300
xid_evict_SEEDS := 1

TESTS += xid_random
xid_random_FILES := dv/unit/xid/xid.f
xid_random_TOP := tb_sur_wot_xid
xid_random_C :=
xid_random_ARGS := +scenario=random +count=20000
xid_random_SEEDS := 1 2 3

TESTS += xid_ecc
xid_ecc_FILES := dv/unit/xid/xid.f
xid_ecc_TOP := tb_sur_wot_xid
xid_ecc_C :=
xid_ecc_ARGS := +scenario=ecc +count=40
xid_ecc_SEEDS := 1

TESTS += xid_reset
xid_reset_FILES := dv/unit/xid/xid.f
xid_reset_TOP := tb_sur_wot_xid
xid_reset_C :=
xid_reset_ARGS := +scenario=reset +count=4
xid_reset_SEEDS := 1

# full-size filter
TESTS += xid_full_size
xid_full_size_FILES := dv/unit/xid/xid_full.f
xid_full_size_TOP := tb_sur_wot_xid
xid_full_size_C :=
xid_full_size_ARGS := +scenario=spread +count=20000
xid_full_size_SEEDS := 1

TESTS += xid_full_ecc
xid_full_ecc_FILES := dv/unit/xid/xid_full.f
xid_full_ecc_TOP := tb_sur_wot_xid
xid_full_ecc_C :=
xid_full_ecc_ARGS := +scenario=ecc +count=30
xid_full_ecc_SEEDS := 1

TESTS += xid_ecc_replace
xid_ecc_replace_FILES := dv/unit/xid/xid.f
xid_ecc_replace_TOP := tb_sur_wot_xid
xid_ecc_replace_C :=
xid_ecc_replace_ARGS := +scenario=ecc_replace +count=30
xid_ecc_replace_SEEDS := 1

TESTS += xid_clear
xid_clear_FILES := dv/unit/xid/xid.f
xid_clear_TOP := tb_sur_wot_xid
xid_clear_C :=
xid_clear_ARGS := +scenario=clear +count=20000
xid_clear_SEEDS := 1 2

TESTS += xid_scrub
xid_scrub_FILES := dv/unit/xid/xid.f
xid_scrub_TOP := tb_sur_wot_xid
xid_scrub_C :=
xid_scrub_ARGS := +scenario=scrub +count=12
xid_scrub_SEEDS := 1 2

TESTS += xid_scrub_random
xid_scrub_random_FILES := dv/unit/xid/xid.f
xid_scrub_random_TOP := tb_sur_wot_xid
xid_scrub_random_C :=
xid_scrub_random_ARGS := +scenario=scrub_random +count=20000
xid_scrub_random_SEEDS := 1
