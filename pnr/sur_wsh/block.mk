# Tables of sur_wsh laid out on their own, each at the parameters of its
# instances and named by them as in the netlist of sur_wsh

include $(PNR_HOME)/config.mk

# results where the flow of sur_wsh looks for its blocks
export DESIGN_NICKNAME     = sur_wsh_$(BLOCK)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(BLOCK)/block.v
