# Property proofs at reduced sizes

FORMAL_DIR    := dv/formal/props
FORMAL_PROOFS := secded ecc_q wot_free wot_alloc tbl evt vdt
FORMAL_JOBS   ?= 2
FORMAL_LIMIT  ?= 1200

# One line per proof. A proof passes only on the summary line of SymbiYosys,
# so a missing tool, a time-out or an undecided engine fails it.
.PHONY: formal
formal:
	@command -v sby > /dev/null && command -v yosys-abc > /dev/null && command -v yices-smt2 > /dev/null || \
	  { echo "FAIL  formal: sby, yosys-abc or yices-smt2 is missing"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(FORMAL_JOBS) -I PROOF sh -c \
	  'start=$$(date +%s); \
	   TMPDIR=/tmp timeout $(FORMAL_LIMIT) sby -f -d $(BUILD)/formal/PROOF $(FORMAL_DIR)/PROOF.sby \
	     > $(BUILD)/formal/PROOF.log 2>&1; \
	   took=$$(( $$(date +%s) - start )); \
	   engine=$$(sed -n "/^\[engines\]/{n;p;}" $(FORMAL_DIR)/PROOF.sby); \
	   depth=$$(sed -n "s/^depth //p" $(FORMAL_DIR)/PROOF.sby); \
	   case "$$(sed -n "s/^mode //p" $(FORMAL_DIR)/PROOF.sby)" in \
	     bmc) engine="$$engine, bounded to depth $$depth";; \
	     *) engine="$$engine, full proof";; \
	   esac; \
	   if grep -qF "DONE (PASS, rc=0)" $(BUILD)/formal/PROOF.log; then \
	     echo "ok    formal PROOF  ($$engine, $${took} s)"; \
	   else \
	     echo "FAIL  formal PROOF  ($$engine, $${took} s, $(BUILD)/formal/PROOF.log)"; exit 1; \
	   fi' \
	  && echo "formal: all $(words $(FORMAL_PROOFS)) proved" \
	  || { echo "formal: not all proved"; exit 1; }
