# Tool bindings: Poppy simulates, gatesyn elaborates and synthesizes

# One test seed
SIM_RUN := tools/sim_run

# Design rule check of the elaborated design
ELAB_RUN := tools/elab_run

# Versions as the tools print them
TOOL_VERSIONS := poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis and timing at the slow corner, one run after another
SYNTH_RUN := tools/synth_run --threads 2 --timeout 3600

# Equivalence of a netlist to the RTL
EQ_RUN := tools/eq_run

# Netlists run without the cells' timing paths and checks
GATE_SIM_ARGS := -nospecify --timescale 1ns/1ps

# Place and route: the stock OpenROAD flow with laypnr in its place
PNR_EXE := $(shell command -v laypnr)
