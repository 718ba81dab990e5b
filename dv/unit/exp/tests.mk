# sur_exp unit tests

TESTS += exp_same_key
exp_same_key_FILES := dv/unit/exp/exp.f
exp_same_key_TOP := tb_sur_exp
exp_same_key_C :=
exp_same_key_ARGS := +scenario=same_key +count=3000
exp_same_key_SEEDS := 1

TESTS += exp_limit_drop
exp_limit_drop_FILES := dv/unit/exp/exp.f
exp_limit_drop_TOP := tb_sur_exp
exp_limit_drop_C :=
exp_limit_drop_ARGS := +scenario=limit_drop +count=3000
exp_limit_drop_SEEDS := 1

TESTS += exp_set_share
exp_set_share_FILES := dv/unit/exp/exp_sets256.f
exp_set_share_TOP := tb_sur_exp
exp_set_share_C :=
exp_set_share_ARGS := +scenario=set_share +count=150
exp_set_share_SEEDS := 1

TESTS += exp_group_move
exp_group_move_FILES := dv/unit/exp/exp.f
exp_group_move_TOP := tb_sur_exp
exp_group_move_C :=
exp_group_move_ARGS := +scenario=group_move +count=3000
exp_group_move_SEEDS := 1

TESTS += exp_pos_full
exp_pos_full_FILES := dv/unit/exp/exp.f
exp_pos_full_TOP := tb_sur_exp
exp_pos_full_C :=
exp_pos_full_ARGS := +scenario=pos_full +count=3000
exp_pos_full_SEEDS := 1

TESTS += exp_random
exp_random_FILES := dv/unit/exp/exp.f
exp_random_TOP := tb_sur_exp
exp_random_C :=
exp_random_ARGS := +scenario=random +count=5000
exp_random_SEEDS := 1

TESTS += exp_ecc
exp_ecc_FILES := dv/unit/exp/exp.f
exp_ecc_TOP := tb_sur_exp
exp_ecc_C :=
exp_ecc_ARGS := +scenario=ecc +count=60
exp_ecc_SEEDS := 1

# two-choice placement at half load, and at full size on the model
TESTS += exp_load
exp_load_FILES := dv/unit/exp/exp_sets256.f
exp_load_TOP := tb_sur_exp
exp_load_C :=
exp_load_ARGS := +scenario=load +count=1024
exp_load_SEEDS := 1

# full-size tables
TESTS += exp_full_size
exp_full_size_FILES := dv/unit/exp/exp_full.f
exp_full_size_TOP := tb_sur_exp
exp_full_size_C :=
exp_full_size_ARGS := +scenario=random +count=2000
exp_full_size_SEEDS := 1

# B1: 64K random positions at full size, none refused, all read back
TESTS += exp_place_full
exp_place_full_FILES := dv/unit/exp/exp_full.f
exp_place_full_TOP := tb_sur_exp
exp_place_full_C :=
exp_place_full_ARGS := +scenario=place_full +count=65536
exp_place_full_SEEDS := 1

# Execution reports against the serial model
TESTS += exp_ev_fill
exp_ev_fill_FILES := dv/unit/exp/exp.f
exp_ev_fill_TOP := tb_sur_exp
exp_ev_fill_C :=
exp_ev_fill_ARGS := +scenario=ev_fill +count=4000
exp_ev_fill_SEEDS := 1

TESTS += exp_ev_close
exp_ev_close_FILES := dv/unit/exp/exp.f
exp_ev_close_TOP := tb_sur_exp
exp_ev_close_C :=
exp_ev_close_ARGS := +scenario=ev_close +count=4000
exp_ev_close_SEEDS := 1

TESTS += exp_ev_credit
exp_ev_credit_FILES := dv/unit/exp/exp.f
exp_ev_credit_TOP := tb_sur_exp
exp_ev_credit_C :=
exp_ev_credit_ARGS := +scenario=ev_credit +count=3000
exp_ev_credit_SEEDS := 1

TESTS += exp_ev_same_key
exp_ev_same_key_FILES := dv/unit/exp/exp.f
exp_ev_same_key_TOP := tb_sur_exp
exp_ev_same_key_C :=
exp_ev_same_key_ARGS := +scenario=ev_same_key +count=4000
exp_ev_same_key_SEEDS := 1

TESTS += exp_ev_random
exp_ev_random_FILES := dv/unit/exp/exp_sets256.f
exp_ev_random_TOP := tb_sur_exp
exp_ev_random_C :=
exp_ev_random_ARGS := +scenario=ev_random +count=6000
exp_ev_random_SEEDS := 1 2

TESTS += exp_ev_full_size
exp_ev_full_size_FILES := dv/unit/exp/exp_full.f
exp_ev_full_size_TOP := tb_sur_exp
exp_ev_full_size_C :=
exp_ev_full_size_ARGS := +scenario=ev_random +count=3000
exp_ev_full_size_SEEDS := 1

TESTS += exp_ev_group_move
exp_ev_group_move_FILES := dv/unit/exp/exp.f
exp_ev_group_move_TOP := tb_sur_exp
exp_ev_group_move_C :=
exp_ev_group_move_ARGS := +scenario=ev_group_move +count=20
exp_ev_group_move_SEEDS := 1

TESTS += exp_ev_ecc
exp_ev_ecc_FILES := dv/unit/exp/exp_sets256.f
exp_ev_ecc_TOP := tb_sur_exp
exp_ev_ecc_C :=
exp_ev_ecc_ARGS := +scenario=ev_ecc +count=60
exp_ev_ecc_SEEDS := 1

# EXPOSURE and POSITION writes, with orders right behind them
TESTS += exp_writes
exp_writes_FILES := dv/unit/exp/exp.f
exp_writes_TOP := tb_sur_exp
exp_writes_C :=
exp_writes_ARGS := +scenario=writes +count=120
exp_writes_SEEDS := 1 2

# three findings a cycle into the report queue
TESTS += exp_findings
exp_findings_FILES := dv/unit/exp/exp.f
exp_findings_TOP := tb_sur_exp
exp_findings_C :=
exp_findings_ARGS := +scenario=findings +count=20
exp_findings_SEEDS := 1

# two scrub passes, the second run with enough doubles to hold the walks
TESTS += exp_scrub
exp_scrub_FILES := dv/unit/exp/exp.f
exp_scrub_TOP := tb_sur_exp
exp_scrub_C :=
exp_scrub_ARGS := +scenario=scrub +count=1
exp_scrub_SEEDS := 1

TESTS += exp_scrub_hold
exp_scrub_hold_FILES := dv/unit/exp/exp.f
exp_scrub_hold_TOP := tb_sur_exp
exp_scrub_hold_C :=
exp_scrub_hold_ARGS := +scenario=scrub +count=2
exp_scrub_hold_SEEDS := 1

# a reduced symbol range: position words of symbols at or above it are neither read nor reported
TESTS += exp_symbols_ecc
exp_symbols_ecc_FILES := dv/unit/exp/exp_symbols48.f
exp_symbols_ecc_TOP := tb_sur_exp
exp_symbols_ecc_C :=
exp_symbols_ecc_ARGS := +scenario=ecc +count=80
exp_symbols_ecc_SEEDS := 1

TESTS += exp_symbols_random
exp_symbols_random_FILES := dv/unit/exp/exp_symbols48.f
exp_symbols_random_TOP := tb_sur_exp
exp_symbols_random_C :=
exp_symbols_random_ARGS := +scenario=random +count=3000
exp_symbols_random_SEEDS := 1

# Short sales: the locate and long-sale checks, fills and LOCATE commands
# one slot ahead, saturation, and LOCATE outcomes beside double-bit errors
TESTS += exp_short_cases
exp_short_cases_FILES := dv/unit/exp/exp.f
exp_short_cases_TOP := tb_sur_exp
exp_short_cases_C :=
exp_short_cases_ARGS := +scenario=short_cases +count=1
exp_short_cases_SEEDS := 1

TESTS += exp_short_cases_sets256
exp_short_cases_sets256_FILES := dv/unit/exp/exp_sets256.f
exp_short_cases_sets256_TOP := tb_sur_exp
exp_short_cases_sets256_C :=
exp_short_cases_sets256_ARGS := +scenario=short_cases +count=1
exp_short_cases_sets256_SEEDS := 1

TESTS += exp_ev_short
exp_ev_short_FILES := dv/unit/exp/exp_sets256.f
exp_ev_short_TOP := tb_sur_exp
exp_ev_short_C :=
exp_ev_short_ARGS := +scenario=ev_short +count=6000
exp_ev_short_SEEDS := 1 2

TESTS += exp_ev_short_same_sets
exp_ev_short_same_sets_FILES := dv/unit/exp/exp.f
exp_ev_short_same_sets_TOP := tb_sur_exp
exp_ev_short_same_sets_C :=
exp_ev_short_same_sets_ARGS := +scenario=ev_short +count=4000
exp_ev_short_same_sets_SEEDS := 1

# dense accounts and symbols at half load, full size: none refused, all read back
TESTS += exp_dense_account
exp_dense_account_FILES := dv/unit/exp/exp_full.f
exp_dense_account_TOP := tb_sur_exp
exp_dense_account_C :=
exp_dense_account_ARGS := +scenario=dense +major=account
exp_dense_account_SEEDS := 1

TESTS += exp_dense_symbol
exp_dense_symbol_FILES := dv/unit/exp/exp_full.f
exp_dense_symbol_TOP := tb_sur_exp
exp_dense_symbol_C :=
exp_dense_symbol_ARGS := +scenario=dense +major=symbol
exp_dense_symbol_SEEDS := 1
