# ==============================================================================
# pf_unit.mk : unit testbenches of the particle-flow correlator
# ==============================================================================

# Taken by file name from the lists, so that a copy of rtl/ elsewhere is used whole
PF_LINK_NAMES = pjt_pkg.sv pjt_bdt_pkg.sv pjt_pf_pkg.sv pjt_pf_recip_table.sv pjt_pf_link_pair.sv pjt_pf_link.sv
PF_LINK_FILES = $(foreach file,$(shell grep -v '^//' $(PF_F)),\
                  $(if $(filter $(PF_LINK_NAMES),$(notdir $(file))),$(file))) \
                $(filter %pjt_pf_link_checker.sv,$(shell grep -v '^//' $(PF_CHECK_F))) \
                dv/tests/pf_unit/pjt_pf_link_tb.sv

PF_UNIT_TEST_TARGETS = pf-unit-link pf-unit-link-small pf-unit-link-large

.PHONY: $(PF_UNIT_TEST_TARGETS)

pf-unit-link: venv
	$(call run_cocotb,pjt_pf_link_tb,$(PF_LINK_FILES),test_link,dv/tests/pf_unit,NUM_CALO=2 NUM_TRACK=2,$(TEST_DIR)/pf_unit_link,$(SEED),)

pf-unit-link-small: venv
	$(call run_cocotb,pjt_pf_link_tb,$(PF_LINK_FILES),test_link,dv/tests/pf_unit,NUM_CALO=1 NUM_TRACK=1,$(TEST_DIR)/pf_unit_link_small,$(SEED),)

pf-unit-link-large: venv
	$(call run_cocotb,pjt_pf_link_tb,$(PF_LINK_FILES),test_link,dv/tests/pf_unit,NUM_CALO=4 NUM_TRACK=4,$(TEST_DIR)/pf_unit_link_large,$(SEED),)
