# Location table of sur_wsh, a block of its own

override BLOCK = sur_tbl__453ec0f471907afe
include $(PNR_HOME)/sur_wsh/block.mk
