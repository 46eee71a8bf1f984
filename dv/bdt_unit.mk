# ==============================================================================
# bdt_unit.mk : unit testbenches of the trigger classifier
# ==============================================================================

# Taken by file name from the lists, so that a copy of rtl/ elsewhere is used whole
BDT_ENGINE_NAMES = pjt_pkg.sv pjt_bdt_pkg.sv pjt_ram.sv pjt_bdt_engine%
BDT_ENGINE_FILES = $(foreach file,$(shell grep -v '^//' $(BDT_F)),\
                     $(if $(filter $(BDT_ENGINE_NAMES),$(notdir $(file))),$(file))) \
                   $(filter %pjt_bdt_engine_checker.sv,$(shell grep -v '^//' $(BDT_CHECK_F))) \
                   dv/tests/bdt_unit/pjt_bdt_engine_tb.sv

BDT_UNIT_TEST_TARGETS = bdt-model bdt-unit-engine bdt-unit-engine-small bdt-unit-engine-large

.PHONY: $(BDT_UNIT_TEST_TARGETS)

bdt-unit-engine: venv
	$(call run_cocotb,pjt_bdt_engine_tb,$(BDT_ENGINE_FILES),test_engine,dv/tests/bdt_unit,NUM_ENGINES=4,$(TEST_DIR)/bdt_unit_engine,$(SEED),)

bdt-unit-engine-small: venv
	$(call run_cocotb,pjt_bdt_engine_tb,$(BDT_ENGINE_FILES),test_engine,dv/tests/bdt_unit,NUM_ENGINES=1,$(TEST_DIR)/bdt_unit_engine_small,$(SEED),)

bdt-unit-engine-large: venv
	$(call run_cocotb,pjt_bdt_engine_tb,$(BDT_ENGINE_FILES),test_engine,dv/tests/bdt_unit,NUM_ENGINES=8,$(TEST_DIR)/bdt_unit_engine_large,$(SEED),)

bdt-model: venv
	@mkdir -p $(TEST_DIR)/bdt_model
	@$(VENV_BIN)/python -m pytest -q dv/tests/bdt_model --junitxml=$(TEST_DIR)/bdt_model/results.xml \
	  -p no:cacheprovider > $(TEST_DIR)/bdt_model/pytest.log 2>&1 || true
	@$(VENV_BIN)/python dv/scripts/check_results.py $(TEST_DIR)/bdt_model/results.xml $(TEST_DIR)/bdt_model/pytest.log
