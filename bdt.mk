# ==============================================================================
# bdt.mk : lint, elaboration, tests and synthesis of the trigger classifier
# ==============================================================================

BDT_F       = rtl/build_bdt.f
BDT_CHECK_F = rtl/checkers_bdt.f
BDT_TOP     = pjt_bdt_top

include dv/bdt_unit.mk
include dv/bdt_coverage.mk
include dv/system.mk
include formal/bdt_formal.mk

# Supported sizes as NAME:NUM_INPUTS:NUM_ENGINES
BDT_SIZES = default:4:4 small:2:1 large:8:8

# NUM_INPUTS and NUM_ENGINES of a size in BDT_SIZES
bdt_params = $(foreach entry,$(filter $(1):%,$(BDT_SIZES)),$(strip \
               NUM_INPUTS=$(word 2,$(subst :, ,$(entry))) NUM_ENGINES=$(word 3,$(subst :, ,$(entry)))))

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
	$(call run_elab,$(BDT_F),$(call bdt_params,default),$(BUILD)/elab/bdt_default,$(BDT_TOP))
	$(call run_elab,$(BDT_F),$(call bdt_params,small),$(BUILD)/elab/bdt_small,$(BDT_TOP))
	$(call run_elab,$(BDT_F),$(call bdt_params,large),$(BUILD)/elab/bdt_large,$(BDT_TOP))

# ------------------------------------------------------------------------------
# Top-level tests, one target per test module and size
# ------------------------------------------------------------------------------
BDT_TEST_PATH = dv/tests/bdt_top

comma := ,

# Test modules as THEME:SIZES
BDT_TOP_THEMES = random:default,small,large throughput:default errors:default,small,large \
                 jets:default,small,large registers:default,small,large reset:default,small \
                 random_state:default ensemble:default,large config:default,small,large \
                 values:default,small,large review:default,small,large timer:default,small,large \
                 cover:default,small,large

BDT_TEST_TARGETS = $(foreach entry,$(BDT_TOP_THEMES),\
                     $(foreach size,$(subst $(comma), ,$(lastword $(subst :, ,$(entry)))),\
                       bdt-top-$(firstword $(subst :, ,$(entry)))-$(size)))

# Two jet processors feeding a two-input classifier
BDT_TEST_TARGETS += bdt-system

# Extra simulator options of a theme
BDT_EXTRA_random_state = $(call SIM_RANDOM_STATE,$(SEED),$(BDT_TOP))

bdt-top-%-default: venv
	$(call run_cocotb,$(BDT_TOP),-f $(BDT_F) -f $(BDT_CHECK_F),test_bdt_$*,$(BDT_TEST_PATH),$(call bdt_params,default),$(TEST_DIR)/bdt_$*_default,$(SEED),$(BDT_EXTRA_$*))

bdt-top-%-small: venv
	$(call run_cocotb,$(BDT_TOP),-f $(BDT_F) -f $(BDT_CHECK_F),test_bdt_$*,$(BDT_TEST_PATH),$(call bdt_params,small),$(TEST_DIR)/bdt_$*_small,$(SEED),$(BDT_EXTRA_$*))

bdt-top-%-large: venv
	$(call run_cocotb,$(BDT_TOP),-f $(BDT_F) -f $(BDT_CHECK_F),test_bdt_$*,$(BDT_TEST_PATH),$(call bdt_params,large),$(TEST_DIR)/bdt_$*_large,$(SEED),$(BDT_EXTRA_$*))

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
BDT_UNITS        = pjt_bdt_input pjt_bdt_merge pjt_bdt_feature pjt_bdt_engine pjt_bdt_score \
                   pjt_bdt_out pjt_bdt_regs
BDT_SYNTH_SIZES  = default large

# Time in ps that synthesis leaves free for routing
BDT_SYNTH_MARGIN = 100

.PHONY: synth-bdt $(addprefix synth-bdt-,$(BDT_SYNTH_SIZES))

synth-bdt: venv $(addprefix synth-bdt-,$(BDT_SYNTH_SIZES))
	$(SYNTH_REPORT) --classifier $(BUILD)/synth $(BDT_TOP) $(BDT_SYNTH_MARGIN) \
	  "$(foreach size,$(BDT_SYNTH_SIZES),$(size):bdt_$(size))" "$(BDT_UNITS)"

$(addprefix synth-bdt-,$(BDT_SYNTH_SIZES)): synth-bdt-%:
	$(if $(call bdt_params,$*),,$(error size $* is not in BDT_SIZES))
	$(call run_synth_paths,$(BDT_TOP),$(call bdt_params,$*),$(BDT_F),$(BDT_UNITS),$(BUILD)/synth/bdt_$*,$(BDT_SYNTH_MARGIN))
