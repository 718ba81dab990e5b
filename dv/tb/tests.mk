# Top-level tests of sur_top, one testbench selected by +test=NAME

# Table sizes of the CI runs, those of the layout build
REDUCED_SIZES := -GACCOUNTS=1024 -GGROUPS=256 -GLIMITS=256 -GSYMBOLS=1024 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=1024 -GWASH_SETS=256

TESTS += top_sanitizer
top_sanitizer_FILES := dv/tb/sur_tb.f
top_sanitizer_TOP := tb_top
top_sanitizer_C := dv/c/sur_dpi.c
top_sanitizer_ARGS := +test=sanitizer $(REDUCED_SIZES)
top_sanitizer_SEEDS := 1

TESTS += top_reasons
top_reasons_FILES := dv/tb/sur_tb.f
top_reasons_TOP := tb_top
top_reasons_C := dv/c/sur_dpi.c
top_reasons_ARGS := +test=reasons
top_reasons_SEEDS := 1

# reduced tables, so that buckets, sets and handles fill up
TESTS += top_full
top_full_FILES := dv/tb/sur_tb.f
top_full_TOP := tb_top
top_full_C := dv/c/sur_dpi.c
top_full_ARGS := +test=full -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_full_SEEDS := 1

TESTS += top_random
top_random_FILES := dv/tb/sur_tb.f
top_random_TOP := tb_top
top_random_C := dv/c/sur_dpi.c
top_random_ARGS := +test=random +orders=5000 $(REDUCED_SIZES)
top_random_SEEDS := 1

# random start state of every register of the gate; seed 7 is kept for the reset it showed
TESTS += top_random_start
top_random_start_FILES := dv/tb/sur_tb.f
top_random_start_TOP := tb_top
top_random_start_C := dv/c/sur_dpi.c
top_random_start_ARGS := +test=random_start $(REDUCED_SIZES)
top_random_start_SEEDS := 1 7
top_random_start_RANDOM_START := sur_top

TESTS += top_throughput
top_throughput_FILES := dv/tb/sur_tb.f
top_throughput_TOP := tb_top
top_throughput_C := dv/c/sur_dpi.c
top_throughput_ARGS := +test=throughput $(REDUCED_SIZES)
top_throughput_SEEDS := 1

TESTS += top_throughput_spread
top_throughput_spread_FILES := dv/tb/sur_tb.f
top_throughput_spread_TOP := tb_top
top_throughput_spread_C := dv/c/sur_dpi.c
top_throughput_spread_ARGS := +test=throughput_spread $(REDUCED_SIZES)
top_throughput_spread_SEEDS := 1

TESTS += top_review
top_review_FILES := dv/tb/sur_tb.f
top_review_TOP := tb_top
top_review_C := dv/c/sur_dpi.c
top_review_ARGS := +test=review $(REDUCED_SIZES)
top_review_SEEDS := 1

TESTS += top_limit_inflight
top_limit_inflight_FILES := dv/tb/sur_tb.f
top_limit_inflight_TOP := tb_top
top_limit_inflight_C := dv/c/sur_dpi.c
top_limit_inflight_ARGS := +test=limit_inflight $(REDUCED_SIZES)
top_limit_inflight_SEEDS := 1

TESTS += top_reset
top_reset_FILES := dv/tb/sur_tb.f
top_reset_TOP := tb_top
top_reset_C := dv/c/sur_dpi.c
top_reset_ARGS := +test=reset $(REDUCED_SIZES)
top_reset_SEEDS := 1

# fewer accounts than symbols, so that MAP ends its sweep well before ARITH
TESTS += top_reset_sweep
top_reset_sweep_FILES := dv/tb/sur_tb.f
top_reset_sweep_TOP := tb_top
top_reset_sweep_C := dv/c/sur_dpi.c
top_reset_sweep_ARGS := +test=reset -GACCOUNTS=128 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=1024 -GORDERS=256 -GINDEX_SETS=64 -GPOS_SETS=64 -GWASH_SETS=32
top_reset_sweep_SEEDS := 1

TESTS += top_event_port
top_event_port_FILES := dv/tb/sur_tb.f
top_event_port_TOP := tb_top
top_event_port_C := dv/c/sur_dpi.c
top_event_port_ARGS := +test=event_port $(REDUCED_SIZES)
top_event_port_SEEDS := 1

TESTS += top_ecc
top_ecc_FILES := dv/tb/sur_tb.f
top_ecc_TOP := tb_top
top_ecc_C := dv/c/sur_dpi.c
top_ecc_ARGS := +test=ecc $(REDUCED_SIZES)
top_ecc_SEEDS := 1

# Short sales and locates
TESTS += top_locate_limits
top_locate_limits_FILES := dv/tb/sur_tb.f
top_locate_limits_TOP := tb_top
top_locate_limits_C := dv/c/sur_dpi.c
top_locate_limits_ARGS := +test=locate_limits $(REDUCED_SIZES)
top_locate_limits_SEEDS := 1

TESTS += top_locate_wash
top_locate_wash_FILES := dv/tb/sur_tb.f
top_locate_wash_TOP := tb_top
top_locate_wash_C := dv/c/sur_dpi.c
top_locate_wash_ARGS := +test=locate_wash $(REDUCED_SIZES)
top_locate_wash_SEEDS := 1

TESTS += top_locate_slots
top_locate_slots_FILES := dv/tb/sur_tb.f
top_locate_slots_TOP := tb_top
top_locate_slots_C := dv/c/sur_dpi.c
top_locate_slots_ARGS := +test=locate_slots $(REDUCED_SIZES)
top_locate_slots_SEEDS := 1

# 16 position sets, so that nine pairs can share both candidate sets
TESTS += top_locate_cmd
top_locate_cmd_FILES := dv/tb/sur_tb.f
top_locate_cmd_TOP := tb_top
top_locate_cmd_C := dv/c/sur_dpi.c
top_locate_cmd_ARGS := +test=locate_cmd -GACCOUNTS=1024 -GGROUPS=256 -GLIMITS=256 -GSYMBOLS=1024 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=16 -GWASH_SETS=256
top_locate_cmd_SEEDS := 1

TESTS += top_locate_ecc
top_locate_ecc_FILES := dv/tb/sur_tb.f
top_locate_ecc_TOP := tb_top
top_locate_ecc_C := dv/c/sur_dpi.c
top_locate_ecc_ARGS := +test=locate_ecc $(REDUCED_SIZES)
top_locate_ecc_SEEDS := 1

# every bit of the locate and open short
REGRESS_TESTS += top_locate_ecc_all
top_locate_ecc_all_FILES := dv/tb/sur_tb.f
top_locate_ecc_all_TOP := tb_top
top_locate_ecc_all_C := dv/c/sur_dpi.c
top_locate_ecc_all_ARGS := +test=locate_ecc +all_bits $(REDUCED_SIZES)
top_locate_ecc_all_SEEDS := 1

# The target run: 100,000 packets, 5% corrupted, with an event in every free slot and the scrub
# finding the errors planted under traffic
REGRESS_TESTS += top_long
top_long_FILES := dv/tb/sur_tb.f
top_long_TOP := tb_top
top_long_C := dv/c/sur_dpi.c
top_long_ARGS := +test=long +orders=100000 +max_cycles=4000000
top_long_SEEDS := 1
top_long_TIMEOUT := 3600

# B1: every handle taken by random IDs, accounts and symbols at full size, then one order more
REGRESS_TESTS += top_place_orders
top_place_orders_FILES := dv/tb/sur_tb.f
top_place_orders_TOP := tb_top
top_place_orders_C := dv/c/sur_dpi.c
top_place_orders_ARGS := +test=place_orders
top_place_orders_SEEDS := 1
top_place_orders_TIMEOUT := 2400

# Wash matching

TESTS += top_wash_side
top_wash_side_FILES := dv/tb/sur_tb.f
top_wash_side_TOP := tb_top
top_wash_side_C := dv/c/sur_dpi.c
top_wash_side_ARGS := +test=wash_side $(REDUCED_SIZES)
top_wash_side_SEEDS := 1

TESTS += top_wash_set_full
top_wash_set_full_FILES := dv/tb/sur_tb.f
top_wash_set_full_TOP := tb_top
top_wash_set_full_C := dv/c/sur_dpi.c
top_wash_set_full_ARGS := +test=wash_set_full
top_wash_set_full_SEEDS := 1

# the same at the sizes of the layout, where the wash store has 256 sets
TESTS += top_wash_set_full_256
top_wash_set_full_256_FILES := dv/tb/sur_tb.f
top_wash_set_full_256_TOP := tb_top
top_wash_set_full_256_C := dv/c/sur_dpi.c
top_wash_set_full_256_ARGS := +test=wash_set_full -GACCOUNTS=1024 -GGROUPS=256 -GLIMITS=256 -GSYMBOLS=1024 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=1024 -GWASH_SETS=256
top_wash_set_full_256_SEEDS := 1

TESTS += top_wash_policy
top_wash_policy_FILES := dv/tb/sur_tb.f
top_wash_policy_TOP := tb_top
top_wash_policy_C := dv/c/sur_dpi.c
top_wash_policy_ARGS := +test=wash_policy $(REDUCED_SIZES)
top_wash_policy_SEEDS := 1

TESTS += top_wash_pending
top_wash_pending_FILES := dv/tb/sur_tb.f
top_wash_pending_TOP := tb_top
top_wash_pending_C := dv/c/sur_dpi.c
top_wash_pending_ARGS := +test=wash_pending $(REDUCED_SIZES)
top_wash_pending_SEEDS := 1

# S3: the resting order leaves egress ahead of its gate cancel
TESTS += top_wash_s3
top_wash_s3_FILES := dv/tb/sur_tb.f
top_wash_s3_TOP := tb_top
top_wash_s3_C := dv/c/sur_dpi.c
top_wash_s3_ARGS := +test=wash_s3 $(REDUCED_SIZES)
top_wash_s3_SEEDS := 1

# S5: 32,768 group and symbol pairs at full size, about five minutes
REGRESS_TESTS += top_wash_s5
top_wash_s5_FILES := dv/tb/sur_tb.f
top_wash_s5_TOP := tb_top
top_wash_s5_C := dv/c/sur_dpi.c
top_wash_s5_ARGS := +test=wash_s5
top_wash_s5_SEEDS := 1
top_wash_s5_TIMEOUT := 2400

# the specification's example of the wash key of group 9 and symbol 7 needs the full wash store
TESTS += top_wash_table
top_wash_table_FILES := dv/tb/sur_tb.f
top_wash_table_TOP := tb_top
top_wash_table_C := dv/c/sur_dpi.c
top_wash_table_ARGS := +test=wash_table $(REDUCED_SIZES) -GWASH_SETS=4096
top_wash_table_SEEDS := 1

TESTS += top_wash_deadlock
top_wash_deadlock_FILES := dv/tb/sur_tb.f
top_wash_deadlock_TOP := tb_top
top_wash_deadlock_C := dv/c/sur_dpi.c
top_wash_deadlock_ARGS := +test=wash_deadlock $(REDUCED_SIZES)
top_wash_deadlock_SEEDS := 1

TESTS += top_wash_throughput
top_wash_throughput_FILES := dv/tb/sur_tb.f
top_wash_throughput_TOP := tb_top
top_wash_throughput_C := dv/c/sur_dpi.c
top_wash_throughput_ARGS := +test=wash_throughput $(REDUCED_SIZES)
top_wash_throughput_SEEDS := 1

# S1, R3, R5 and L4 need drop-copy events
TESTS += top_wash_s1
top_wash_s1_FILES := dv/tb/sur_tb.f
top_wash_s1_TOP := tb_top
top_wash_s1_C := dv/c/sur_dpi.c
top_wash_s1_ARGS := +test=wash_s1 $(REDUCED_SIZES)
top_wash_s1_SEEDS := 1

TESTS += top_wash_r3
top_wash_r3_FILES := dv/tb/sur_tb.f
top_wash_r3_TOP := tb_top
top_wash_r3_C := dv/c/sur_dpi.c
top_wash_r3_ARGS := +test=wash_r3 $(REDUCED_SIZES)
top_wash_r3_SEEDS := 1

TESTS += top_wash_r5
top_wash_r5_FILES := dv/tb/sur_tb.f
top_wash_r5_TOP := tb_top
top_wash_r5_C := dv/c/sur_dpi.c
top_wash_r5_ARGS := +test=wash_r5 $(REDUCED_SIZES)
top_wash_r5_SEEDS := 1

TESTS += top_wash_l4
top_wash_l4_FILES := dv/tb/sur_tb.f
top_wash_l4_TOP := tb_top
top_wash_l4_C := dv/c/sur_dpi.c
top_wash_l4_ARGS := +test=wash_l4 $(REDUCED_SIZES)
top_wash_l4_SEEDS := 1

# Throttles, the repeat window and the kill switches. All but top_thr_kill need sur_thr in sur_top.
TESTS += top_thr_session
top_thr_session_FILES := dv/tb/sur_tb.f
top_thr_session_TOP := tb_top
top_thr_session_C := dv/c/sur_dpi.c
top_thr_session_ARGS := +test=thr_session $(REDUCED_SIZES)
top_thr_session_SEEDS := 1

TESTS += top_thr_account
top_thr_account_FILES := dv/tb/sur_tb.f
top_thr_account_TOP := tb_top
top_thr_account_C := dv/c/sur_dpi.c
top_thr_account_ARGS := +test=thr_account $(REDUCED_SIZES)
top_thr_account_SEEDS := 1

TESTS += top_thr_repeat
top_thr_repeat_FILES := dv/tb/sur_tb.f
top_thr_repeat_TOP := tb_top
top_thr_repeat_C := dv/c/sur_dpi.c
top_thr_repeat_ARGS := +test=thr_repeat $(REDUCED_SIZES)
top_thr_repeat_SEEDS := 1

TESTS += top_thr_kill
top_thr_kill_FILES := dv/tb/sur_tb.f
top_thr_kill_TOP := tb_top
top_thr_kill_C := dv/c/sur_dpi.c
top_thr_kill_ARGS := +test=thr_kill $(REDUCED_SIZES)
top_thr_kill_SEEDS := 1

TESTS += top_thr_interval
top_thr_interval_FILES := dv/tb/sur_tb.f
top_thr_interval_TOP := tb_top
top_thr_interval_C := dv/c/sur_dpi.c
top_thr_interval_ARGS := +test=thr_interval $(REDUCED_SIZES)
top_thr_interval_SEEDS := 1

# Buckets idle past the wrap of the refill counter, which the test deposits. ACCOUNTS is reduced so
# that a walk of BUCKET takes 4,096 cycles.
TESTS += top_thr_wrap
top_thr_wrap_FILES := dv/tb/sur_tb.f
top_thr_wrap_TOP := tb_top
top_thr_wrap_C := dv/c/sur_dpi.c
top_thr_wrap_ARGS := +test=thr_wrap -GACCOUNTS=1024 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=256 -GWASH_SETS=256
top_thr_wrap_SEEDS := 1

# Events and the order lifecycle
TESTS += top_evt_lifecycle
top_evt_lifecycle_FILES := dv/tb/sur_tb.f
top_evt_lifecycle_TOP := tb_top
top_evt_lifecycle_C := dv/c/sur_dpi.c
top_evt_lifecycle_ARGS := +test=evt_lifecycle -GORDERS=256 -GINDEX_SETS=64 -GPOS_SETS=64 -GWASH_SETS=32
top_evt_lifecycle_SEEDS := 1

TESTS += top_evt_fill_replace
top_evt_fill_replace_FILES := dv/tb/sur_tb.f
top_evt_fill_replace_TOP := tb_top
top_evt_fill_replace_C := dv/c/sur_dpi.c
top_evt_fill_replace_ARGS := +test=evt_fill_replace $(REDUCED_SIZES)
top_evt_fill_replace_SEEDS := 1

TESTS += top_evt_group_move
top_evt_group_move_FILES := dv/tb/sur_tb.f
top_evt_group_move_TOP := tb_top
top_evt_group_move_C := dv/c/sur_dpi.c
top_evt_group_move_ARGS := +test=evt_group_move $(REDUCED_SIZES)
top_evt_group_move_SEEDS := 1

TESTS += top_evt_watermark
top_evt_watermark_FILES := dv/tb/sur_tb.f
top_evt_watermark_TOP := tb_top
top_evt_watermark_C := dv/c/sur_dpi.c
top_evt_watermark_ARGS := +test=evt_watermark $(REDUCED_SIZES)
top_evt_watermark_SEEDS := 1

# reduced tables, so that handles come round again thousands of times
TESTS += top_evt_recycle
top_evt_recycle_FILES := dv/tb/sur_tb.f
top_evt_recycle_TOP := tb_top
top_evt_recycle_C := dv/c/sur_dpi.c
top_evt_recycle_ARGS := +test=evt_recycle -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_evt_recycle_SEEDS := 1

TESTS += top_evt_reset
top_evt_reset_FILES := dv/tb/sur_tb.f
top_evt_reset_TOP := tb_top
top_evt_reset_C := dv/c/sur_dpi.c
top_evt_reset_ARGS := +test=evt_reset $(REDUCED_SIZES)
top_evt_reset_SEEDS := 1

TESTS += top_evt_random
top_evt_random_FILES := dv/tb/sur_tb.f
top_evt_random_TOP := tb_top
top_evt_random_C := dv/c/sur_dpi.c
top_evt_random_ARGS := +test=evt_random +orders=20000 $(REDUCED_SIZES)
top_evt_random_SEEDS := 1
top_evt_random_TIMEOUT := 2400

# the reference model alone against the specification's worked examples and the exchange agent
REGRESS_TESTS += top_model_check
top_model_check_FILES := dv/tb/sur_tb.f
top_model_check_TOP := tb_top
top_model_check_C := dv/c/sur_dpi.c
top_model_check_ARGS := +test=model_check -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_model_check_SEEDS := 1

# scrub and exact ECC counts, on reduced tables so that a pass is short
SCRUB_SIZES := -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=256 -GINDEX_SETS=64 -GPOS_SETS=64 -GWASH_SETS=32

TESTS += top_scrub_tables
top_scrub_tables_FILES := dv/tb/sur_tb.f
top_scrub_tables_TOP := tb_top
top_scrub_tables_C := dv/c/sur_dpi.c
top_scrub_tables_ARGS := +test=scrub_tables $(SCRUB_SIZES)
top_scrub_tables_SEEDS := 1

# handles and index sets to spare, so that the injected words stay out of the traffic's way
TESTS += top_scrub_traffic
top_scrub_traffic_FILES := dv/tb/sur_tb.f
top_scrub_traffic_TOP := tb_top
top_scrub_traffic_C := dv/c/sur_dpi.c
top_scrub_traffic_ARGS := +test=scrub_traffic -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=256 -GWASH_SETS=256
top_scrub_traffic_SEEDS := 1

TESTS += top_ecc_multi
top_ecc_multi_FILES := dv/tb/sur_tb.f
top_ecc_multi_TOP := tb_top
top_ecc_multi_C := dv/c/sur_dpi.c
top_ecc_multi_ARGS := +test=ecc_multi $(SCRUB_SIZES)
top_ecc_multi_SEEDS := 1

# 2,048 handles, so that the 512 orders of the stream all stay working
TESTS += top_ecc_stall
top_ecc_stall_FILES := dv/tb/sur_tb.f
top_ecc_stall_TOP := tb_top
top_ecc_stall_C := dv/c/sur_dpi.c
top_ecc_stall_ARGS := +test=ecc_stall -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=256 -GWASH_SETS=256
top_ecc_stall_SEEDS := 1

TESTS += top_reset_scrub
top_reset_scrub_FILES := dv/tb/sur_tb.f
top_reset_scrub_TOP := tb_top
top_reset_scrub_C := dv/c/sur_dpi.c
top_reset_scrub_ARGS := +test=reset_scrub $(SCRUB_SIZES)
top_reset_scrub_SEEDS := 1

# Table writes, recovery of double-bit errors and the reason counters. top_reason_counts
# takes 32 index sets, so that the handles run out before the index does.
TESTS += top_tbl_writes
top_tbl_writes_FILES := dv/tb/sur_tb.f
top_tbl_writes_TOP := tb_top
top_tbl_writes_C := dv/c/sur_dpi.c
top_tbl_writes_ARGS := +test=tbl_writes -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_tbl_writes_SEEDS := 1

TESTS += top_dbe_recovery
top_dbe_recovery_FILES := dv/tb/sur_tb.f
top_dbe_recovery_TOP := tb_top
top_dbe_recovery_C := dv/c/sur_dpi.c
top_dbe_recovery_ARGS := +test=dbe_recovery $(REDUCED_SIZES)
top_dbe_recovery_SEEDS := 1

# a double-bit error in the tag of the way that holds a wash entry
TESTS += top_wash_tag_double
top_wash_tag_double_FILES := dv/tb/sur_tb.f
top_wash_tag_double_TOP := tb_top
top_wash_tag_double_C := dv/c/sur_dpi.c
top_wash_tag_double_ARGS := +test=wash_tag_double
top_wash_tag_double_SEEDS := 1

TESTS += top_reason_counts
top_reason_counts_FILES := dv/tb/sur_tb.f
top_reason_counts_TOP := tb_top
top_reason_counts_C := dv/c/sur_dpi.c
top_reason_counts_ARGS := +test=reason_counts -GORDERS=128 -GINDEX_SETS=32 -GPOS_SETS=16 -GWASH_SETS=16
top_reason_counts_SEEDS := 1

# M2: an index key used again 1 to 12 slots after the close of its order, in a full bucket pair too
TESTS += top_close_reuse
top_close_reuse_FILES := dv/tb/sur_tb.f
top_close_reuse_TOP := tb_top
top_close_reuse_C := dv/c/sur_dpi.c
top_close_reuse_ARGS := +test=close_reuse -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_close_reuse_SEEDS := 1

# control port: responses, table registers written while busy, the edges of reset and of the
# sweep, and the response bound at the ports
TESTS += top_axil
top_axil_FILES := dv/tb/sur_tb.f
top_axil_TOP := tb_top
top_axil_C := dv/c/sur_dpi.c
top_axil_ARGS := +test=axil $(SCRUB_SIZES)
top_axil_SEEDS := 1

# One account and symbol at full order rate with an event in every free slot, on reduced tables
# that hold the keys of the run
LONG_SIZES := -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=2048 -GINDEX_SETS=512 -GPOS_SETS=256 -GWASH_SETS=256

REGRESS_TESTS += top_long_hot
top_long_hot_FILES := dv/tb/sur_tb.f
top_long_hot_TOP := tb_top
top_long_hot_C := dv/c/sur_dpi.c
top_long_hot_ARGS := +test=long_hot +orders=100000 +max_cycles=4000000 $(LONG_SIZES)
top_long_hot_SEEDS := 1
top_long_hot_TIMEOUT := 3600

# A double-bit error in an index way that the close of its order rewrites, met by requests
# 1 to 12 slots behind the close
TESTS += top_index_overtaken
top_index_overtaken_FILES := dv/tb/sur_tb.f
top_index_overtaken_TOP := tb_top
top_index_overtaken_C := dv/c/sur_dpi.c
top_index_overtaken_ARGS := +test=index_overtaken -GORDERS=64 -GINDEX_SETS=16 -GPOS_SETS=16 -GWASH_SETS=16
top_index_overtaken_SEEDS := 1

# Cover points that no other test reaches. The wash keys name groups and symbols up to the
# full-size depths, so only the order, index, position and wash tables are reduced.
TESTS += top_cover_wash
top_cover_wash_FILES := dv/tb/sur_tb.f
top_cover_wash_TOP := tb_top
top_cover_wash_C := dv/c/sur_dpi.c
top_cover_wash_ARGS := +test=cover_wash -GORDERS=512 -GINDEX_SETS=128 -GPOS_SETS=64 -GWASH_SETS=64
top_cover_wash_SEEDS := 1

# The wash payload case needs 24 sets of sub-table 0 in one bank, so the wash store keeps 128 sets.
TESTS += top_cover_stall
top_cover_stall_FILES := dv/tb/sur_tb.f
top_cover_stall_TOP := tb_top
top_cover_stall_C := dv/c/sur_dpi.c
top_cover_stall_ARGS := +test=cover_stall -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=512 -GORDERS=512 -GINDEX_SETS=128 -GPOS_SETS=128 -GWASH_SETS=128
top_cover_stall_SEEDS := 1

TESTS += top_cover_ecc
top_cover_ecc_FILES := dv/tb/sur_tb.f
top_cover_ecc_TOP := tb_top
top_cover_ecc_C := dv/c/sur_dpi.c
top_cover_ecc_ARGS := +test=cover_ecc $(SCRUB_SIZES)
top_cover_ecc_SEEDS := 1

TESTS += top_cover_limits
top_cover_limits_FILES := dv/tb/sur_tb.f
top_cover_limits_TOP := tb_top
top_cover_limits_C := dv/c/sur_dpi.c
top_cover_limits_ARGS := +test=cover_limits -GORDERS=512 -GINDEX_SETS=128 -GPOS_SETS=64 -GWASH_SETS=64
top_cover_limits_SEEDS := 1

# Wash payload errors under a write one to eight slots ahead, WASH commands and retires behind such
# a write while orders flow, and the wash words that each kind of execution report reads
TESTS += top_wash_overtaken
top_wash_overtaken_FILES := dv/tb/sur_tb.f
top_wash_overtaken_TOP := tb_top
top_wash_overtaken_C := dv/c/sur_dpi.c
top_wash_overtaken_ARGS := +test=wash_overtaken $(REDUCED_SIZES)
top_wash_overtaken_SEEDS := 1

TESTS += top_wash_report_words
top_wash_report_words_FILES := dv/tb/sur_tb.f
top_wash_report_words_TOP := tb_top
top_wash_report_words_C := dv/c/sur_dpi.c
top_wash_report_words_ARGS := +test=wash_report_words $(REDUCED_SIZES)
top_wash_report_words_SEEDS := 1

TESTS += top_wash_cmd_overtaken
top_wash_cmd_overtaken_FILES := dv/tb/sur_tb.f
top_wash_cmd_overtaken_TOP := tb_top
top_wash_cmd_overtaken_C := dv/c/sur_dpi.c
top_wash_cmd_overtaken_ARGS := +test=wash_cmd_overtaken $(REDUCED_SIZES)
top_wash_cmd_overtaken_SEEDS := 1

# single-bit errors in both RAMs of SYMBOL under orders back to back, against the report queue of sur_arith
TESTS += top_cover_arith
top_cover_arith_FILES := dv/tb/sur_tb.f
top_cover_arith_TOP := tb_top
top_cover_arith_C := dv/c/sur_dpi.c
top_cover_arith_ARGS := +test=cover_arith $(REDUCED_SIZES)
top_cover_arith_SEEDS := 1

# traffic on one bank of POSITION, INDEX, the pending word, EXECID and BUCKET in turn
TESTS += top_cover_wbuf
top_cover_wbuf_FILES := dv/tb/sur_tb.f
top_cover_wbuf_TOP := tb_top
top_cover_wbuf_C := dv/c/sur_dpi.c
top_cover_wbuf_ARGS := +test=cover_wbuf $(REDUCED_SIZES)
top_cover_wbuf_SEEDS := 1

# Write buffers of the banked tables: a hot account and pair coalescing at distances 1 to 12 among
# writes parked in bank 0, and fills picked by the bank of their handle so that several banks
# hold entries and drain together
TESTS += top_wbuf_coalesce
top_wbuf_coalesce_FILES := dv/tb/sur_tb.f
top_wbuf_coalesce_TOP := tb_top
top_wbuf_coalesce_C := dv/c/sur_dpi.c
top_wbuf_coalesce_ARGS := +test=wbuf_coalesce $(REDUCED_SIZES)
top_wbuf_coalesce_SEEDS := 1

TESTS += top_wbuf_banks
top_wbuf_banks_FILES := dv/tb/sur_tb.f
top_wbuf_banks_TOP := tb_top
top_wbuf_banks_C := dv/c/sur_dpi.c
top_wbuf_banks_ARGS := +test=wbuf_banks $(REDUCED_SIZES)
top_wbuf_banks_SEEDS := 1

# Hashed tables filled with dense keys: consecutive client order IDs in every session, accounts
# each in a group of their own, and groups with one account each. Every order must be accepted.
TESTS += top_fill_index
top_fill_index_FILES := dv/tb/sur_tb.f
top_fill_index_TOP := tb_top
top_fill_index_C := dv/c/sur_dpi.c
top_fill_index_ARGS := +test=fill_index $(REDUCED_SIZES)
top_fill_index_SEEDS := 1

REGRESS_TESTS += top_fill_index_full
top_fill_index_full_FILES := dv/tb/sur_tb.f
top_fill_index_full_TOP := tb_top
top_fill_index_full_C := dv/c/sur_dpi.c
top_fill_index_full_ARGS := +test=fill_index
top_fill_index_full_SEEDS := 1

# IDs 1 to 2,048 in every session, so every handle is taken; the 32 orders of a symbol keep to
# one symbol, 1,024 of them, so that no wash side fills
REGRESS_TESTS += top_fill_index_all
top_fill_index_all_FILES := dv/tb/sur_tb.f
top_fill_index_all_TOP := tb_top
top_fill_index_all_C := dv/c/sur_dpi.c
top_fill_index_all_ARGS := +test=fill_index +orders=32768
top_fill_index_all_SEEDS := 1

TESTS += top_fill_positions
top_fill_positions_FILES := dv/tb/sur_tb.f
top_fill_positions_TOP := tb_top
top_fill_positions_C := dv/c/sur_dpi.c
top_fill_positions_ARGS := +test=fill_positions $(REDUCED_SIZES)
top_fill_positions_SEEDS := 1

REGRESS_TESTS += top_fill_positions_full
top_fill_positions_full_FILES := dv/tb/sur_tb.f
top_fill_positions_full_TOP := tb_top
top_fill_positions_full_C := dv/c/sur_dpi.c
top_fill_positions_full_ARGS := +test=fill_positions +accounts=64
top_fill_positions_full_SEEDS := 1

REGRESS_TESTS += top_fill_positions_all
top_fill_positions_all_FILES := dv/tb/sur_tb.f
top_fill_positions_all_TOP := tb_top
top_fill_positions_all_C := dv/c/sur_dpi.c
top_fill_positions_all_ARGS := +test=fill_positions +accounts=4096
top_fill_positions_all_SEEDS := 1

TESTS += top_fill_wash
top_fill_wash_FILES := dv/tb/sur_tb.f
top_fill_wash_TOP := tb_top
top_fill_wash_C := dv/c/sur_dpi.c
top_fill_wash_ARGS := +test=fill_wash $(REDUCED_SIZES)
top_fill_wash_SEEDS := 1

# ORDER reads of handles closed by a CANCEL_ACK, a fill and a retire, and of handles never used
TESTS += top_order_read_free
top_order_read_free_FILES := dv/tb/sur_tb.f
top_order_read_free_TOP := tb_top
top_order_read_free_C := dv/c/sur_dpi.c
top_order_read_free_ARGS := +test=order_read_free $(REDUCED_SIZES)
top_order_read_free_SEEDS := 1

# Orders back to back on dense accounts and symbols, with an event in every free slot
TESTS += top_dense_traffic
top_dense_traffic_FILES := dv/tb/sur_tb.f
top_dense_traffic_TOP := tb_top
top_dense_traffic_C := dv/c/sur_dpi.c
top_dense_traffic_ARGS := +test=dense_traffic
top_dense_traffic_SEEDS := 1

TESTS += top_dense_traffic_reduced
top_dense_traffic_reduced_FILES := dv/tb/sur_tb.f
top_dense_traffic_reduced_TOP := tb_top
top_dense_traffic_reduced_C := dv/c/sur_dpi.c
top_dense_traffic_reduced_ARGS := +test=dense_traffic $(REDUCED_SIZES)
top_dense_traffic_reduced_SEEDS := 1
