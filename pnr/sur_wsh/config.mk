# sur_wsh laid out around its tables, which the flow lays out first as blocks
# (pnr/sur_wsh/NAME/config.mk) and places here by their abstracts

include $(PNR_HOME)/config.mk

# The blocks fill most of the die, so the die is sized for them, and the wires
# between them run in channels, which the halo keeps open, because a block
# takes every routing layer over its area.
UTILIZATION_sur_wsh = 60
HALO_sur_wsh        = 10 10

# room for the power ring of the unit, which with blocks lies outside the core
export CORE_MARGIN = 4

BLOCKS = $(notdir $(patsubst %/config.mk,%,$(wildcard $(PNR_HOME)/sur_wsh/*/config.mk)))

# The flow gives every corner the typical view of a block, but a block laid
# out at two corners writes a view for each, so each corner reads its own.
block_views = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(block)/$(FLOW_VARIANT)/$(block)_$(1).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(filter-out $(BLOCK_TYP_LIBS),$(ADDITIONAL_LIBS)) $(call block_views,WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out $(BLOCK_TYP_LIBS),$(ADDITIONAL_LIBS)) $(call block_views,BC)
