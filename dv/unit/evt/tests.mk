# sur_evt unit tests

TESTS += evt_garbage
evt_garbage_FILES := dv/unit/evt/evt.f
evt_garbage_TOP := tb_sur_evt
evt_garbage_C :=
evt_garbage_ARGS := +scenario=garbage
evt_garbage_SEEDS := 1

TESTS += evt_pairs
evt_pairs_FILES := dv/unit/evt/evt.f
evt_pairs_TOP := tb_sur_evt
evt_pairs_C :=
evt_pairs_ARGS := +scenario=pairs
evt_pairs_SEEDS := 1

TESTS += evt_order_read
evt_order_read_FILES := dv/unit/evt/evt.f
evt_order_read_TOP := tb_sur_evt
evt_order_read_C :=
evt_order_read_ARGS := +scenario=order_read
evt_order_read_SEEDS := 1

TESTS += evt_watermark
evt_watermark_FILES := dv/unit/evt/evt.f
evt_watermark_TOP := tb_sur_evt
evt_watermark_C :=
evt_watermark_ARGS := +scenario=watermark
evt_watermark_SEEDS := 1

TESTS += evt_reset
evt_reset_FILES := dv/unit/evt/evt.f
evt_reset_TOP := tb_sur_evt
evt_reset_C :=
evt_reset_ARGS := +scenario=reset
evt_reset_SEEDS := 1 2

TESTS += evt_random
evt_random_FILES := dv/unit/evt/evt.f
evt_random_TOP := tb_sur_evt
evt_random_C :=
evt_random_ARGS := +scenario=random +count=20000
evt_random_SEEDS := 1 2
