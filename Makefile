# Surin-PTR build, lint and regression

SHELL := /bin/bash
.DEFAULT_GOAL := all

# Keep going after a failed target, so that one run of lint, test and elab
# reports all three.
MAKEFLAGS += --keep-going --no-print-directory

include tools/tools.mk
include model/model.mk

TOP           := sur_top
RTL_LIST      := rtl/sur.f
MODEL_LIST    := dv/models/models.f
LAYOUT_PARAMS := syn/layout_params.f
KNOWN_ISSUES  := doc/known_issues.rst
SDC           := syn/sur_top.sdc
FLOW_DIR      ?= $(or $(FLOW_HOME),/opt/orfs/flow)
ASAP7_PLATFORM ?= $(FLOW_DIR)/platforms/asap7
SYNTH_UNITS   := sur_ing sur_evt sur_map sur_arith sur_wot sur_exp sur_wsh sur_thr sur_vdt sur_csr sur_tbl
# Unit runs with constraints of their own (syn/UNIT.sdc)
SYNTH_UNIT_SDC := sur_thr sur_wot sur_wsh
# Runs of make synth, any of full, layout and the units
SYNTH_RUNS    ?= full layout $(SYNTH_UNITS)
BUILD         := build

JOBS    ?= $(shell nproc)
TIMEOUT ?= 1800

# Test fragments. TESTS is the CI tier. The long and full-size runs go to
# REGRESS_TESTS, which make regress runs on top of it. The top-level tests come
# first, so that the longest runs start early among those with the same time
# limit.
TESTS :=
REGRESS_TESTS :=
include $(wildcard dv/tb/tests.mk) $(sort $(wildcard dv/unit/*/tests.mk))

# Both tiers, each test once even where TESTS names a test of make regress
ALL_TESTS = $(TESTS) $(filter-out $(TESTS),$(REGRESS_TESTS))

# Targets outside CI, and the proofs of the mutant table
include dv/formal/mutants/mutants.mk
include dv/formal/formal.mk
include dv/tb/coverage.mk

# Units whose mutants run
MUTANT_TABLE := dv/mutants.tsv
MUTANT_UNITS := arith crc32 csr ecc evt exp fifo hash ing lap map mul ram rec rst tbl thr top vdt wot wsh

.PHONY: all help lint test regress regress-test elab synth synth-one pnr pnr-one pnr-layout pnr-parts pnr-equiv pnr-table \
        mutants mutants-all versions clean
all: lint test elab

help:
	@echo "make lint              Verilator and slang on both builds and the testbenches"
	@echo "make test [TESTS=...]  the CI tier of the simulation tests, or any tests named"
	@echo "                       (JOBS=$(JOBS), TIMEOUT=$(TIMEOUT) s per run)"
	@echo "make regress           the CI tier, the long and full-size runs, every mutant and the mutant proofs (outside CI)"
	@echo "make regress-test      the tests of make regress alone"
	@echo "make elab              design rule check of the elaborated design"
	@echo "make synth             synthesis and timing at full size, layout size and per unit"
	@echo "                       (SYNTH_RUNS=\"sur_map ...\" picks runs)"
	@echo "make synth-one RUN=... one synthesis run, NAME:TOP[:PARAMS.f] (SYNTH_SDC, SYNTH_TIMEOUT)"
	@echo "make pnr               layout of every unit (PNR_BLOCKS, PNR_JOBS at a time) and their table"
	@echo "make pnr-one BLOCK=B   synthesis, layout and equivalence proof of one block"
	@echo "make pnr-layout BLOCK=B synthesis and layout of one block alone"
	@echo "make pnr-equiv BLOCK=B equivalence proof of the routed netlist of one block against its RTL"
	@echo "make model             the protocol and pipeline models (outside CI)"
	@echo "make gate-sim          gate-level tests of a netlist (GATE_NETLIST, GATE_TESTS; outside CI)"
	@echo "make eq-synth          synthesis of each unit and the proof that its netlist equals the RTL (outside CI)"
	@echo "make eq-one            proof of one netlist (EQ_NAME, EQ_TOP, EQ_NETLIST, [EQ_STAGES, EQ_PARAMS])"
	@echo "make coverage          line, branch and cover-point coverage of the top-level tests under Verilator"
	@echo "make mutants           mutants of the CI tier of the units in MUTANT_UNITS"
	@echo "make mutants-all       every mutant of those units, each with its own test (outside CI)"
	@echo "make mutants-eqy       equivalence proofs of the mutants that no test can kill"
	@echo "make formal            property proofs at reduced sizes (SymbiYosys)"
	@echo "make versions          tool versions"

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version

clean:
	rm -rf $(BUILD)

# Tools run in a tree of links to the repository under build/, so that
# whatever they leave in their working folder stays there.
TREE    := $(BUILD)/tree
in_tree  = mkdir -p $(TREE) && for entry in $(filter-out $(BUILD),$(wildcard *)); do \
             ln -sfn $(CURDIR)/$$entry $(TREE)/$$entry; done && cd $(TREE) &&

# Report a check as one line; on failure show the start of its log.
# $(call run_check,label,log,command)
define run_check
	@mkdir -p $(dir $(2))
	@if ( $(3) ) > $(2) 2>&1; then \
	  echo "ok    $(1)"; \
	else \
	  echo "FAIL  $(1)  ($(2))"; \
	  grep -m 20 -i -E 'error|warning|missing' $(2) | sed 's/^/      /'; \
	  exit 1; \
	fi
endef

# Lint

VERILATOR_LINT := verilator --lint-only -Wall --default-language 1364-2005 +1800-2017ext+sv lint/sur.vlt
SLANG_LINT     := slang -f lint/slang.f
SLANG_TB_LINT  := slang -f lint/slang_tb.f

require_file = test -f $(1) || { echo "$(1) is missing"; exit 1; }
full_sources   = $(call require_file,$(RTL_LIST)) && $(call require_file,$(MODEL_LIST))
layout_sources = $(full_sources) && $(call require_file,$(LAYOUT_PARAMS))

# One lint per testbench and file list, however many tests of either tier share them
TB_LINT := $(addprefix lint-tb/,$(sort $(foreach t,$(ALL_TESTS),$($(t)_TOP)@$($(t)_FILES))))
.PHONY: lint-verilator-full lint-verilator-layout lint-slang-full lint-slang-layout $(TB_LINT)

lint: lint-format lint-verilator-full lint-slang-full lint-verilator-layout lint-slang-layout $(TB_LINT)
	@$(if $(strip $(TESTS)),true,echo "FAIL  lint of testbenches: no tests are defined"; exit 1)

# Every RTL file must be as the formatter leaves it under the project's flags
FORMAT_FLAGS := lint/verible_format.flags
RTL_FORMAT   := $(sort $(wildcard rtl/*.v rtl/include/*.vh))
.PHONY: lint-format
lint-format:
	$(call run_check,format rtl,$(BUILD)/lint/format.log,$(call require_file,$(FORMAT_FLAGS)) && \
	  for f in $(RTL_FORMAT); do verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$f || exit 1; done)

FULL_SOURCES   := -f $(RTL_LIST) -f $(MODEL_LIST)
LAYOUT_SOURCES := $(FULL_SOURCES) -f $(LAYOUT_PARAMS)

lint-verilator-full:
	$(call run_check,lint verilator $(TOP),$(BUILD)/lint/verilator_full.log,$(full_sources) && $(VERILATOR_LINT) --top-module $(TOP) $(FULL_SOURCES))

lint-verilator-layout:
	$(call run_check,lint verilator $(TOP) layout size,$(BUILD)/lint/verilator_layout.log,$(layout_sources) && $(VERILATOR_LINT) --top-module $(TOP) $(LAYOUT_SOURCES))

lint-slang-full:
	$(call run_check,lint slang $(TOP),$(BUILD)/lint/slang_full.log,$(full_sources) && $(SLANG_LINT) --top $(TOP) $(FULL_SOURCES))

lint-slang-layout:
	$(call run_check,lint slang $(TOP) layout size,$(BUILD)/lint/slang_layout.log,$(layout_sources) && $(SLANG_LINT) --top $(TOP) $(LAYOUT_SOURCES))

tb_top   = $(word 1,$(subst @, ,$(1)))
tb_files = $(word 2,$(subst @, ,$(1)))

$(TB_LINT): lint-tb/%:
	$(call run_check,lint slang $(call tb_top,$*) $(call tb_files,$*),$(BUILD)/lint/$(call tb_top,$*)_$(notdir $(basename $(call tb_files,$*))).log,$(call require_file,$(call tb_files,$*)) && $(SLANG_TB_LINT) --top $(call tb_top,$*) -f $(call tb_files,$*))

# Simulation

define newline


endef
tab := $(shell printf '\t')
test_row = $(1)$(tab)$($(1)_TOP)$(tab)$($(1)_FILES)$(tab)$($(1)_C)$(tab)$(or $($(1)_SEEDS),1)$(tab)$(or $($(1)_TIMEOUT),$(TIMEOUT))$(tab)$($(1)_RANDOM_START)$(tab)$($(1)_ARGS)
incomplete_tests = $(strip $(foreach t,$(1),$(if $(and $($(t)_TOP),$($(t)_FILES)),,$(t))))

# The runner starts runs by time limit, longest first, and then in manifest
# order. These runs took longest in the last full regression, so they go first
# to keep any of them from being left for the end.
TESTS_FIRST := top_long top_long_hot top_model_check top_place_orders top_wash_s5 top_ecc top_evt_random \
               top_dbe_recovery top_evt_recycle top_scrub_tables top_scrub_traffic top_random_start \
               top_cover_ecc top_random top_evt_lifecycle exp_place_full top_evt_fill_replace \
               top_wash_deadlock top_evt_watermark top_thr_interval
test_order = $(foreach t,$(TESTS_FIRST),$(filter $(t),$(1))) $(filter-out $(TESTS_FIRST),$(1))

# The CI tier, or the tests named by TESTS, and the tests of make regress
MANIFEST         := $(BUILD)/test/manifest.tsv
REGRESS_MANIFEST := $(BUILD)/test/regress.tsv

$(BUILD)/test:
	@mkdir -p $@

# $(call write_manifest,file,tests)
define write_manifest
	@$(if $(strip $(2)),true,echo "FAIL  test: no tests are defined (TESTS is empty)"; exit 1)
	@$(if $(call incomplete_tests,$(2)),echo "FAIL  test: no _TOP or _FILES for $(call incomplete_tests,$(2))"; exit 1,true)
	$(file >$(1),$(foreach t,$(call test_order,$(2)),$(call test_row,$(t))$(newline)))
endef

.PHONY: $(MANIFEST) $(REGRESS_MANIFEST)
$(MANIFEST): | $(BUILD)/test
	$(call write_manifest,$@,$(TESTS))

$(REGRESS_MANIFEST): | $(BUILD)/test
	$(call write_manifest,$@,$(ALL_TESTS))

run_manifest = python3 scripts/run_tests --manifest $(1) --hook $(SIM_RUN) --jobs $(JOBS) \
  --out $(BUILD)/test --known $(KNOWN_ISSUES)

test: $(MANIFEST)
	@$(call run_manifest,$(MANIFEST))

regress: regress-test mutants-all mutants-eqy

regress-test: $(REGRESS_MANIFEST)
	@$(call run_manifest,$(REGRESS_MANIFEST))

# Elaboration

.PHONY: elab-full elab-layout
elab: elab-full elab-layout

elab-full:
	@missing=$$( $(full_sources) ) || { echo "FAIL  elab $(TOP)  ($$missing)"; exit 1; }
	@$(in_tree) $(ELAB_RUN) --top $(TOP) --files $(RTL_LIST) --models $(MODEL_LIST) --out $(CURDIR)/$(BUILD)/elab/full

elab-layout:
	@missing=$$( $(layout_sources) ) || { echo "FAIL  elab $(TOP) layout size  ($$missing)"; exit 1; }
	@$(in_tree) $(ELAB_RUN) --top $(TOP) --files $(RTL_LIST) --models $(MODEL_LIST) --params $(LAYOUT_PARAMS) \
	  --out $(CURDIR)/$(BUILD)/elab/layout

# Mutants

# make mutants runs the rows of the ci tier against the CI tier's tests, so that
# a ci row naming a test of make regress alone is reported, not run.
mutants_run = python3 scripts/mutants_run --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" \
  --hook $(SIM_RUN) --jobs $(JOBS) --out $(BUILD)/mutants

mutants: $(MANIFEST)
	@python3 scripts/mutants_check $(MUTANT_TABLE)
	@$(mutants_run) --tier ci --manifest $(MANIFEST)

mutants-all: $(REGRESS_MANIFEST)
	@python3 scripts/mutants_check $(MUTANT_TABLE)
	@$(mutants_run) --manifest $(REGRESS_MANIFEST)

# Synthesis

synth_spec = $(if $(filter full,$(1)),full:$(TOP),$(if $(filter layout,$(1)),layout:$(TOP):$(LAYOUT_PARAMS),$(1):$(1)))

synth:
	@$(call require_file,$(RTL_LIST)) && $(call require_file,$(LAYOUT_PARAMS)) && $(call require_file,$(SDC))
	@$(in_tree) $(SYNTH_RUN) --files $(RTL_LIST) --sdc $(SDC) --platform $(ASAP7_PLATFORM) \
	  --out $(CURDIR)/$(BUILD)/synth $(foreach run,$(SYNTH_RUNS),--run $(call synth_spec,$(run))) \
	  $(foreach unit,$(SYNTH_UNIT_SDC),--unit-sdc $(unit)=syn/$(unit).sdc)

# One run of the above alone, such as RUN=sur_thr:sur_thr SYNTH_SDC=syn/sur_thr.sdc
# for a unit under the budget the chip gives it, or RUN=full:sur_top with a
# longer SYNTH_TIMEOUT in seconds.
SYNTH_SDC ?= $(SDC)
synth-one:
	@test -n "$(RUN)" || { echo "synth-one: give RUN=NAME:TOP[:PARAMS.f]"; exit 1; }
	@$(call require_file,$(RTL_LIST)) && $(call require_file,$(SYNTH_SDC))
	@$(in_tree) $(SYNTH_RUN) $(if $(SYNTH_TIMEOUT),--timeout $(SYNTH_TIMEOUT)) $(if $(SYNTH_STAGES),--stages) --files $(RTL_LIST) \
	  --sdc $(SYNTH_SDC) --platform $(ASAP7_PLATFORM) --out $(CURDIR)/$(BUILD)/synth-one/$(firstword $(subst :, ,$(RUN))) \
	  --run $(RUN)

# Gate-level simulation of a synthesized or routed netlist (outside CI)
#
# The netlist's top is renamed and wrapped by dv/gate/sur_top_gate.sv, so that
# tb_top runs unchanged with the ASAP7 cell models and the macro models.
# GATE_PARAMS gives the table sizes the netlist was built with, for the
# testbench to model, and is empty for a full-size netlist. The default netlist
# is that of make synth SYNTH_RUNS=layout.
GATE_NETLIST ?= $(BUILD)/synth/layout/netlist.v
GATE_TOP     ?= $(TOP)
GATE_PARAMS  ?= $(LAYOUT_PARAMS)
GATE_TESTS   ?= gate_reset_x gate_sanitizer
GATE_TIMEOUT ?= 7200
GATE_JOBS    ?= 2
GATE         := $(BUILD)/gate
GATE_CELLS    = $(sort $(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*_RVT_*.v)) $(ASAP7_PLATFORM)/verilog/stdcell/empty.v
gate_sizes    = $(if $(GATE_PARAMS),$(shell grep -o -- '-G[A-Z_]*=[0-9]*' $(GATE_PARAMS)))

# Start from X: reset and the control outputs, with every input unknown until reset
gate_reset_x_TOP   := tb_gate_reset
gate_reset_x_FILES := $(GATE)/reset.f
gate_reset_x_ARGS   = $(GATE_SIM_ARGS) $(gate_sizes)

# One top-level test of the testbench on the netlist
gate_sanitizer_TOP   := tb_top
gate_sanitizer_FILES := $(GATE)/tb.f
gate_sanitizer_C     := dv/c/sur_dpi.c
gate_sanitizer_ARGS   = $(GATE_SIM_ARGS) +test=sanitizer $(gate_sizes)

gate_row = $(1)$(tab)$($(1)_TOP)$(tab)$(CURDIR)/$($(1)_FILES)$(tab)$($(1)_C)$(tab)1$(tab)$(GATE_TIMEOUT)$(tab)$(tab)$($(1)_ARGS)

$(GATE):
	@mkdir -p $@

.PHONY: gate-sim
gate-sim: | $(GATE)
	@$(call require_file,$(GATE_NETLIST))$(if $(GATE_PARAMS), && $(call require_file,$(GATE_PARAMS)))
	@test -n "$(wildcard $(ASAP7_PLATFORM)/verilog/stdcell/*_RVT_*.v)" || { echo "no cell models in $(ASAP7_PLATFORM)"; exit 1; }
	@sed -E 's/^module $(GATE_TOP)\b/module sur_top_netlist/' $(GATE_NETLIST) > $(GATE)/netlist.v
	@grep -q '^module sur_top_netlist\b' $(GATE)/netlist.v || { echo "FAIL  gate-sim: no module $(GATE_TOP) in $(GATE_NETLIST)"; exit 1; }
	$(file >$(GATE)/netlist.f,+incdir+rtl/include$(newline)-f dv/models/models.f)
	$(foreach f,$(GATE_CELLS) $(CURDIR)/$(GATE)/netlist.v dv/gate/sur_top_gate.sv,$(file >>$(GATE)/netlist.f,$(f)))
	$(file >$(GATE)/reset.f,-f $(CURDIR)/$(GATE)/netlist.f$(newline)dv/gate/tb_gate_reset.sv)
	$(file >$(GATE)/tb.f,+incdir+rtl/include$(newline)+incdir+dv/tb$(newline)+define+SUR_MEM_PATHS_STUB)
	$(file >>$(GATE)/tb.f,-f $(CURDIR)/$(GATE)/netlist.f)
	$(foreach f,dv/tb/sur_tb_if.sv dv/tb/sur_tb_pkg.sv dv/tb/tb_top.sv,$(file >>$(GATE)/tb.f,$(f)))
	$(file >$(GATE)/manifest.tsv)
	$(foreach t,$(GATE_TESTS),$(file >>$(GATE)/manifest.tsv,$(call gate_row,$(t))))
	@python3 scripts/run_tests --manifest $(GATE)/manifest.tsv --hook $(SIM_RUN) --jobs $(GATE_JOBS) \
	  --out $(GATE)/test --known $(KNOWN_ISSUES)

# Equivalence of netlists to the RTL (outside CI)
#
# eq-synth synthesizes each unit of EQ_UNITS with its inner stages kept and
# proves each netlist. eq-one proves one netlist, such as that of the layout:
# make eq-one EQ_NAME=layout EQ_TOP=sur_top EQ_NETLIST=... [EQ_STAGES=...]
# [EQ_PARAMS=syn/layout_params.f] [EQ_IGNORE="TAPCELL_ASAP7_75t_R ..."]
EQ_UNITS   ?= $(SYNTH_UNITS)
EQ_BUDGET  ?= 3600
EQ_SYNTH_TIMEOUT ?= 3600
EQ_CLOCKS  ?= clk
EQ         := $(BUILD)/eq
eq_command  = $(EQ_RUN) --files $(RTL_LIST) --platform $(ASAP7_PLATFORM) --budget $(EQ_BUDGET) \
  $(foreach clock,$(EQ_CLOCKS),--clock $(clock))

.PHONY: eq-synth eq-one
eq-synth:
	@$(call require_file,$(RTL_LIST)) && $(call require_file,$(SDC))
	@$(in_tree) $(SYNTH_RUN) --timeout $(EQ_SYNTH_TIMEOUT) --stages --files $(RTL_LIST) --sdc $(SDC) --platform $(ASAP7_PLATFORM) \
	  --out $(CURDIR)/$(EQ)/synth $(foreach unit,$(EQ_UNITS),--run $(unit):$(unit)) \
	  $(foreach unit,$(SYNTH_UNIT_SDC),--unit-sdc $(unit)=syn/$(unit).sdc) || \
	  echo "      a unit missed timing or failed; its proof below fails if it has no netlist"
	@failed=0; for unit in $(EQ_UNITS); do \
	  $(eq_command) --name $$unit --top $$unit --netlist $(EQ)/synth/$$unit/netlist.v \
	    --stages $(EQ)/synth/$$unit/stages --out $(EQ)/$$unit || failed=1; \
	done; exit $$failed

eq-one:
	@test -n "$(EQ_NAME)" -a -n "$(EQ_TOP)" -a -n "$(EQ_NETLIST)" || { echo "eq-one: give EQ_NAME, EQ_TOP and EQ_NETLIST"; exit 1; }
	@$(eq_command) --name $(EQ_NAME) --top $(EQ_TOP) --netlist $(EQ_NETLIST) --out $(EQ)/$(EQ_NAME) \
	  $(if $(EQ_STAGES),--stages $(EQ_STAGES)) $(if $(EQ_PARAMS),--params $(EQ_PARAMS)) \
	  $(foreach cell,$(EQ_IGNORE),--ignore-cell $(cell))

# Layout

# Every unit is laid out, each at the depths of pnr/params/BLOCK.f if there
# is one and at full size otherwise. The longest layouts come first, so that
# PNR_JOBS blocks at a time end close together.
PNR_HOME   := pnr
PNR_BLOCKS ?= sur_exp sur_wot sur_wsh sur_thr sur_arith sur_vdt sur_map sur_csr sur_tbl sur_ing sur_evt
PNR_JOBS   ?= 2
PNR_CORES  ?= 3
PNR_OUT     = $(BUILD)/pnr/$(1)
pnr_params  = $(wildcard $(PNR_HOME)/params/$(1).f)
pnr_sdc     = $(or $(wildcard syn/$(1).sdc),$(SDC))
pnr_result  = $(call PNR_OUT,$(1))/results/asap7/$(1)/base

# A unit with folders pnr/BLOCK/PART/config.mk is laid out by parts. Each part
# is a module that synthesis keeps as an instance, named MODULE__HASH by its
# parameters (pnr/params/PART.f). The parts are laid out first, and the unit
# is then synthesized with them as instances and laid out around them.
pnr_parts   = $(notdir $(patsubst %/config.mk,%,$(wildcard $(PNR_HOME)/$(1)/*/config.mk)))
pnr_module  = $(firstword $(subst __, ,$(1)))
pnr_boxed   = $(sort $(foreach part,$(call pnr_parts,$(1)),$(call pnr_module,$(part))))
pnr_config  = $(CURDIR)/$(PNR_HOME)/$(if $(call pnr_parts,$(1)),$(1)/)config.mk
pnr_part    = $(call PNR_OUT,$(1))/results/asap7/$(1)_$(2)/base
paren      := (
pnr_rename  = sed 's/^module $(1) *$(paren)/module $(2)$(paren)/' $(3) > $(4)
pnr_flow    = $(in_tree) $(MAKE) -j1 -f $(FLOW_DIR)/Makefile DESIGN_CONFIG=$(call pnr_config,$(BLOCK)) \
  BLOCK=$(BLOCK) PNR_HOME=$(CURDIR)/$(PNR_HOME) WORK_HOME=$(CURDIR)/$(call PNR_OUT,$(BLOCK)) \
  PNR_NETLIST=$(CURDIR)/$(call PNR_OUT,$(BLOCK))/synth/$(BLOCK)/netlist.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# A block that fails still lets the others run, and then fails make pnr. The
# flow of one block runs its steps one after another (-j1), because its
# rules name some outputs of a step without a rule of their own.
pnr:
	@status=0; $(MAKE) -j$(PNR_JOBS) $(addprefix pnr-block-,$(PNR_BLOCKS)) || status=1; \
	  $(MAKE) pnr-table || status=1; exit $$status

pnr-block-%:
	@$(MAKE) pnr-one BLOCK=$*

pnr-one: pnr-layout
	@$(MAKE) pnr-equiv BLOCK=$(BLOCK)
	@python3 $(PNR_HOME)/pnr_table --build $(BUILD)/pnr $(BLOCK)

pnr-layout:
	@test -n "$(BLOCK)" || { echo "pnr-layout: give BLOCK=NAME"; exit 1; }
	@$(call require_file,$(RTL_LIST)) && $(call require_file,$(call pnr_sdc,$(BLOCK)))
	@rm -rf $(call PNR_OUT,$(BLOCK))
	@$(if $(call pnr_parts,$(BLOCK)),$(MAKE) --no-print-directory pnr-parts BLOCK=$(BLOCK))
	@$(in_tree) $(SYNTH_RUN) --stages --files $(RTL_LIST) --sdc $(call pnr_sdc,$(BLOCK)) --platform $(ASAP7_PLATFORM) \
	  $(foreach module,$(call pnr_boxed,$(BLOCK)),--blackbox $(BLOCK)=$(module)) \
	  --out $(CURDIR)/$(call PNR_OUT,$(BLOCK))/synth --run $(BLOCK):$(BLOCK)$(addprefix :,$(call pnr_params,$(BLOCK)))
	@echo "      layout of $(BLOCK) in $(call PNR_OUT,$(BLOCK))/flow.log"
	@start=$$(date +%s); \
	  ( $(pnr_flow) ) > $(call PNR_OUT,$(BLOCK))/flow.log 2>&1; \
	  status=$$?; echo "$$(( $$(date +%s) - start ))" > $(call PNR_OUT,$(BLOCK))/flow.seconds; \
	  test $$status -eq 0 || { echo "FAIL  layout $(BLOCK)  (flow exit $$status, $(call PNR_OUT,$(BLOCK))/flow.log)"; exit 1; }

# Parts of a unit: synthesis of each, its top renamed to the part, then the
# layouts and abstracts by the flow's own target. The flow's rule for a part
# also asks for a typical view, which a layout at two corners does not write,
# and lays the part out again while it is missing. A link to the slow view
# stands in for it, which no step reads, because each corner of the unit reads
# its own view (pnr/BLOCK/config.mk).
pnr-parts:
	@$(in_tree) $(SYNTH_RUN) --stages --files $(RTL_LIST) --sdc $(SDC) --platform $(ASAP7_PLATFORM) \
	  --out $(CURDIR)/$(call PNR_OUT,$(BLOCK))/synth \
	  $(foreach part,$(call pnr_parts,$(BLOCK)),--run $(part):$(call pnr_module,$(part)):$(PNR_HOME)/params/$(part).f)
	@$(foreach part,$(call pnr_parts,$(BLOCK)),$(call pnr_rename,$(call pnr_module,$(part)),$(part),\
	  $(call PNR_OUT,$(BLOCK))/synth/$(part)/netlist.v,$(call PNR_OUT,$(BLOCK))/synth/$(part)/block.v) &&) true
	@echo "      layout of the parts of $(BLOCK) in $(call PNR_OUT,$(BLOCK))/flow-parts.log"
	@start=$$(date +%s); \
	  ( $(pnr_flow) build_macros ) > $(call PNR_OUT,$(BLOCK))/flow-parts.log 2>&1; \
	  status=$$?; echo "$$(( $$(date +%s) - start ))" > $(call PNR_OUT,$(BLOCK))/flow-parts.seconds; \
	  test $$status -eq 0 || { echo "FAIL  layout of the parts of $(BLOCK)  (flow exit $$status)"; exit 1; }
	@$(foreach part,$(call pnr_parts,$(BLOCK)),ln -sfn $(part)_WC.lib $(call pnr_part,$(BLOCK),$(part))/$(part)_typ.lib &&) true

# Each part is proved against its module with its parameters, under the name
# of the module again, and the unit with the parts compared at their pins.
pnr-equiv:
	@test -n "$(BLOCK)" || { echo "pnr-equiv: give BLOCK=NAME"; exit 1; }
	@status=0; \
	  $(foreach part,$(call pnr_parts,$(BLOCK)),mkdir -p $(call PNR_OUT,$(BLOCK))/routed; \
	    $(call pnr_rename,$(part),$(call pnr_module,$(part)),$(call pnr_part,$(BLOCK),$(part))/6_final.v,\
	      $(call PNR_OUT,$(BLOCK))/routed/$(part).v); \
	    $(eq_command) --x-free --name $(BLOCK)_$(part) --top $(call pnr_module,$(part)) \
	      --params $(PNR_HOME)/params/$(part).f --netlist $(call PNR_OUT,$(BLOCK))/routed/$(part).v \
	      --stages $(call PNR_OUT,$(BLOCK))/synth/$(part)/stages --out $(call PNR_OUT,$(BLOCK))/equiv_$(part) || status=1;) \
	  $(eq_command) --x-free --name $(BLOCK) --top $(BLOCK) $(addprefix --params ,$(call pnr_params,$(BLOCK))) \
	    $(addprefix --blackbox ,$(call pnr_boxed,$(BLOCK))) \
	    --netlist $(call pnr_result,$(BLOCK))/6_final.v --stages $(call PNR_OUT,$(BLOCK))/synth/$(BLOCK)/stages \
	    --out $(call PNR_OUT,$(BLOCK))/equiv || status=1; \
	  exit $$status

pnr-table:
	@python3 $(PNR_HOME)/pnr_table --build $(BUILD)/pnr $(PNR_BLOCKS)
