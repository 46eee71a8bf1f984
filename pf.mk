# ==============================================================================
# pf.mk : lint, elaboration and tests of the particle-flow correlator
# ==============================================================================

PF_F       = rtl/build_pf.f
PF_CHECK_F = rtl/checkers_pf.f
PF_TOP     = pjt_pf_top

include dv/pf_unit.mk
include dv/pf_system.mk
include dv/pf_coverage.mk

# Supported sizes as NAME:NUM_CALO:NUM_TRACK
PF_SIZES = default:2:2 small:1:1 large:4:4 mid:3:3

# NUM_CALO and NUM_TRACK of a size in PF_SIZES
pf_params = $(foreach entry,$(filter $(1):%,$(PF_SIZES)),$(strip \
              NUM_CALO=$(word 2,$(subst :, ,$(entry))) NUM_TRACK=$(word 3,$(subst :, ,$(entry)))))

.PHONY: lint-pf elab-pf pf-model

lint-pf:
	@for entry in $(PF_SIZES); do \
	  name=$${entry%%:*}; rest=$${entry#*:}; calo=$${rest%%:*}; track=$${rest#*:}; \
	  echo "lint correlator $$name: verilator"; \
	  verilator --lint-only -Wall --top-module $(PF_TOP) -GNUM_CALO=$$calo -GNUM_TRACK=$$track \
	    rtl/lint_waivers.vlt -f $(PF_F) || exit 1; \
	  echo "lint correlator $$name: slang"; \
	  slang --quiet --top $(PF_TOP) -G NUM_CALO=$$calo -G NUM_TRACK=$$track -f $(PF_F) || exit 1; \
	done

elab-pf:
	$(call run_elab,$(PF_F),$(call pf_params,default),$(BUILD)/elab/pf_default,$(PF_TOP))
	$(call run_elab,$(PF_F),$(call pf_params,small),$(BUILD)/elab/pf_small,$(PF_TOP))
	$(call run_elab,$(PF_F),$(call pf_params,large),$(BUILD)/elab/pf_large,$(PF_TOP))

# ------------------------------------------------------------------------------
# Model tests
# ------------------------------------------------------------------------------
pf-model: venv
	@mkdir -p $(TEST_DIR)/pf_model
	@$(VENV_BIN)/python -m pytest -q dv/tests/pf_model --junitxml=$(TEST_DIR)/pf_model/results.xml \
	  -p no:cacheprovider > $(TEST_DIR)/pf_model/pytest.log 2>&1 || true
	@$(VENV_BIN)/python dv/scripts/check_results.py $(TEST_DIR)/pf_model/results.xml $(TEST_DIR)/pf_model/pytest.log

# ------------------------------------------------------------------------------
# Top-level tests, one target per test module and size
# ------------------------------------------------------------------------------
PF_TEST_PATH = dv/tests/pf_top

# Test modules as THEME:SIZES
PF_TOP_THEMES = random:default,small,large latency:default,small,large,mid throughput:default,large \
                review:default,small,large,mid errors:default,small,large \
                registers:default,small,large reset:default,small \
                windows:default,small,large orbit:default,small config:default,small,large \
                events:default,small,large cover:default saturation:default

PF_TEST_TARGETS = pf-model pf-system $(PF_UNIT_TEST_TARGETS) \
                  $(foreach entry,$(PF_TOP_THEMES),\
                    $(foreach size,$(subst $(comma), ,$(lastword $(subst :, ,$(entry)))),\
                      pf-top-$(firstword $(subst :, ,$(entry)))-$(size)))

# One pattern rule for each size of PF_SIZES
define pf_top_rule
pf-top-%-$(1): venv
	$$(call run_cocotb,$$(PF_TOP),-f $$(PF_F) -f $$(PF_CHECK_F),test_pf_$$*,$$(PF_TEST_PATH),$$(call pf_params,$(1)),$$(TEST_DIR)/pf_$$*_$(1),$$(SEED),)
endef

$(foreach entry,$(PF_SIZES),$(eval $(call pf_top_rule,$(firstword $(subst :, ,$(entry))))))

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
PF_UNITS        = pjt_pf_input pjt_pf_vertex pjt_pf_link pjt_pf_puppi pjt_pf_sort pjt_pf_out \
                  pjt_pf_regs
PF_SYNTH_SIZES  = default large

# Time in ps that synthesis leaves free for routing
PF_SYNTH_MARGIN = 100

.PHONY: synth-pf $(addprefix synth-pf-,$(PF_SYNTH_SIZES))

synth-pf: venv $(addprefix synth-pf-,$(PF_SYNTH_SIZES))
	$(SYNTH_REPORT) --classifier $(BUILD)/synth $(PF_TOP) $(PF_SYNTH_MARGIN) \
	  "$(foreach size,$(PF_SYNTH_SIZES),$(size):pf_$(size))" "$(PF_UNITS)" \
	  pf_summary.md "Correlator synthesis"

$(addprefix synth-pf-,$(PF_SYNTH_SIZES)): synth-pf-%:
	$(if $(call pf_params,$*),,$(error size $* is not in PF_SIZES))
	$(call run_synth_paths,$(PF_TOP),$(call pf_params,$*),$(PF_F),$(PF_UNITS),$(BUILD)/synth/pf_$*,$(PF_SYNTH_MARGIN))
