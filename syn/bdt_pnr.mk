# ==============================================================================
# bdt_pnr.mk : classifier layouts, equivalence and gate-level checks
# ==============================================================================
BDT_PNR_LAYOUTS = $(filter pjt_bdt_%,$(PNR_LAYOUTS))

BDT_PNR_STEPS   = synth-bdt pnr-layout-bdt pnr-equiv-bdt gate-sim-bdt gate-reset-x-bdt \
                  gate-reset-table-bdt

.PHONY: pnr-bdt pnr-layout-bdt pnr-check-bdt pnr-equiv-bdt

# ------------------------------------------------------------------------------
# Layouts and their checks
# ------------------------------------------------------------------------------
pnr-layout-bdt:
	@$(MAKE) --no-print-directory pnr-layout PNR_LAYOUTS="$(BDT_PNR_LAYOUTS)"

pnr-check-bdt:
	$(PNR_CHECK) $(PNR_BUILD) $(BDT_PNR_LAYOUTS)

# pnr-equiv clears its folder first, so the classifier gets a folder of its own
pnr-equiv-bdt:
	@$(MAKE) --no-print-directory pnr-equiv PNR_LAYOUTS="$(BDT_PNR_LAYOUTS)" \
	  PNR_EQUIV_BUILD=$(BUILD)/pnr_equiv_bdt

# ------------------------------------------------------------------------------
# Sign-off
# ------------------------------------------------------------------------------
pnr-bdt: venv
	$(call run_steps,pnr-bdt,$(BDT_PNR_STEPS))
