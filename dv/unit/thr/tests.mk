# sur_thr unit tests

TESTS += thr_session
thr_session_FILES := dv/unit/thr/thr.f
thr_session_TOP := tb_sur_thr
thr_session_C :=
thr_session_ARGS := +scenario=session +count=4000 +cross
thr_session_SEEDS := 1

TESTS += thr_account
thr_account_FILES := dv/unit/thr/thr.f
thr_account_TOP := tb_sur_thr
thr_account_C :=
thr_account_ARGS := +scenario=account +count=4000 +cross
thr_account_SEEDS := 1

TESTS += thr_final_reason
thr_final_reason_FILES := dv/unit/thr/thr.f
thr_final_reason_TOP := tb_sur_thr
thr_final_reason_C :=
thr_final_reason_ARGS := +scenario=final_reason +count=4000 +cross
thr_final_reason_SEEDS := 1

TESTS += thr_cancels
thr_cancels_FILES := dv/unit/thr/thr.f
thr_cancels_TOP := tb_sur_thr
thr_cancels_C :=
thr_cancels_ARGS := +scenario=cancels +count=4000 +cross
thr_cancels_SEEDS := 1

TESTS += thr_repeat
thr_repeat_FILES := dv/unit/thr/thr.f
thr_repeat_TOP := tb_sur_thr
thr_repeat_C :=
thr_repeat_ARGS := +scenario=repeat +count=800 +cross
thr_repeat_SEEDS := 1

TESTS += thr_kill
thr_kill_FILES := dv/unit/thr/thr.f
thr_kill_TOP := tb_sur_thr
thr_kill_C :=
thr_kill_ARGS := +scenario=kill +count=4000 +cross
thr_kill_SEEDS := 1

TESTS += thr_interval
thr_interval_FILES := dv/unit/thr/thr.f
thr_interval_TOP := tb_sur_thr
thr_interval_C :=
thr_interval_ARGS := +scenario=interval +count=4000 +cross
thr_interval_SEEDS := 1

TESTS += thr_depth
thr_depth_FILES := dv/unit/thr/thr.f
thr_depth_TOP := tb_sur_thr
thr_depth_C :=
thr_depth_ARGS := +scenario=depth +count=4000 +cross
thr_depth_SEEDS := 1

TESTS += thr_one_account
thr_one_account_FILES := dv/unit/thr/thr.f
thr_one_account_TOP := tb_sur_thr
thr_one_account_C :=
thr_one_account_ARGS := +scenario=one_account +count=10000 +cross
thr_one_account_SEEDS := 1

TESTS += thr_ecc
thr_ecc_FILES := dv/unit/thr/thr.f
thr_ecc_TOP := tb_sur_thr
thr_ecc_C :=
thr_ecc_ARGS := +scenario=ecc +count=30 +cross
thr_ecc_SEEDS := 1

TESTS += thr_reset
thr_reset_FILES := dv/unit/thr/thr.f
thr_reset_TOP := tb_sur_thr
thr_reset_C :=
thr_reset_ARGS := +scenario=reset +count=1500 +cross
thr_reset_SEEDS := 1

TESTS += thr_wrap
thr_wrap_FILES := dv/unit/thr/thr.f
thr_wrap_TOP := tb_sur_thr
thr_wrap_C :=
thr_wrap_ARGS := +scenario=wrap +count=4000 +cross
thr_wrap_SEEDS := 1

TESTS += thr_random
thr_random_FILES := dv/unit/thr/thr.f
thr_random_TOP := tb_sur_thr
thr_random_C :=
thr_random_ARGS := +scenario=random +count=20000 +cross
thr_random_SEEDS := 1 2 3

# full-size BUCKET table
TESTS += thr_full_size
thr_full_size_FILES := dv/unit/thr/thr_full.f
thr_full_size_TOP := tb_sur_thr
thr_full_size_C :=
thr_full_size_ARGS := +scenario=random +count=4000 +cross
thr_full_size_SEEDS := 1

# the top-level class told only a window around each THR_INTERVAL write, as the top-level testbench is
TESTS += thr_interval_window
thr_interval_window_FILES := dv/unit/thr/thr.f
thr_interval_window_TOP := tb_sur_thr
thr_interval_window_C :=
thr_interval_window_ARGS := +scenario=interval +count=4000 +cross +cross_window=3
thr_interval_window_SEEDS := 1 2

TESTS += thr_random_window
thr_random_window_FILES := dv/unit/thr/thr.f
thr_random_window_TOP := tb_sur_thr
thr_random_window_C :=
thr_random_window_ARGS := +scenario=random +count=8000 +cross +cross_window=4
thr_random_window_SEEDS := 1 2

# BUCKET clears, with orders right behind them and on words with a double-bit error
TESTS += thr_clear
thr_clear_FILES := dv/unit/thr/thr.f
thr_clear_TOP := tb_sur_thr
thr_clear_C :=
thr_clear_ARGS := +scenario=clear +count=3000
thr_clear_SEEDS := 1 2

# two scrub passes over single and double errors, with traffic on other accounts
TESTS += thr_scrub
thr_scrub_FILES := dv/unit/thr/thr.f
thr_scrub_TOP := tb_sur_thr
thr_scrub_C :=
thr_scrub_ARGS := +scenario=scrub +count=500 +cross
thr_scrub_SEEDS := 1

# marks 3 x 2^30 old and at the wrap, by setting the refill counter, under both walks, and the read at 2^31
TESTS += thr_old_marks
thr_old_marks_FILES := dv/unit/thr/thr.f
thr_old_marks_TOP := tb_sur_thr
thr_old_marks_C :=
thr_old_marks_ARGS := +scenario=old_marks +count=800
thr_old_marks_SEEDS := 1 2

TESTS += thr_old_marks_full
thr_old_marks_full_FILES := dv/unit/thr/thr_full.f
thr_old_marks_full_TOP := tb_sur_thr
thr_old_marks_full_C :=
thr_old_marks_full_ARGS := +scenario=old_marks +count=400
thr_old_marks_full_SEEDS := 1
