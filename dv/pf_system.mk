# ==============================================================================
# pf_system.mk : jet processor and track links feeding one correlator
# ==============================================================================

PF_SYSTEM_TB = dv/tests/pf_system/pjt_pf_system_tb.sv

# $(call pf_system_list,FILELIST) gives the files of a list without its comments
pf_system_list = $(shell grep -v '^//' $(1))

# The correlator shares the package, reset synchronizer and crossing timer with
# the jet processor, so its lists are filtered against the cluster build's
# before they are appended.
PF_SYSTEM_PF_FILES = $(filter-out $(call pf_system_list,$(CLUSTER_F)),$(call pf_system_list,$(PF_F)))
PF_SYSTEM_CHECKS   = $(filter-out $(call pf_system_list,$(CHECK_F)),$(call pf_system_list,$(PF_CHECK_F)))
PF_SYSTEM_FILES    = -f $(CLUSTER_F) $(PF_SYSTEM_PF_FILES) -f $(CHECK_F) $(PF_SYSTEM_CHECKS) $(PF_SYSTEM_TB)

.PHONY: pf-system

pf-system: venv
	$(call run_cocotb,pjt_pf_system_tb,$(PF_SYSTEM_FILES),test_pf_system,dv/tests/pf_system,,$(TEST_DIR)/pf_system,$(SEED),)
