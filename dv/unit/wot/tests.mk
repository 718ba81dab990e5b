# sur_wot unit tests

TESTS += wot_cancel_distance
wot_cancel_distance_FILES := dv/unit/wot/wot.f
wot_cancel_distance_TOP := tb_sur_wot
wot_cancel_distance_C :=
wot_cancel_distance_ARGS := +scenario=cancel_distance
wot_cancel_distance_SEEDS := 1

TESTS += wot_duplicate_distance
wot_duplicate_distance_FILES := dv/unit/wot/wot.f
wot_duplicate_distance_TOP := tb_sur_wot
wot_duplicate_distance_C :=
wot_duplicate_distance_ARGS := +scenario=duplicate_distance
wot_duplicate_distance_SEEDS := 1

TESTS += wot_replacement_target
wot_replacement_target_FILES := dv/unit/wot/wot.f
wot_replacement_target_TOP := tb_sur_wot
wot_replacement_target_C :=
wot_replacement_target_ARGS := +scenario=replacement_target
wot_replacement_target_SEEDS := 1

TESTS += wot_bucket_pair
wot_bucket_pair_FILES := dv/unit/wot/wot.f
wot_bucket_pair_TOP := tb_sur_wot
wot_bucket_pair_C :=
wot_bucket_pair_ARGS := +scenario=bucket_pair
wot_bucket_pair_SEEDS := 1

TESTS += wot_index_full
wot_index_full_FILES := dv/unit/wot/wot.f
wot_index_full_TOP := tb_sur_wot
wot_index_full_C :=
wot_index_full_ARGS := +scenario=index_full
wot_index_full_SEEDS := 1

TESTS += wot_orders_full
wot_orders_full_FILES := dv/unit/wot/wot.f
wot_orders_full_TOP := tb_sur_wot
wot_orders_full_C :=
wot_orders_full_ARGS := +scenario=orders_full
wot_orders_full_SEEDS := 1

TESTS += wot_ecc
wot_ecc_FILES := dv/unit/wot/wot.f
wot_ecc_TOP := tb_sur_wot
wot_ecc_C :=
wot_ecc_ARGS := +scenario=ecc
wot_ecc_SEEDS := 1

TESTS += wot_event_distance
wot_event_distance_FILES := dv/unit/wot/wot.f
wot_event_distance_TOP := tb_sur_wot
wot_event_distance_C :=
wot_event_distance_ARGS := +scenario=event_distance
wot_event_distance_SEEDS := 1

TESTS += wot_random
wot_random_FILES := dv/unit/wot/wot.f
wot_random_TOP := tb_sur_wot
wot_random_C :=
wot_random_ARGS := +scenario=random
wot_random_SEEDS := 1 2 3

TESTS += wot_random_dense
wot_random_dense_FILES := dv/unit/wot/wot_dense.f
wot_random_dense_TOP := tb_sur_wot
wot_random_dense_C :=
wot_random_dense_ARGS := +scenario=random
wot_random_dense_SEEDS := 1 2

TESTS += wot_random_wide
wot_random_wide_FILES := dv/unit/wot/wot_wide.f
wot_random_wide_TOP := tb_sur_wot
wot_random_wide_C :=
wot_random_wide_ARGS := +scenario=random
wot_random_wide_SEEDS := 1 2

TESTS += wot_ecc_burst
wot_ecc_burst_FILES := dv/unit/wot/wot.f
wot_ecc_burst_TOP := tb_sur_wot
wot_ecc_burst_C :=
wot_ecc_burst_ARGS := +scenario=ecc_burst
wot_ecc_burst_SEEDS := 1

TESTS += wot_retire
wot_retire_FILES := dv/unit/wot/wot.f
wot_retire_TOP := tb_sur_wot
wot_retire_C :=
wot_retire_ARGS := +scenario=retire
wot_retire_SEEDS := 1

TESTS += wot_index_clear
wot_index_clear_FILES := dv/unit/wot/wot.f
wot_index_clear_TOP := tb_sur_wot
wot_index_clear_C :=
wot_index_clear_ARGS := +scenario=index_clear
wot_index_clear_SEEDS := 1

# table writes and the scrub among the random mix
TESTS += wot_random_writes
wot_random_writes_FILES := dv/unit/wot/wot.f
wot_random_writes_TOP := tb_sur_wot
wot_random_writes_C :=
wot_random_writes_ARGS := +scenario=random +table_writes
wot_random_writes_SEEDS := 1 2 3

TESTS += wot_random_writes_dense
wot_random_writes_dense_FILES := dv/unit/wot/wot_dense.f
wot_random_writes_dense_TOP := tb_sur_wot
wot_random_writes_dense_C :=
wot_random_writes_dense_ARGS := +scenario=random +table_writes +scrub
wot_random_writes_dense_SEEDS := 1 2

TESTS += wot_scrub
wot_scrub_FILES := dv/unit/wot/wot.f
wot_scrub_TOP := tb_sur_wot
wot_scrub_C :=
wot_scrub_ARGS := +scenario=scrub
wot_scrub_SEEDS := 1

TESTS += wot_short_sale
wot_short_sale_FILES := dv/unit/wot/wot.f
wot_short_sale_TOP := tb_sur_wot
wot_short_sale_C :=
wot_short_sale_ARGS := +scenario=short_sale
wot_short_sale_SEEDS := 1

TESTS += wot_cancel_reject
wot_cancel_reject_FILES := dv/unit/wot/wot.f
wot_cancel_reject_TOP := tb_sur_wot
wot_cancel_reject_C :=
wot_cancel_reject_ARGS := +scenario=cancel_reject
wot_cancel_reject_SEEDS := 1

# ORDER reads of FREE records after a close and a retire
TESTS += wot_free_read
wot_free_read_FILES := dv/unit/wot/wot.f
wot_free_read_TOP := tb_sur_wot
wot_free_read_C :=
wot_free_read_ARGS := +scenario=free_read
wot_free_read_SEEDS := 1
