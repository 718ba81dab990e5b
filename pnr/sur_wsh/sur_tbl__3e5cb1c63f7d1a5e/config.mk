# Payload table, one half of a word of sur_wsh, a block of its own

override BLOCK = sur_tbl__3e5cb1c63f7d1a5e
include $(PNR_HOME)/sur_wsh/block.mk
