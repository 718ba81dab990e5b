# Line, branch and covergroup coverage of the top-level tests under Verilator (outside CI)

COVERAGE_TESTS    ?= top_sanitizer top_reasons top_random top_review top_ecc
COVERAGE_OPT      ?= -O1
COVERAGE_MANIFEST := $(BUILD)/cov/manifest.tsv

.PHONY: coverage
coverage: | $(BUILD)/cov
	$(file >$(COVERAGE_MANIFEST),$(foreach t,$(COVERAGE_TESTS),$(call test_row,$(t))$(newline)))
	@python3 scripts/coverage_report --manifest $(COVERAGE_MANIFEST) --tests "$(COVERAGE_TESTS)" \
	  --build $(BUILD)/cov --out $(BUILD)/coverage --jobs $(JOBS) --opt=$(COVERAGE_OPT)

$(BUILD)/cov:
	@mkdir -p $@
