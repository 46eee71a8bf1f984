# ==============================================================================
# equiv_box.mk : layout equivalence with the reset synchronizer boxed
# ==============================================================================
EQUIV_BOX_BUILD    = $(BUILD)/pnr_equiv_box
EQUIV_BOX_LAYOUTS  = pjt_top_cluster_r4s6 pjt_bdt_top_p2e1 pjt_pf_top_p1t1
EQUIV_BOX_MODULE   = pjt_reset_sync
EQUIV_BOX_INSTANCE = u_reset_sync
EQUIV_BOX_PINS     = CLK=clk,RESETN=rst_n
EQUIV_BOX_OUTPUT   = rst_sync_n

.PHONY: pnr-equiv-box $(addprefix pnr-equiv-box-,$(EQUIV_BOX_LAYOUTS))

pnr-equiv-box: $(addprefix pnr-equiv-box-,$(EQUIV_BOX_LAYOUTS))

# The block is compared with the wrapper as a box at its pins, then the
# wrapper's own cells against its RTL. Both must pass.
$(addprefix pnr-equiv-box-,$(EQUIV_BOX_LAYOUTS)): pnr-equiv-box-%: venv
	@command -v $(EQUIV_EXE) >/dev/null || { echo "equivalence checker $(EQUIV_EXE) not found"; exit 1; }
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	@rm -rf $(EQUIV_BOX_BUILD)/$*
	@$(VENV_BIN)/python tools/equiv_box.py --name $* --top $(strip $(PNR_TOP_$*)) \
	  --filelist $(strip $(PNR_FILES_$*)) --params "$(strip $(PNR_PARAMS_$*))" \
	  --netlist $(call pnr_equiv_netlist,$*) --work $(EQUIV_BOX_BUILD)/$* --job tools/equiv_job.yaml \
	  --box-module $(EQUIV_BOX_MODULE) --box-instance $(EQUIV_BOX_INSTANCE) \
	  --box-pins $(EQUIV_BOX_PINS) --box-output $(EQUIV_BOX_OUTPUT) \
	  $(foreach lib,$(SYNTH_LIBS),--lib=$(lib)) $(foreach cell,$(SYNTH_DONT_USE),--dont-use='$(cell)') \
	  --sdc syn/pjt_top.sdc $(foreach clock,$(PNR_EQUIV_CLOCKS),--clock=$(clock)) \
	  $(foreach cell,$(PNR_EQUIV_PHYSICAL),--physical='$(cell)') \
	  --budget $(PNR_EQUIV_BUDGET) --threads $(PNR_EQUIV_THREADS) --synth $(SYNTH_EXE) --checker $(EQUIV_EXE)
