# sur_wsh unit tests

TESTS += wsh_side_full
wsh_side_full_FILES := dv/unit/wsh/wsh.f
wsh_side_full_TOP := tb_sur_wsh
wsh_side_full_C :=
wsh_side_full_ARGS := +scenario=side_full
wsh_side_full_SEEDS := 1

TESTS += wsh_set_full
wsh_set_full_FILES := dv/unit/wsh/wsh.f
wsh_set_full_TOP := tb_sur_wsh
wsh_set_full_C :=
wsh_set_full_ARGS := +scenario=set_full
wsh_set_full_SEEDS := 1

TESTS += wsh_same_key
wsh_same_key_FILES := dv/unit/wsh/wsh.f
wsh_same_key_TOP := tb_sur_wsh
wsh_same_key_C :=
wsh_same_key_ARGS := +scenario=same_key
wsh_same_key_SEEDS := 1

TESTS += wsh_equal_price
wsh_equal_price_FILES := dv/unit/wsh/wsh.f
wsh_equal_price_TOP := tb_sur_wsh
wsh_equal_price_C :=
wsh_equal_price_ARGS := +scenario=equal_price
wsh_equal_price_SEEDS := 1

TESTS += wsh_market
wsh_market_FILES := dv/unit/wsh/wsh.f
wsh_market_TOP := tb_sur_wsh
wsh_market_C :=
wsh_market_ARGS := +scenario=market
wsh_market_SEEDS := 1

TESTS += wsh_policy
wsh_policy_FILES := dv/unit/wsh/wsh.f
wsh_policy_TOP := tb_sur_wsh
wsh_policy_C :=
wsh_policy_ARGS := +scenario=policy
wsh_policy_SEEDS := 1

TESTS += wsh_short
wsh_short_FILES := dv/unit/wsh/wsh.f
wsh_short_TOP := tb_sur_wsh
wsh_short_C :=
wsh_short_ARGS := +scenario=short
wsh_short_SEEDS := 1

TESTS += wsh_pending
wsh_pending_FILES := dv/unit/wsh/wsh.f
wsh_pending_TOP := tb_sur_wsh
wsh_pending_C :=
wsh_pending_ARGS := +scenario=pending
wsh_pending_SEEDS := 1

TESTS += wsh_close
wsh_close_FILES := dv/unit/wsh/wsh.f
wsh_close_TOP := tb_sur_wsh
wsh_close_C :=
wsh_close_ARGS := +scenario=close
wsh_close_SEEDS := 1

TESTS += wsh_entry
wsh_entry_FILES := dv/unit/wsh/wsh.f
wsh_entry_TOP := tb_sur_wsh
wsh_entry_C :=
wsh_entry_ARGS := +scenario=entry
wsh_entry_SEEDS := 1

TESTS += wsh_ecc
wsh_ecc_FILES := dv/unit/wsh/wsh.f
wsh_ecc_TOP := tb_sur_wsh
wsh_ecc_C :=
wsh_ecc_ARGS := +scenario=ecc
wsh_ecc_SEEDS := 1

TESTS += wsh_reset
wsh_reset_FILES := dv/unit/wsh/wsh.f
wsh_reset_TOP := tb_sur_wsh
wsh_reset_C :=
wsh_reset_ARGS := +scenario=reset
wsh_reset_SEEDS := 1

TESTS += wsh_stall
wsh_stall_FILES := dv/unit/wsh/wsh.f
wsh_stall_TOP := tb_sur_wsh
wsh_stall_C :=
wsh_stall_ARGS := +scenario=stall
wsh_stall_SEEDS := 1

TESTS += wsh_clear
wsh_clear_FILES := dv/unit/wsh/wsh.f
wsh_clear_TOP := tb_sur_wsh
wsh_clear_C :=
wsh_clear_ARGS := +scenario=clear
wsh_clear_SEEDS := 1

TESTS += wsh_clear_all
wsh_clear_all_FILES := dv/unit/wsh/wsh.f
wsh_clear_all_TOP := tb_sur_wsh
wsh_clear_all_C :=
wsh_clear_all_ARGS := +scenario=clear_all
wsh_clear_all_SEEDS := 1

TESTS += wsh_retire
wsh_retire_FILES := dv/unit/wsh/wsh.f
wsh_retire_TOP := tb_sur_wsh
wsh_retire_C :=
wsh_retire_ARGS := +scenario=retire
wsh_retire_SEEDS := 1

TESTS += wsh_overtaken
wsh_overtaken_FILES := dv/unit/wsh/wsh.f
wsh_overtaken_TOP := tb_sur_wsh
wsh_overtaken_C :=
wsh_overtaken_ARGS := +scenario=overtaken
wsh_overtaken_SEEDS := 1 2

TESTS += wsh_burst
wsh_burst_FILES := dv/unit/wsh/wsh.f
wsh_burst_TOP := tb_sur_wsh
wsh_burst_C :=
wsh_burst_ARGS := +scenario=burst
wsh_burst_SEEDS := 1

TESTS += wsh_scrub
wsh_scrub_FILES := dv/unit/wsh/wsh.f
wsh_scrub_TOP := tb_sur_wsh
wsh_scrub_C :=
wsh_scrub_ARGS := +scenario=scrub
wsh_scrub_SEEDS := 1 2

# random mix with WASH clears and ORDER retires
TESTS += wsh_random_tables
wsh_random_tables_FILES := dv/unit/wsh/wsh.f
wsh_random_tables_TOP := tb_sur_wsh
wsh_random_tables_C :=
wsh_random_tables_ARGS := +scenario=random +count=8000 +clear_weight=4 +retire_weight=6
wsh_random_tables_SEEDS := 1 2

# random mix on 16 sets for hazards
TESTS += wsh_random
wsh_random_FILES := dv/unit/wsh/wsh.f
wsh_random_TOP := tb_sur_wsh
wsh_random_C :=
wsh_random_ARGS := +scenario=random +count=8000
wsh_random_SEEDS := 1 2 3

# full-size tables, many groups and symbols
TESTS += wsh_full_size
wsh_full_size_FILES := dv/unit/wsh/wsh_full.f
wsh_full_size_TOP := tb_sur_wsh
wsh_full_size_C :=
wsh_full_size_ARGS := +scenario=spread +count=8000
wsh_full_size_SEEDS := 1

# one finding per word with errors in several ways or both payload halves
TESTS += wsh_ecc_word
wsh_ecc_word_FILES := dv/unit/wsh/wsh.f
wsh_ecc_word_TOP := tb_sur_wsh
wsh_ecc_word_C :=
wsh_ecc_word_ARGS := +scenario=ecc_word
wsh_ecc_word_SEEDS := 1

# the scrub's findings of a word with errors in two of its tables
TESTS += wsh_scrub_word
wsh_scrub_word_FILES := dv/unit/wsh/wsh.f
wsh_scrub_word_TOP := tb_sur_wsh
wsh_scrub_word_C :=
wsh_scrub_word_ARGS := +scenario=scrub_word
wsh_scrub_word_SEEDS := 1

# random traffic over words with planted errors, findings checked per round
TESTS += wsh_ecc_traffic
wsh_ecc_traffic_FILES := dv/unit/wsh/wsh.f
wsh_ecc_traffic_TOP := tb_sur_wsh
wsh_ecc_traffic_C :=
wsh_ecc_traffic_ARGS := +scenario=ecc_traffic
wsh_ecc_traffic_SEEDS := 1 2 3

# a double-bit error in the tag of the way that holds an entry
TESTS += wsh_tag_dbe
wsh_tag_dbe_FILES := dv/unit/wsh/wsh.f
wsh_tag_dbe_TOP := tb_sur_wsh
wsh_tag_dbe_C :=
wsh_tag_dbe_ARGS := +scenario=tag_dbe
wsh_tag_dbe_SEEDS := 1 2

TESTS += wsh_write_ahead
wsh_write_ahead_FILES := dv/unit/wsh/wsh.f
wsh_write_ahead_TOP := tb_sur_wsh
wsh_write_ahead_C :=
wsh_write_ahead_ARGS := +scenario=write_ahead
wsh_write_ahead_SEEDS := 1 2
