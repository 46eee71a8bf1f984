# ==============================================================================
# system.mk : two jet processors feeding one classifier
# ==============================================================================

SYSTEM_ENGINES ?= 1
SYSTEM_TB       = dv/tests/system/pjt_system_tb.sv

# $(call system_list,FILELIST) gives the files of a list with its nested lists expanded
system_list = $(foreach word,$(shell grep -v '^//' $(1)),$(if $(filter %.f,$(word)),$(shell grep -v '^//' $(word)),$(word)))

# The classifier shares the package, reset synchronizer, RAM wrapper and
# crossing timer with the tag build, so its lists are filtered against the tag
# build's before they are appended.
SYSTEM_BDT_FILES   = $(filter-out $(call system_list,$(TAG_F)),$(call system_list,$(BDT_F)))
SYSTEM_BDT_CHECKS  = $(filter-out $(call system_list,$(CHECK_TAG_F)),$(call system_list,$(BDT_CHECK_F)))
SYSTEM_FILES       = -f $(TAG_F) $(SYSTEM_BDT_FILES) -f $(CHECK_TAG_F) $(SYSTEM_BDT_CHECKS) $(SYSTEM_TB)

.PHONY: bdt-system

bdt-system: venv
	$(call run_cocotb,pjt_system_tb,$(SYSTEM_FILES),test_system,dv/tests/system,NUM_ENGINES=$(SYSTEM_ENGINES),$(TEST_DIR)/bdt_system,$(SEED),)
