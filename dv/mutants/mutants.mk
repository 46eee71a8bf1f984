# ==============================================================================
# mutants.mk : mutation run of the RTL tests
# ==============================================================================

# Units whose rows run; empty runs every row
MUTANT_UNITS   ?=
MUTANT_TIMEOUT ?= 900

# Test modules whose rows start first, the longest first
MUTANT_FIRST ?= test_top_registers test_bdt_registers test_link test_bdt_random test_tag test_top_corners

MUTANT_PY = PATH=$(VENV_BIN):$$PATH $(VENV_BIN)/python dv/mutants/run.py --units "$(MUTANT_UNITS)" \
            --first "$(MUTANT_FIRST)" --build $(BUILD)

.PHONY: mutants mutants-draw

# The proofs and every row run side by side in one sub-make, the proofs first
# because m24 alone takes about a quarter of an hour.
mutants: venv
	@rm -rf $(EQUIV_PROOFS_DIR) $(BUILD)/mutants
	@mkdir -p $(BUILD)/mutants
	@rows=$$($(MUTANT_PY) --list) || { echo "$$rows"; exit 1; }; \
	  $(call timed,mutants) $(MAKE) --no-print-directory -k $(PARALLEL) \
	    $(addprefix mutant-proof-,$(EQUIV_PROOFS)) $$(printf ' mutant-run-%s' $$rows); \
	  status=$$?; \
	  $(MUTANT_PY) --report --proofs $(EQUIV_PROOFS_DIR) || status=1; \
	  exit $$status

mutant-run-%: venv
	@$(MUTANT_PY) --run $* --timeout $(MUTANT_TIMEOUT) --seed $(SEED)

# The table is drawn once; this adds MUTANT_ADD rows to it
MUTANT_ADD ?= 0
mutants-draw:
	@$(PYTHON) dv/mutants/draw.py $(if $(filter-out 0,$(MUTANT_ADD)),--add $(MUTANT_ADD))
