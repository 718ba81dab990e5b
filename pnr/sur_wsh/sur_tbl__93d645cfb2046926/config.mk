# Tag table, one way of sur_wsh, a block of its own

override BLOCK = sur_tbl__93d645cfb2046926
include $(PNR_HOME)/sur_wsh/block.mk
