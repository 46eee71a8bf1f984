# ==============================================================================
# bdt.mk : lint, elaboration and tests of the trigger classifier
# ==============================================================================

BDT_F       = rtl/build_bdt.f
BDT_CHECK_F = rtl/checkers_bdt.f
BDT_TOP     = pjt_bdt_top

# Supported sizes as NAME:NUM_INPUTS:NUM_ENGINES
BDT_SIZES = default:4:4 small:2:1 large:8:8

.PHONY: lint-bdt elab-bdt

lint-bdt:
	@for entry in $(BDT_SIZES); do \
	  name=$${entry%%:*}; rest=$${entry#*:}; inputs=$${rest%%:*}; engines=$${rest#*:}; \
	  echo "lint classifier $$name: verilator"; \
	  verilator --lint-only -Wall --top-module $(BDT_TOP) -GNUM_INPUTS=$$inputs -GNUM_ENGINES=$$engines \
	    rtl/lint_waivers.vlt -f $(BDT_F) || exit 1; \
	  echo "lint classifier $$name: slang"; \
	  slang --quiet --top $(BDT_TOP) -G NUM_INPUTS=$$inputs -G NUM_ENGINES=$$engines -f $(BDT_F) || exit 1; \
	done

elab-bdt:
	$(call run_elab,$(BDT_F),NUM_INPUTS=4 NUM_ENGINES=4,$(BUILD)/elab/bdt_default,$(BDT_TOP))
	$(call run_elab,$(BDT_F),NUM_INPUTS=2 NUM_ENGINES=1,$(BUILD)/elab/bdt_small,$(BDT_TOP))
	$(call run_elab,$(BDT_F),NUM_INPUTS=8 NUM_ENGINES=8,$(BUILD)/elab/bdt_large,$(BDT_TOP))
