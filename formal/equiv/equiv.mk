# ==============================================================================
# equiv.mk : equivalence proofs of surviving mutants
# ==============================================================================
EQUIV_DIR        = formal/equiv
EQUIV_BUILD      = $(abspath build/equiv)
EQUIV_PROOFS_DIR = $(abspath $(BUILD))/equiv/proofs
TAG_SOURCES      = rtl/pjt_tag_schedule.sv rtl/pjt_tag_weights.sv rtl/pjt_tag_operands.sv \
                   rtl/pjt_tag_mac_array.sv rtl/pjt_tag_combine.sv rtl/pjt_tag_requant.sv rtl/pjt_tag.sv

# The longest first
EQUIV_PROOFS = m24 m26 m01 m20 m44 m33 m37 m42 m60 m72 m91

EQUIV_FILES_m24 = $(TAG_SOURCES)
EQUIV_FILES_m01 = rtl/pjt_link_read.sv
EQUIV_FILES_m20 = rtl/pjt_seed.sv
EQUIV_FILES_m26 = $(TAG_SOURCES)
EQUIV_FILES_m33 = rtl/pjt_bdt_engine.sv
EQUIV_FILES_m37 = rtl/pjt_bdt_input_read.sv
EQUIV_FILES_m42 = rtl/pjt_bdt_merge.sv
EQUIV_FILES_m44 = rtl/pjt_bdt_merge_network.sv
EQUIV_FILES_m60 = rtl/pjt_bdt_score.sv
EQUIV_FILES_m72 = rtl/pjt_pf_link.sv
EQUIV_FILES_m91 = rtl/pjt_pf_vertex.sv

.PHONY: mutant-proofs mutant-copies

# Renamed mutant copies, where the proof files expect them
mutant-copies: $(addprefix mutant-copy-,$(EQUIV_PROOFS))

mutant-copy-%:
	@python3 $(EQUIV_DIR)/make_copies.py $* --out $(EQUIV_BUILD)/$* --files $(EQUIV_FILES_$*) > /dev/null

# A proof writes its own copy instead of taking it as a prerequisite, because
# a parallel make passes over a goal whose prerequisite is still running and
# comes back to it only after every later goal has started. Every task of the
# proof must exit 0 with a status of PASS.
mutant-proof-%:
	@mkdir -p $(EQUIV_PROOFS_DIR)
	@python3 $(EQUIV_DIR)/make_copies.py $* --out $(EQUIV_BUILD)/$* --files $(EQUIV_FILES_$*) > /dev/null
	@prefix=$(EQUIV_PROOFS_DIR)/$*; \
	  start=$$(date +%s); \
	  ( cd $(EQUIV_DIR) && sby -f --prefix $$prefix $*.sby ) > $$prefix.log 2>&1; rc=$$?; \
	  statuses=$$(cat $$prefix/status $${prefix}_*/status 2>/dev/null | awk '{ print $$1 }' | sort -u | tr '\n' ' '); \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && [ "$$statuses" = "PASS " ]; then \
	    echo "mutant proof $*: PASS ($$seconds s)"; \
	  else \
	    echo "mutant proof $*: FAIL (exit $$rc, status $${statuses:-none}, $$seconds s)"; \
	    tail -8 $$prefix.log; \
	    exit 1; \
	  fi

mutant-proofs:
	@rm -rf $(EQUIV_PROOFS_DIR)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix mutant-proof-,$(EQUIV_PROOFS))
	@echo "mutant proofs: all passed"
