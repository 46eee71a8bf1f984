# ==============================================================================
# bdt_formal.mk : classifier formal properties under random stimulus
# ==============================================================================
BDT_FORMAL_SIM_TARGETS = formal-sim-bdt-beats formal-sim-bdt-merge formal-sim-bdt-engine

BDT_FORMAL_PKG           = rtl/pjt_pkg.sv rtl/pjt_bdt_pkg.sv
BDT_FORMAL_BEATS_FILES   = -f $(BDT_F) -f $(BDT_CHECK_F) formal/pjt_bdt_top_formal.sv \
                           formal/sim/pjt_bdt_top_formal_tb.sv
BDT_FORMAL_MERGE_FILES   = $(BDT_FORMAL_PKG) rtl/pjt_bdt_merge_network.sv rtl/pjt_bdt_merge_sums.sv \
                           rtl/pjt_bdt_merge.sv rtl/checkers/pjt_bdt_merge_checker.sv \
                           formal/pjt_bdt_merge_formal.sv formal/sim/pjt_bdt_merge_formal_tb.sv
BDT_FORMAL_ENGINE_FILES  = $(BDT_FORMAL_PKG) rtl/pjt_ram.sv rtl/pjt_bdt_engine.sv \
                           rtl/checkers/pjt_bdt_engine_checker.sv formal/pjt_bdt_engine_formal.sv \
                           formal/sim/pjt_bdt_engine_formal_tb.sv

.PHONY: $(BDT_FORMAL_SIM_TARGETS)

formal-sim-bdt-beats: venv
	$(call run_sv_tb,pjt_bdt_top_formal_tb,$(BDT_FORMAL_BEATS_FILES),,$(TEST_DIR)/formal_sim_bdt_beats,$(SEED))

formal-sim-bdt-merge: venv
	$(call run_sv_tb,pjt_bdt_merge_formal_tb,$(BDT_FORMAL_MERGE_FILES),,$(TEST_DIR)/formal_sim_bdt_merge,$(SEED))

formal-sim-bdt-engine: venv
	$(call run_sv_tb,pjt_bdt_engine_formal_tb,$(BDT_FORMAL_ENGINE_FILES),,$(TEST_DIR)/formal_sim_bdt_engine,$(SEED))
