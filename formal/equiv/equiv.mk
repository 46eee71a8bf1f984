# ==============================================================================
# equiv.mk : equivalence proofs of surviving mutants
# ==============================================================================
EQUIV_DIR   = formal/equiv
EQUIV_BUILD = $(abspath build/equiv)
TAG_SOURCES = rtl/pjt_tag_schedule.sv rtl/pjt_tag_weights.sv rtl/pjt_tag_operands.sv \
              rtl/pjt_tag_mac_array.sv rtl/pjt_tag_combine.sv rtl/pjt_tag_requant.sv rtl/pjt_tag.sv

.PHONY: mutant-proofs mutant-copies

# Renamed mutant copies
mutant-copies:
	@python3 $(EQUIV_DIR)/make_copies.py m24 --out $(EQUIV_BUILD)/m24 --files $(TAG_SOURCES)
	@python3 $(EQUIV_DIR)/make_copies.py m01 --out $(EQUIV_BUILD)/m01 --files rtl/pjt_link_read.sv
	@python3 $(EQUIV_DIR)/make_copies.py m20 --out $(EQUIV_BUILD)/m20 --files rtl/pjt_seed.sv
	@python3 $(EQUIV_DIR)/make_copies.py m26 --out $(EQUIV_BUILD)/m26 --files $(TAG_SOURCES)

# Any failed, undecided or broken proof stops the target
mutant-proofs: mutant-copies
	@rm -rf $(EQUIV_BUILD)/proofs
	@mkdir -p $(EQUIV_BUILD)/proofs
	cd $(EQUIV_DIR) && sby -f -d $(EQUIV_BUILD)/proofs/m24 m24.sby
	cd $(EQUIV_DIR) && sby -f -d $(EQUIV_BUILD)/proofs/m01 m01.sby
	cd $(EQUIV_DIR) && sby -f -d $(EQUIV_BUILD)/proofs/m20 m20.sby
	cd $(EQUIV_DIR) && sby -f --prefix $(EQUIV_BUILD)/proofs/m26 m26.sby
	@for status in $(EQUIV_BUILD)/proofs/*/status; do \
	  grep -q '^PASS' $$status || { echo "$$status: $$(cat $$status)"; exit 1; }; done
	@echo "mutant proofs: all passed"
