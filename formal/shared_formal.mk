# ==============================================================================
# shared_formal.mk : shared counter and error log properties under random stimulus
# ==============================================================================
SHARED_FORMAL_SIM_TARGETS = formal-sim-counter formal-sim-error-log

SHARED_FORMAL_COUNTER_FILES   = rtl/pjt_pkg.sv rtl/pjt_pf_pkg.sv rtl/pjt_counter.sv \
                                formal/pjt_counter_formal.sv formal/sim/pjt_counter_formal_tb.sv
SHARED_FORMAL_ERROR_LOG_FILES = rtl/pjt_counter.sv rtl/pjt_error_log.sv formal/pjt_error_log_formal.sv \
                                formal/sim/pjt_error_log_formal_tb.sv

.PHONY: $(SHARED_FORMAL_SIM_TARGETS)

formal-sim-counter: venv
	$(call run_sv_tb,pjt_counter_formal_tb,$(SHARED_FORMAL_COUNTER_FILES),,$(TEST_DIR)/formal_sim_counter,$(SEED))

formal-sim-error-log: venv
	$(call run_sv_tb,pjt_error_log_formal_tb,$(SHARED_FORMAL_ERROR_LOG_FILES),,$(TEST_DIR)/formal_sim_error_log,$(SEED))
