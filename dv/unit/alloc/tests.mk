# sur_wot_alloc and sur_wot_free unit tests

TESTS += alloc_order
alloc_order_FILES := dv/unit/alloc/alloc.f
alloc_order_TOP := tb_sur_wot_alloc
alloc_order_C :=
alloc_order_ARGS := +scenario=order +count=20000
alloc_order_SEEDS := 1 2

TESTS += alloc_order_walk
alloc_order_walk_FILES := dv/unit/alloc/alloc.f
alloc_order_walk_TOP := tb_sur_wot_alloc
alloc_order_walk_C :=
alloc_order_walk_ARGS := +scenario=order_walk +count=20000
alloc_order_walk_SEEDS := 1 2

TESTS += alloc_ecc
alloc_ecc_FILES := dv/unit/alloc/alloc.f
alloc_ecc_TOP := tb_sur_wot_alloc
alloc_ecc_C :=
alloc_ecc_ARGS := +scenario=ecc +count=40
alloc_ecc_SEEDS := 1 2

TESTS += alloc_walk
alloc_walk_FILES := dv/unit/alloc/alloc.f
alloc_walk_TOP := tb_sur_wot_alloc
alloc_walk_C :=
alloc_walk_ARGS := +scenario=walk +count=12
alloc_walk_SEEDS := 1 2

TESTS += alloc_rewrite
alloc_rewrite_FILES := dv/unit/alloc/alloc.f
alloc_rewrite_TOP := tb_sur_wot_alloc
alloc_rewrite_C :=
alloc_rewrite_ARGS := +scenario=rewrite +count=6
alloc_rewrite_SEEDS := 1

# a list depth that is not a power of two
TESTS += alloc_odd_ecc
alloc_odd_ecc_FILES := dv/unit/alloc/alloc_odd.f
alloc_odd_ecc_TOP := tb_sur_wot_alloc
alloc_odd_ecc_C :=
alloc_odd_ecc_ARGS := +scenario=ecc +count=30
alloc_odd_ecc_SEEDS := 1

TESTS += alloc_odd_walk
alloc_odd_walk_FILES := dv/unit/alloc/alloc_odd.f
alloc_odd_walk_TOP := tb_sur_wot_alloc
alloc_odd_walk_C :=
alloc_odd_walk_ARGS := +scenario=walk +count=8
alloc_odd_walk_SEEDS := 1

# full-size list on the tiled RAM
TESTS += alloc_full_ecc
alloc_full_ecc_FILES := dv/unit/alloc/alloc_full.f
alloc_full_ecc_TOP := tb_sur_wot_alloc
alloc_full_ecc_C :=
alloc_full_ecc_ARGS := +scenario=ecc +count=4
alloc_full_ecc_SEEDS := 1

TESTS += alloc_full_walk
alloc_full_walk_FILES := dv/unit/alloc/alloc_full.f
alloc_full_walk_TOP := tb_sur_wot_alloc
alloc_full_walk_C :=
alloc_full_walk_ARGS := +scenario=walk +count=1
alloc_full_walk_SEEDS := 1
