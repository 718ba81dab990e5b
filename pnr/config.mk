# Layout of one block of the gate on ASAP7, BLOCK=sur_evt and the like

export DESIGN_NAME     = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)
export PLATFORM        = asap7

# netlist of the project's synthesis, and the layout constraints
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)/constraints.sdc

# Setup at the slow corner, hold at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros of the wrappers, which have no GDS of their own
MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram_256x128 \
         fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = $(or $(HALO_$(BLOCK)),2 2)

# Final timing per corner and routed nets, read by pnr/pnr_table
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl

export NUM_CORES ?= 3

# Floorplan per block
CORE_UTILIZATION_DEFAULT = 40
PLACE_DENSITY_DEFAULT    = 0.60
export CORE_UTILIZATION = $(or $(UTILIZATION_$(BLOCK)),$(CORE_UTILIZATION_DEFAULT))
export PLACE_DENSITY    = $(or $(DENSITY_$(BLOCK)),$(PLACE_DENSITY_DEFAULT))

# The 32 fakeram7_2048x39 of a full-size sur_tbl take 107,000 of its 113,000
# um2, and the port-to-port path from rd_addr to scrub_ready has only 15 ps
# to spare in synthesis, so its die is packed tighter than the rest.
UTILIZATION_sur_tbl = 55

# The free list of sur_wot sits in eight fakeregfile_128x64, whose 210 signal
# pins line one 33.6 um edge on M4, each 0.024 um from a supply strip of the
# macro. Left to the macro placer, with a 2 um or a 6 um halo, the router left
# hundreds of violations there, so these macros are placed by hand.
HALO_sur_wot = 6 6
MACROS_sur_wot = $(PNR_HOME)/free_list.tcl
export MACRO_PLACEMENT_TCL = $(MACROS_$(BLOCK))

# Hold repair after the tree without the cap on new buffers, and a margin for
# the routed wires against the estimate of placement. With 15 ps, sur_exp
# left short paths into its P9 position merge registers up to 7 ps short of
# hold at the fast corner after routing, so it repairs with 40 ps. sur_tbl
# left the write data of its fakeram7_2048x39 11 ps short with 15 ps and
# still 11 ps short with 40 ps, about 50 ps below the estimate of global
# routing, so it repairs with 80 ps. sur_wot left the write data of one
# fakeram_256x128 7 ps short with 15 ps, so it repairs with 50 ps.
HOLD_MARGIN_sur_exp = 40
HOLD_MARGIN_sur_tbl = 80
HOLD_MARGIN_sur_wot = 50
export POST_CTS_TCL      = $(PNR_HOME)/hold.tcl
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(BLOCK)),15)
