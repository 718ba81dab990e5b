# Payload table, one half of a word of sur_wsh, a block of its own

override BLOCK = sur_tbl__3e5cb1c63f7d1a5e
include $(PNR_HOME)/sur_wsh/block.mk

# With the 15 ps margin, three write-data pins of the bank macros were up to
# 4 ps short of hold at the fast corner after routing, so the block repairs
# with 40 ps, as sur_exp does.
HOLD_MARGIN_sur_tbl__3e5cb1c63f7d1a5e = 40
