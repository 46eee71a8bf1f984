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
	$(call run_synth_top,pjt_top,TAG_BUILD=$(1),$(2),$(3),$(4))
endef

# $(call run_synth_top,TOP,PARAMS,FILELIST,UNITS,BUILD)
define run_synth_top
	@mkdir -p $(5)
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	$(SYNTH_EXE) --top $(1) $(foreach p,$(2),-G $(p)) -f $(3) \
	  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  $(foreach unit,$(4),--keep $(unit)) \
	  --sdc syn/pjt_top.sdc --same-polarity --threads $(SYNTH_THREADS) \
	  -o $(5)/netlist.v --stat $(5)/area.txt > $(5)/synth.log 2>&1 \
	  || { tail -30 $(5)/synth.log; exit 1; }
endef

# $(call run_synth_paths,TOP,PARAMS,FILELIST,UNITS,BUILD,MARGIN_PS)
# As run_synth_top, with MARGIN_PS of the clock kept free for routing and the
# layout estimate with its latest paths written beside the netlist.
# report_estimate shows at most four paths of each kind.
SYNTH_PATH_COUNT ?= 4

define run_synth_paths
	@mkdir -p $(5)
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	@rm -f $(5)/netlist.v $(5)/area.txt $(5)/results.txt $(5)/estimate.txt
	$(SYNTH_EXE) tools/synth_paths.tcl $(1) "$(2)" $(3) "$(4)" $(5) "$(SYNTH_LIBS)" \
	  "$(SYNTH_DONT_USE)" syn/pjt_top.sdc $(SYNTH_THREADS) $(6) $(SYNTH_PATH_COUNT) \
	  > $(5)/synth.log 2>&1 || { tail -30 $(5)/synth.log; exit 1; }
endef

SYNTH_REPORT = $(VENV_BIN)/python tools/synth_report.py
