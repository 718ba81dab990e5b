# sur_wot unit tests under execution reports

TESTS += wotevt_lifecycle
wotevt_lifecycle_FILES := dv/unit/wotevt/wotevt.f
wotevt_lifecycle_TOP := tb_sur_wot_evt
wotevt_lifecycle_C :=
wotevt_lifecycle_ARGS := +scenario=lifecycle +count=1
wotevt_lifecycle_SEEDS := 1

TESTS += wotevt_priority
wotevt_priority_FILES := dv/unit/wotevt/wotevt.f
wotevt_priority_TOP := tb_sur_wot_evt
wotevt_priority_C :=
wotevt_priority_ARGS := +scenario=priority +count=60
wotevt_priority_SEEDS := 1 2

TESTS += wotevt_duplicates
wotevt_duplicates_FILES := dv/unit/wotevt/wotevt.f
wotevt_duplicates_TOP := tb_sur_wot_evt
wotevt_duplicates_C :=
wotevt_duplicates_ARGS := +scenario=duplicates +count=40
wotevt_duplicates_SEEDS := 1

TESTS += wotevt_replace
wotevt_replace_FILES := dv/unit/wotevt/wotevt.f
wotevt_replace_TOP := tb_sur_wot_evt
wotevt_replace_C :=
wotevt_replace_ARGS := +scenario=replace +count=32
wotevt_replace_SEEDS := 1

TESTS += wotevt_fill_replace
wotevt_fill_replace_FILES := dv/unit/wotevt/wotevt.f
wotevt_fill_replace_TOP := tb_sur_wot_evt
wotevt_fill_replace_C :=
wotevt_fill_replace_ARGS := +scenario=fill_replace +count=16
wotevt_fill_replace_SEEDS := 1

TESTS += wotevt_consecutive
wotevt_consecutive_FILES := dv/unit/wotevt/wotevt.f
wotevt_consecutive_TOP := tb_sur_wot_evt
wotevt_consecutive_C :=
wotevt_consecutive_ARGS := +scenario=consecutive +count=30
wotevt_consecutive_SEEDS := 1

TESTS += wotevt_recycle
wotevt_recycle_FILES := dv/unit/wotevt/wotevt.f
wotevt_recycle_TOP := tb_sur_wot_evt
wotevt_recycle_C :=
wotevt_recycle_ARGS := +scenario=recycle +count=12
wotevt_recycle_SEEDS := 1

TESTS += wotevt_random
wotevt_random_FILES := dv/unit/wotevt/wotevt.f
wotevt_random_TOP := tb_sur_wot_evt
wotevt_random_C :=
wotevt_random_ARGS := +scenario=random +count=2000
wotevt_random_SEEDS := 1 2

TESTS += wotevt_event_order
wotevt_event_order_FILES := dv/unit/wotevt/wotevt.f
wotevt_event_order_TOP := tb_sur_wot_evt
wotevt_event_order_C :=
wotevt_event_order_ARGS := +scenario=event_order +count=72
wotevt_event_order_SEEDS := 1

TESTS += wotevt_cancel_events_order
wotevt_cancel_events_order_FILES := dv/unit/wotevt/wotevt.f
wotevt_cancel_events_order_TOP := tb_sur_wot_evt
wotevt_cancel_events_order_C :=
wotevt_cancel_events_order_ARGS := +scenario=cancel_events_order +count=32
wotevt_cancel_events_order_SEEDS := 1

TESTS += wotevt_example
wotevt_example_FILES := dv/unit/wotevt/wotevt.f
wotevt_example_TOP := tb_sur_wot_evt
wotevt_example_C :=
wotevt_example_ARGS := +scenario=example +count=3
wotevt_example_SEEDS := 1

# operations that another unit keeps from committing
TESTS += wotevt_random_veto
wotevt_random_veto_FILES := dv/unit/wotevt/wotevt.f
wotevt_random_veto_TOP := tb_sur_wot_evt
wotevt_random_veto_C :=
wotevt_random_veto_ARGS := +scenario=random +count=2000 +veto=15
wotevt_random_veto_SEEDS := 1 2

TESTS += wotevt_consecutive_veto
wotevt_consecutive_veto_FILES := dv/unit/wotevt/wotevt.f
wotevt_consecutive_veto_TOP := tb_sur_wot_evt
wotevt_consecutive_veto_C :=
wotevt_consecutive_veto_ARGS := +scenario=consecutive +count=40 +veto=25
wotevt_consecutive_veto_SEEDS := 1

TESTS += wotevt_ecc
wotevt_ecc_FILES := dv/unit/wotevt/wotevt.f
wotevt_ecc_TOP := tb_sur_wot_evt
wotevt_ecc_C :=
wotevt_ecc_ARGS := +scenario=ecc +count=12
wotevt_ecc_SEEDS := 1

# a close after an INDEX clear, with the emptied way taken again
TESTS += wotevt_close_way
wotevt_close_way_FILES := dv/unit/wotevt/close_way.f
wotevt_close_way_TOP := tb_wotevt_close_way
wotevt_close_way_C :=
wotevt_close_way_ARGS := +scenario=close_way
wotevt_close_way_SEEDS := 1

TESTS += wotevt_restore_generation
wotevt_restore_generation_FILES := dv/unit/wotevt/close_way.f
wotevt_restore_generation_TOP := tb_wotevt_close_way
wotevt_restore_generation_C :=
wotevt_restore_generation_ARGS := +scenario=restore_generation
wotevt_restore_generation_SEEDS := 1
