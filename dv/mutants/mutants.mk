# ==============================================================================
# mutants.mk : mutation run of the RTL tests
# ==============================================================================

# Units whose rows run; empty runs every row
MUTANT_UNITS   ?=
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 900

.PHONY: mutants mutants-draw

mutants: venv mutant-proofs
	@PATH=$(VENV_BIN):$$PATH $(VENV_BIN)/python dv/mutants/run.py --units "$(MUTANT_UNITS)" \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --seed $(SEED)

# The table is drawn once; this adds MUTANT_ADD rows to it
MUTANT_ADD ?= 0
mutants-draw:
	@$(PYTHON) dv/mutants/draw.py $(if $(filter-out 0,$(MUTANT_ADD)),--add $(MUTANT_ADD))
