# Line, branch and cover-point coverage of the suite's tests under Verilator

COVERAGE_FILES   := dv/tb/sur_tb.f
COVERAGE_EXCLUDE := dv/tb/coverage_exclude.tsv
COVERAGE_GOAL    := 90
COVERAGE_TIMEOUT ?= 420
COVERAGE_JOBS    ?= $(JOBS)
COV              := $(BUILD)/cov

# Top-level tests left out. top_wash_s5 and top_place_orders run for up to 2,400 s in the suite,
# far beyond the time limit here, and so do the 32,768-order fill runs, whose smaller forms run
# here. top_wash_set_full_256 is top_wash_set_full at the layout sizes, which runs here at the
# sizes of the cover tests.
COVERAGE_LEFT_OUT := top_wash_s5 top_place_orders top_wash_set_full_256 top_fill_index_all \
  top_fill_positions_all
COVERAGE_TESTS    ?= $(filter-out $(COVERAGE_LEFT_OUT),$(foreach t,$(ALL_TESTS),$(if $(filter $(COVERAGE_FILES),$($(t)_FILES)),$(t))))

# The XOR networks of sur_crc32 and sur_ecc_enc are continuous assignments, which have no line
# or branch points, so their unit tests also run with toggle coverage, read for those two only.
COVERAGE_UNIT_TESTS ?= mem_crc mem_ecc
COVERAGE_TOGGLE     := sur_crc32 sur_ecc_enc

# Table sizes of the top-level tests. Nearly all the C++ of a build is the wash store, which grows
# with WASH_SETS, so every set but one shrinks it as the suite does, to half its INDEX_SETS. Most
# tests share one set. It holds the 1,920 working orders of top_throughput_spread, and has fewer
# accounts than symbols, so that the account sweep of sur_map ends before the symbol sweep of
# sur_arith as in top_reset_sweep.
COVERAGE_SIZES := -GACCOUNTS=512 -GGROUPS=128 -GLIMITS=128 -GSYMBOLS=1024 -GORDERS=2048 -GINDEX_SETS=512 \
  -GPOS_SETS=256 -GWASH_SETS=256

# Tests that keep their own sizes: the order tables of 64 handles that top_full and its kin fill
# up, the position and index sets that top_reason_counts fills, the full-size groups and symbols
# that the wash keys of the two cover tests name, and the full size of top_wash_tag_double, which
# solves its keys for the sets of the full wash store, and of top_wash_set_full, which met
# POSITION_FULL at 64 position sets. top_locate_cmd keeps the reduced sizes of the suite, because
# among the 512 accounts of the common set only 6 pairs share both position sets of its first pair,
# and it needs 9. top_fill_positions and top_fill_wash place 2,048 positions, the nominal load of
# the 1,024 position sets of the suite and all the ways of the common set's 256, and the dense
# traffic runs name accounts and symbols up to 1,023. top_wbuf_coalesce needs 57 pairs whose two
# position sets lie in bank 0 and are taken by no other pair, and among the 64 such sets in each
# sub-table of the common set's 256 it found 49 and not the quiet account's eight.
COVERAGE_OWN_SIZES := top_full top_evt_recycle top_model_check top_tbl_writes top_close_reuse \
  top_index_overtaken top_reason_counts top_cover_wash top_cover_limits top_wash_tag_double \
  top_wash_set_full top_locate_cmd top_fill_positions top_fill_wash top_dense_traffic \
  top_dense_traffic_reduced top_wbuf_coalesce

# Tests that need full-size accounts, groups or symbols join the two cover tests, whose order,
# index, position and wash tables are the only ones reduced. top_dbe_recovery names accounts
# beyond 512, and top_evt_lifecycle waits until a handle comes round again, which took
# longer than the time limit at 2,048 handles. top_wash_table checks the specification's example key, which needs the full
# wash store, so it runs at full size with top_wash_tag_double, and so does top_long, which plants
# errors in order words beyond 512 handles.
COVERAGE_KEY_SIZES := $(filter -G%,$(top_cover_wash_ARGS))
top_dbe_recovery_COVERAGE_ARGS   := +test=dbe_recovery $(COVERAGE_KEY_SIZES)
top_evt_lifecycle_COVERAGE_ARGS  := +test=evt_lifecycle $(COVERAGE_KEY_SIZES)
top_evt_lifecycle_COVERAGE_TIMEOUT := 900
top_wash_table_COVERAGE_ARGS     := +test=wash_table

# Shortened runs. The test plan (section Coverage) gives the reason for each. top_long at full size
# took 387 s of wall time for 167 s of processor time on a loaded machine, so it gets 900 s.
top_long_COVERAGE_ARGS       := +test=long +orders=6000 +max_cycles=400000
top_long_COVERAGE_TIMEOUT    := 900
top_long_hot_COVERAGE_ARGS   := +test=long_hot +orders=6000 +max_cycles=400000 $(COVERAGE_SIZES)
top_evt_random_COVERAGE_ARGS := +test=evt_random +orders=4000 $(COVERAGE_SIZES)
top_ecc_COVERAGE_ARGS        := +test=ecc +ecc_bit_step=9 $(COVERAGE_SIZES)
top_dense_traffic_COVERAGE_TIMEOUT := 900

# Keep inlining off and loops rolled, or the gate makes hundreds of MB of C++. Keep Verilator's
# wide expansion (64 words): with --expand-limit 8 the write buffers of the wash store replicate
# their select bits one bit at a time, and the gate ran at 81 cycles per second. Expansion leaves
# one function of about 26,000 lines in the scrubber of each wash table, which gcc did not finish
# in 36 minutes at -O1, so the scrubbers are compiled at -O0 first. Settle and reset code runs
# once and is built at -O0.
#
# The converge limit is raised from Verilator's 10,000 because the read-back tasks of the table
# wrappers end with #0, and each #0 is one pass of the inactive region. The book check of top_long
# reads every POSITION way in one time step, 131,072 at full size, and stopped with DIDNOTCONVERGE.
COVERAGE_VERILATOR := verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style -fno-inline --unroll-count 4 --unroll-stmts 200 \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 64 --converge-limit 262144
COVERAGE_OPT       ?= -O1
COVERAGE_CXX       := OPT_FAST=$(COVERAGE_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_RUNARGS   := +verilator+error+limit+10000 +verilator+coverage+file+coverage.dat

space := $(subst ,, )
cov_top    = $(filter $(COVERAGE_FILES),$($(1)_FILES))
cov_resize = $(and $(call cov_top,$(1)),$(if $(filter $(1),$(COVERAGE_OWN_SIZES)),,yes))
cov_args   = $(or $($(1)_COVERAGE_ARGS),$(if $(call cov_resize,$(1)),$(filter-out -G%,$($(1)_ARGS)) $(COVERAGE_SIZES),$($(1)_ARGS)))
cov_params = $(sort $(filter -G%,$(call cov_args,$(1))))
cov_flags  = $(if $(call cov_top,$(1)),,--coverage-toggle)
cov_bench  = $(if $(call cov_top,$(1)),,_$(notdir $(basename $($(1)_FILES))))
cov_key    = $($(1)_TOP)$(call cov_bench,$(1))$(subst $(space),,$(subst =,,$(subst -G,_,$(call cov_params,$(1)))))
cov_seeds  = $(or $($(1)_SEEDS),1)
cov_runs   = $(foreach s,$(call cov_seeds,$(1)),$(COV)/run/$(1)/seed$(s)/result)
COVERAGE_ALL  := $(COVERAGE_TESTS) $(COVERAGE_UNIT_TESTS)
COVERAGE_KEYS := $(sort $(foreach t,$(COVERAGE_ALL),$(call cov_key,$(t))))
COVERAGE_RUNS := $(foreach t,$(COVERAGE_ALL),$(call cov_runs,$(t)))

# Builds and runs are kept between calls. A build is made again when a source or its command
# changes, and a run when its build or its arguments change or when it did not pass. The stamp
# files hold the command and the arguments and are written only when these change.
COVERAGE_SOURCES := $(shell find rtl dv -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.svh' \
  -o -name '*.f' -o -name '*.c' -o -name '*.h' \))
cov_build_cmd = $(COVERAGE_VERILATOR) $(call cov_flags,$(1)) --top-module $($(1)_TOP) -f $($(1)_FILES) $($(1)_C) \
  $(call cov_params,$(1)) $(COVERAGE_CXX)
cov_run_cmd   = $(filter-out -G%,$(call cov_args,$(1))) +verilator+seed+$(2) $(COVERAGE_RUNARGS) \
  $(if $($(1)_RANDOM_START),+verilator+rand+reset+2) timeout $(or $($(1)_COVERAGE_TIMEOUT),$(COVERAGE_TIMEOUT))
cov_stamp     = printf '%s\n' '$(strip $(2))' | cmp -s - $(1) || printf '%s\n' '$(strip $(2))' > $(1);
cov_first     = $(firstword $(foreach t,$(COVERAGE_ALL),$(if $(filter $(1),$(call cov_key,$(t))),$(t))))

.PHONY: coverage coverage-start coverage-runs

coverage-start:
	@$(if $(strip $(COVERAGE_TESTS)),true,echo "FAIL  coverage: no tests of $(COVERAGE_FILES)"; exit 1)
	@$(if $(strip $(foreach t,$(COVERAGE_UNIT_TESTS),$(if $($(t)_FILES),,$(t)))),echo "FAIL  coverage: no unit test $(foreach t,$(COVERAGE_UNIT_TESTS),$(if $($(t)_FILES),,$(t)))"; exit 1,true)
	@command -v verilator >/dev/null && command -v verilator_coverage >/dev/null || \
	  { echo "FAIL  coverage: verilator or verilator_coverage is missing"; exit 1; }
	@mkdir -p $(COV)/run && rm -rf $(COV)/coverage.dat $(COV)/coverage.info $(COV)/annotated $(COV)/summary.txt
	@find $(COV)/run -name result -exec grep -L '^PASS' {} + | xargs -r rm -f
	@$(foreach k,$(COVERAGE_KEYS),$(call cov_stamp,$(COV)/$(k).cmd,$(call cov_build_cmd,$(call cov_first,$(k)))))
	@$(foreach t,$(COVERAGE_ALL),$(foreach s,$(call cov_seeds,$(t)),mkdir -p $(COV)/run/$(t)/seed$(s) && \
	  $(call cov_stamp,$(COV)/run/$(t)/seed$(s)/args,$(call cov_run_cmd,$(t),$(s)))))

coverage: coverage-start
	$(file >$(COV)/runs.tsv,$(foreach t,$(COVERAGE_ALL),$(foreach s,$(call cov_seeds,$(t)),$(t)$(tab)$(s)$(tab)$(call cov_key,$(t))$(tab)$($(t)_ARGS)$(tab)$(call cov_args,$(t))$(newline))))
	@echo "coverage: $(words $(COVERAGE_KEYS)) builds and $(words $(COVERAGE_RUNS)) runs of $(words $(COVERAGE_ALL)) tests, $(COVERAGE_JOBS) jobs"
	@start=$$(date +%s); $(MAKE) -j$(COVERAGE_JOBS) coverage-runs; \
	  python3 scripts/coverage_report --runs $(COV)/runs.tsv --cov $(COV) --exclude $(COVERAGE_EXCLUDE) \
	    --known $(KNOWN_ISSUES) --toggle "$(COVERAGE_TOGGLE)" --goal $(COVERAGE_GOAL) --left-out "$(COVERAGE_LEFT_OUT)" \
	    --seconds $$(( $$(date +%s) - start ))

# Runs are made set by set: the common set first, because it holds most tests, then the full
# size, the longest build, and the rest. Make starts a build when the first run of its set comes
# up, so with two jobs the two long builds start together.
COVERAGE_FIRST := $(call cov_key,top_sanitizer) $(call cov_key,top_wash_table)
COVERAGE_ORDER := $(COVERAGE_FIRST) $(filter-out $(COVERAGE_FIRST),$(COVERAGE_KEYS))
COVERAGE_RUNS_ORDERED := $(foreach k,$(COVERAGE_ORDER),$(foreach t,$(COVERAGE_ALL),$(if $(filter $(k),$(call cov_key,$(t))),$(call cov_runs,$(t)))))

coverage-runs: $(COVERAGE_RUNS_ORDERED)

# One build per testbench and parameter set. A unit testbench is named by its file list as well,
# because some unit tests give their sizes there. The build log ends with Verilator's own figures
# and the processor time of the C++ compile. The -O0 objects need the precompiled header's
# source under the name of the -O1 header, which they cannot use. The copy keeps the header's
# time, so that a build resumed after a stop compiles only the objects still missing.
define coverage_build
$(COV)/$(1)/$($(2)_TOP): $(COV)/$(1).cmd $(COVERAGE_SOURCES)
	@mkdir -p $(COV)/$(1)
	@start=$$$$(date +%s); \
	if $(COVERAGE_VERILATOR) $(call cov_flags,$(2)) --top-module $($(2)_TOP) -f $($(2)_FILES) $($(2)_C) \
	     $(call cov_params,$(2)) -LDFLAGS -lz --Mdir $(COV)/$(1) -o $($(2)_TOP) > $(COV)/$(1).log 2>&1 && \
	   scrubbers=$$$$(cd $(COV)/$(1) && ls | sed -n 's/^\(V$($(2)_TOP)_sur_tbl_scrub__.*__[0-9]*\)\.cpp$$$$/\1.o/p') && \
	   cp -p $(COV)/$(1)/V$($(2)_TOP)__pch.h $(COV)/$(1)/V$($(2)_TOP)__pch.h.fast && \
	   { [ -z "$$$$scrubbers" ] || /usr/bin/time -f 'c++ -O0 %e s wall, %U s user' -a -o $(COV)/$(1).log \
	     $$(MAKE) -C $(COV)/$(1) -f V$($(2)_TOP).mk $(COVERAGE_CXX) OPT_FAST=-O0 $$$$scrubbers >> $(COV)/$(1).log 2>&1; } && \
	   /usr/bin/time -f 'c++ %e s wall, %U s user' -a -o $(COV)/$(1).log \
	     $$(MAKE) -C $(COV)/$(1) -f V$($(2)_TOP).mk $(COVERAGE_CXX) >> $(COV)/$(1).log 2>&1; then \
	  echo "ok    build $(1)  $$$$(( $$$$(date +%s) - start )) s"; \
	else \
	  echo "FAIL  build $(1)  ($(COV)/$(1).log)"; grep -m 10 -E '^%Error|error:' $(COV)/$(1).log | sed 's/^/      /'; \
	  exit 1; \
	fi
endef
$(foreach k,$(COVERAGE_KEYS),$(eval $(call coverage_build,$(k),$(call cov_first,$(k)))))

# One run per test and seed. The result file holds PASS or FAIL with the time or the reason. The
# data of an earlier run is removed first, because a run that aborts writes none.
# A random start state is Verilator's own: every variable at a random value drawn from the seed.
define coverage_run
$(COV)/run/$(1)/seed$(2)/result: $(COV)/$(call cov_key,$(1))/$($(1)_TOP) $(COV)/run/$(1)/seed$(2)/args
	@mkdir -p $$(@D)
	@cd $$(@D) && rm -f coverage.dat && start=$$$$(date +%s); \
	timeout $(or $($(1)_COVERAGE_TIMEOUT),$(COVERAGE_TIMEOUT)) $(CURDIR)/$(COV)/$(call cov_key,$(1))/$($(1)_TOP) \
	  $(filter-out -G%,$(call cov_args,$(1))) +verilator+seed+$(2) $(COVERAGE_RUNARGS) \
	  $(if $($(1)_RANDOM_START),+verilator+rand+reset+2) > run.log 2>&1; code=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); errors=$$$$(grep -c '^%Error' run.log); \
	if [ $$$$code = 124 ]; then result="FAIL timeout after $$$$seconds s"; \
	elif [ $$$$code != 0 ] || [ $$$$errors != 0 ]; then result="FAIL exit $$$$code, $$$$errors error(s)"; \
	elif ! grep -qxE '\s*TEST PASSED\s*' run.log; then result="FAIL no 'TEST PASSED' line"; \
	elif [ ! -s coverage.dat ]; then result="FAIL no coverage data"; \
	else result="PASS $$$$seconds s"; fi; \
	echo "$$$$result" > result; echo "$$$${result%% *}  $(1) seed $(2)  $$$${result#* }"
endef
$(foreach t,$(COVERAGE_ALL),$(foreach s,$(call cov_seeds,$(t)),$(eval $(call coverage_run,$(t),$(s)))))
