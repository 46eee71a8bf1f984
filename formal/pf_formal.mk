# ==============================================================================
# pf_formal.mk : correlator formal properties under random stimulus
# ==============================================================================
PF_FORMAL_SIM_TARGETS = formal-sim-pf-frames formal-sim-pf-sort formal-sim-pf-link

PF_FORMAL_PKG          = rtl/pjt_pkg.sv rtl/pjt_pf_pkg.sv
PF_FORMAL_FRAMES_FILES = -f $(PF_F) -f $(PF_CHECK_F) formal/pjt_pf_top_formal.sv \
                         formal/sim/pjt_pf_top_formal_tb.sv
PF_FORMAL_SORT_FILES   = $(PF_FORMAL_PKG) rtl/pjt_pf_sort_merge.sv rtl/pjt_pf_sort.sv \
                         rtl/checkers/pjt_pf_sort_checker.sv formal/pjt_pf_sort_formal.sv \
                         formal/sim/pjt_pf_sort_formal_tb.sv
PF_FORMAL_LINK_FILES   = $(PF_FORMAL_PKG) rtl/pjt_pf_recip_table.sv rtl/pjt_pf_link_pair.sv \
                         rtl/pjt_pf_link.sv rtl/checkers/pjt_pf_link_checker.sv \
                         formal/pjt_pf_link_formal.sv formal/sim/pjt_pf_link_formal_tb.sv

.PHONY: $(PF_FORMAL_SIM_TARGETS)

formal-sim-pf-frames: venv
	$(call run_sv_tb,pjt_pf_top_formal_tb,$(PF_FORMAL_FRAMES_FILES),,$(TEST_DIR)/formal_sim_pf_frames,$(SEED))

formal-sim-pf-sort: venv
	$(call run_sv_tb,pjt_pf_sort_formal_tb,$(PF_FORMAL_SORT_FILES),,$(TEST_DIR)/formal_sim_pf_sort,$(SEED))

formal-sim-pf-link: venv
	$(call run_sv_tb,pjt_pf_link_formal_tb,$(PF_FORMAL_LINK_FILES),,$(TEST_DIR)/formal_sim_pf_link,$(SEED))
