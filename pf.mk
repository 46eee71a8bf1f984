# ==============================================================================
# pf.mk : lint, elaboration and tests of the particle-flow correlator
# ==============================================================================

PF_F       = rtl/build_pf.f
PF_CHECK_F = rtl/checkers_pf.f
PF_TOP     = pjt_pf_top

include dv/pf_unit.mk
include dv/pf_system.mk

# Supported sizes as NAME:NUM_CALO:NUM_TRACK
PF_SIZES = default:2:2 small:1:1 large:4:4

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
PF_TOP_THEMES = random:default,small,large latency:default,small,large throughput:default,large \
                review:default,small,large errors:default,small,large \
                registers:default,small,large reset:default,small

PF_TEST_TARGETS = pf-model pf-system $(PF_UNIT_TEST_TARGETS) \
                  $(foreach entry,$(PF_TOP_THEMES),\
                    $(foreach size,$(subst $(comma), ,$(lastword $(subst :, ,$(entry)))),\
                      pf-top-$(firstword $(subst :, ,$(entry)))-$(size)))

pf-top-%-default: venv
	$(call run_cocotb,$(PF_TOP),-f $(PF_F) -f $(PF_CHECK_F),test_pf_$*,$(PF_TEST_PATH),$(call pf_params,default),$(TEST_DIR)/pf_$*_default,$(SEED),$(PF_EXTRA_$*))

pf-top-%-small: venv
	$(call run_cocotb,$(PF_TOP),-f $(PF_F) -f $(PF_CHECK_F),test_pf_$*,$(PF_TEST_PATH),$(call pf_params,small),$(TEST_DIR)/pf_$*_small,$(SEED),$(PF_EXTRA_$*))

pf-top-%-large: venv
	$(call run_cocotb,$(PF_TOP),-f $(PF_F) -f $(PF_CHECK_F),test_pf_$*,$(PF_TEST_PATH),$(call pf_params,large),$(TEST_DIR)/pf_$*_large,$(SEED),$(PF_EXTRA_$*))
