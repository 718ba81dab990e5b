# Equivalence proofs of the mutants that no test can kill

MUTANT_PROOF_DIR := dv/formal/mutants
MUTANT_PROOFS := M003:exp_acc_history.sby M005:exp_pos_second_key.sby \
                 M007:ram_read_view.sby M009:ram_extend.eqy M009:ram_full_width.eqy \
                 M014:map_lock_view.sby M020:ram_extend.eqy \
                 M031:vdt_reject_view.sby M048:thr_kill_shift.sby \
                 M056:xid_view_reset.sby M058:wot_event_unmark.sby \
                 M064:rec_ram_decode_reset.sby M069:ecc_q_widths.sby \
                 M072:arith_notional_reset.sby M080:crc32_beat1.eqy M080:crc32_beat2.eqy \
                 M085:thr_match_reset.sby \
                 M095:wot_view_pend_link.sby M111:exp_locate_missing.sby

.PHONY: mutants-eqy
mutants-eqy:
	@printf '%s\n' $(MUTANT_PROOFS) | xargs -P $(JOBS) -I PROOF sh -c \
	  'proof=PROOF; $(MUTANT_PROOF_DIR)/prove_mutant $(MUTANT_TABLE) $${proof%%:*} \
	   $(MUTANT_PROOF_DIR)/$${proof#*:} $(BUILD)/formal/mutants'
