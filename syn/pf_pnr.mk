# ==============================================================================
# pf_pnr.mk : correlator layouts, equivalence and gate-level checks
# ==============================================================================
PF_PNR_LAYOUTS = $(filter pjt_pf_%,$(PNR_LAYOUTS))

PF_PNR_STEPS   = synth-pf pnr-layout-pf pnr-equiv-pf gate-sim-pf gate-reset-x-pf

.PHONY: pnr-pf pnr-layout-pf pnr-check-pf pnr-equiv-pf

# ------------------------------------------------------------------------------
# Layouts and their checks
# ------------------------------------------------------------------------------
pnr-layout-pf:
	@$(MAKE) --no-print-directory pnr-layout PNR_LAYOUTS="$(PF_PNR_LAYOUTS)"

pnr-check-pf:
	$(PNR_CHECK) $(PNR_BUILD) $(PF_PNR_LAYOUTS)

# pnr-equiv clears its folder first, so the correlator gets a folder of its own
pnr-equiv-pf:
	@$(MAKE) --no-print-directory pnr-equiv PNR_LAYOUTS="$(PF_PNR_LAYOUTS)" \
	  PNR_EQUIV_BUILD=$(BUILD)/pnr_equiv_pf

# ------------------------------------------------------------------------------
# Sign-off
# ------------------------------------------------------------------------------
pnr-pf: venv
	$(call run_steps,pnr-pf,$(PF_PNR_STEPS))
