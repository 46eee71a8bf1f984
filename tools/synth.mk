# ==============================================================================
# synth.mk : synthesis of both builds at the ASAP7 slow corner
# ==============================================================================
SYNTH_EXE     ?= gatesyn
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_NLDM     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS     = $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(shell nproc)

# $(call run_synth,TAG_BUILD,FILELIST,UNITS,BUILD)
define run_synth
	@mkdir -p $(4)
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	$(SYNTH_EXE) --top pjt_top -G TAG_BUILD=$(1) -f $(2) \
	  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  $(foreach unit,$(3),--keep $(unit)) \
	  --sdc syn/pjt_top.sdc --same-polarity --threads $(SYNTH_THREADS) \
	  -o $(4)/netlist.v --stat $(4)/area.txt > $(4)/synth.log 2>&1 \
	  || { tail -30 $(4)/synth.log; exit 1; }
endef

SYNTH_REPORT = $(VENV_BIN)/python tools/synth_report.py
