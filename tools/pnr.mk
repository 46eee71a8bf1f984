# ==============================================================================
# pnr.mk : unit synthesis and layout through the ORFS flow
# ==============================================================================
PNR_EXE     ?= laypnr
PNR_CORES   ?= 2
PNR_JOBS    ?= 4
PNR_BUILD    = $(BUILD)/pnr
PNR_CONFIG   = $(abspath syn/config.mk)
PNR_CHECK    = $(PYTHON) syn/pnr_check.py

# ------------------------------------------------------------------------------
# Layouts: name, unit, file list, parameters
# ------------------------------------------------------------------------------
# Each block is past 40,000 cells, so it is laid out unit by unit, and whole
# at a reduced size where the equivalence check finishes. Units that grow
# with the size are laid out at a reduced size or at the largest size.
PNR_LAYOUTS =

define pnr_layout
PNR_LAYOUTS += $(1)
PNR_TOP_$(1)    = $(2)
PNR_FILES_$(1)  = $(3)
PNR_PARAMS_$(1) = $(4)
endef

$(eval $(call pnr_layout,pjt_link_r14s9,        pjt_link,          $(CLUSTER_F),NUM_RINGS=14 NUM_SECTORS=9))
$(eval $(call pnr_layout,pjt_top_cluster_r4s6,  pjt_top,           $(CLUSTER_F),TAG_BUILD=0 NUM_RINGS=4 NUM_SECTORS=6))
$(eval $(call pnr_layout,pjt_map_r14s9,         pjt_map,           $(TAG_F),    NUM_RINGS=14 NUM_SECTORS=9))
$(eval $(call pnr_layout,pjt_tag_mac_array_m64, pjt_tag_mac_array, $(TAG_F),    NUM_MACS=64))
$(eval $(call pnr_layout,pjt_regs_tag,          pjt_regs,          $(TAG_F),    TAG_BUILD=1))
$(eval $(call pnr_layout,pjt_window,            pjt_window,        $(CLUSTER_F),))
$(eval $(call pnr_layout,pjt_seed,              pjt_seed,          $(CLUSTER_F),))
$(eval $(call pnr_layout,pjt_tag_operands,      pjt_tag_operands,  $(TAG_F),))
$(eval $(call pnr_layout,pjt_regs_cluster,      pjt_regs,          $(CLUSTER_F),TAG_BUILD=0))
$(eval $(call pnr_layout,pjt_pileup,            pjt_pileup,        $(CLUSTER_F),))
$(eval $(call pnr_layout,pjt_sort,              pjt_sort,          $(CLUSTER_F),))
$(eval $(call pnr_layout,pjt_tag_weights,       pjt_tag_weights,   $(TAG_F),))
$(eval $(call pnr_layout,pjt_out_cluster,       pjt_out,           $(CLUSTER_F),TAG_BUILD=0))
$(eval $(call pnr_layout,pjt_out_tag,           pjt_out,           $(TAG_F),    TAG_BUILD=1))
$(eval $(call pnr_layout,pjt_tag_schedule,      pjt_tag_schedule,  $(TAG_F),))
$(eval $(call pnr_layout,pjt_tag_combine,       pjt_tag_combine,   $(TAG_F),))
$(eval $(call pnr_layout,pjt_tag_requant,       pjt_tag_requant,   $(TAG_F),))

# pjt_tag has no size parameter, because the schedule fixes 256 MACs, so its
# own logic is routed only in a layout of the whole unit.
$(eval $(call pnr_layout,pjt_tag,               pjt_tag,           $(TAG_F),))

# ------------------------------------------------------------------------------
# Classifier layouts
# ------------------------------------------------------------------------------
# Every engine holds its own 14 trees, so one engine stands for all of them.
# The units that grow with the size are laid out at the largest, and the
# whole block at the smallest.
$(eval $(call pnr_layout,pjt_bdt_engine,        pjt_bdt_engine,    $(BDT_F),    ENGINE_INDEX=0))
$(eval $(call pnr_layout,pjt_bdt_input_p8,      pjt_bdt_input,     $(BDT_F),    NUM_INPUTS=8))
$(eval $(call pnr_layout,pjt_bdt_merge_p8,      pjt_bdt_merge,     $(BDT_F),    NUM_INPUTS=8))
$(eval $(call pnr_layout,pjt_bdt_feature,       pjt_bdt_feature,   $(BDT_F),))
$(eval $(call pnr_layout,pjt_bdt_score_e8,      pjt_bdt_score,     $(BDT_F),    NUM_ENGINES=8))
$(eval $(call pnr_layout,pjt_bdt_out,           pjt_bdt_out,       $(BDT_F),))
$(eval $(call pnr_layout,pjt_bdt_regs_p8e8,     pjt_bdt_regs,      $(BDT_F),    NUM_INPUTS=8 NUM_ENGINES=8))
$(eval $(call pnr_layout,pjt_bdt_top_p2e1,      pjt_bdt_top,       $(BDT_F),    NUM_INPUTS=2 NUM_ENGINES=1))

# ------------------------------------------------------------------------------
# Correlator layouts
# ------------------------------------------------------------------------------
# Each unit is laid out at four calorimeter inputs and four track links where
# it has the size, and the whole block at one of each.
$(eval $(call pnr_layout,pjt_pf_vertex_t4,      pjt_pf_vertex,     $(PF_F),     NUM_TRACK=4))
$(eval $(call pnr_layout,pjt_pf_sort_t4,        pjt_pf_sort,       $(PF_F),     NUM_TRACK=4))
$(eval $(call pnr_layout,pjt_pf_out,            pjt_pf_out,        $(PF_F),))
$(eval $(call pnr_layout,pjt_pf_regs_p4t4,      pjt_pf_regs,       $(PF_F),     NUM_CALO=4 NUM_TRACK=4))
$(eval $(call pnr_layout,pjt_pf_puppi_p4,       pjt_pf_puppi,      $(PF_F),     NUM_CALO=4))
$(eval $(call pnr_layout,pjt_pf_link_p4t4,      pjt_pf_link,       $(PF_F),     NUM_CALO=4 NUM_TRACK=4))
$(eval $(call pnr_layout,pjt_pf_input_p4t4,     pjt_pf_input,      $(PF_F),     NUM_CALO=4 NUM_TRACK=4))
$(eval $(call pnr_layout,pjt_pf_top_p1t1,       pjt_pf_top,        $(PF_F),     NUM_CALO=1 NUM_TRACK=1))

# ------------------------------------------------------------------------------
# Unit synthesis with the settings of synth.mk
# ------------------------------------------------------------------------------
# $(call run_pnr_synth,UNIT,FILELIST,PARAMETERS,FOLDER)
define run_pnr_synth
	@mkdir -p $(4)
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	$(SYNTH_EXE) --top $(strip $(1)) $(foreach parameter,$(3),-G $(parameter)) -f $(strip $(2)) \
	  $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	  $(foreach cell,$(SYNTH_DONT_USE),--dont-use '$(cell)') \
	  --sdc syn/pjt_top.sdc --same-polarity --threads $(PNR_CORES) \
	  -o $(4)/netlist.v --stat $(4)/area.txt > $(4)/synth.log 2>&1 \
	  || { tail -30 $(4)/synth.log; exit 1; }
endef

# ------------------------------------------------------------------------------
# Layout on the router
# ------------------------------------------------------------------------------
# The flow runs without this make's flags, because its stages break under -j
# and -k (a stage's SDC is made as a side effect of the one before).
# $(call run_pnr_flow,UNIT,FOLDER)
define run_pnr_flow
	@command -v $(PNR_EXE) >/dev/null || { echo "router $(PNR_EXE) not found"; exit 1; }
	MAKEFLAGS= $(MAKE) --no-print-directory -C $(abspath $(2)) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(strip $(1)) WORK_HOME=$(abspath $(2)) \
	  OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(PNR_CORES) finish \
	  > $(2)/flow.log 2>&1 || { tail -30 $(2)/flow.log; exit 1; }
endef

.PHONY: pnr-layout pnr-check $(addprefix pnr-layout-,$(PNR_LAYOUTS))

pnr-layout:
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-layout-,$(PNR_LAYOUTS)); \
	  status=$$?; $(PNR_CHECK) $(PNR_BUILD) $(PNR_LAYOUTS) || exit 1; exit $$status

$(addprefix pnr-layout-,$(PNR_LAYOUTS)): pnr-layout-%:
	@rm -rf $(PNR_BUILD)/$*
	@mkdir -p $(PNR_BUILD)/$*
	@date +%s > $(PNR_BUILD)/$*/start_seconds.txt
	@echo "$(strip $(PNR_TOP_$*)) $(strip $(PNR_PARAMS_$*))" > $(PNR_BUILD)/$*/layout.txt
	$(call run_pnr_synth,$(PNR_TOP_$*),$(PNR_FILES_$*),$(PNR_PARAMS_$*),$(PNR_BUILD)/$*/synth)
	$(call run_pnr_flow,$(PNR_TOP_$*),$(PNR_BUILD)/$*)
	@date +%s > $(PNR_BUILD)/$*/end_seconds.txt

pnr-check:
	$(PNR_CHECK) $(PNR_BUILD) $(PNR_LAYOUTS)
