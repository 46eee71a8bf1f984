# ==============================================================================
# gates.mk : layout equivalence and gate-level simulation
# ==============================================================================

# ------------------------------------------------------------------------------
# Equivalence of each routed layout against its RTL
# ------------------------------------------------------------------------------
EQUIV_EXE          ?= eqcheck
PNR_EQUIV_FROM     ?= $(PNR_BUILD)
PNR_EQUIV_BUILD     = $(BUILD)/pnr_equiv
PNR_EQUIV_BUDGET   ?= 1800
PNR_EQUIV_THREADS  ?= 2
PNR_EQUIV_JOBS     ?= 1
PNR_EQUIV_CLOCKS    = clk
PNR_EQUIV_PHYSICAL  = TAPCELL_* FILLER* DECAP*

# Routed netlist of one layout in its ORFS results
pnr_equiv_netlist = $(PNR_EQUIV_FROM)/$(1)/results/asap7/$(strip $(PNR_TOP_$(1)))/base/6_final.v

.PHONY: pnr-equiv gate-sim gate-reset-x

# Each layout of PNR_LAYOUTS, where a missing netlist or an open proof fails
pnr-equiv: venv
	@test -n "$(strip $(PNR_LAYOUTS))" || { echo "pnr-equiv: PNR_LAYOUTS lists no layout"; exit 1; }
	@rm -rf $(PNR_EQUIV_BUILD)
	@$(MAKE) --no-print-directory -k -j $(PNR_EQUIV_JOBS) $(addprefix pnr-equiv-,$(PNR_LAYOUTS)); \
	  $(VENV_BIN)/python tools/equiv_summary.py $(PNR_EQUIV_BUILD) $(EQUIV_EXE) $(PNR_LAYOUTS)

pnr-equiv-%: venv
	@command -v $(EQUIV_EXE) >/dev/null || { echo "equivalence checker $(EQUIV_EXE) not found"; exit 1; }
	@command -v $(SYNTH_EXE) >/dev/null || { echo "synthesis tool $(SYNTH_EXE) not found"; exit 1; }
	@test -n "$(strip $(PNR_TOP_$*))" || { echo "pnr-equiv: layout $* is not listed"; exit 1; }
	@$(VENV_BIN)/python tools/equiv_layout.py --name $* --top $(strip $(PNR_TOP_$*)) \
	  --filelist $(strip $(PNR_FILES_$*)) --params "$(strip $(PNR_PARAMS_$*))" \
	  --netlist $(call pnr_equiv_netlist,$*) --layout-input $(PNR_EQUIV_FROM)/$*/synth/netlist.v \
	  --work $(PNR_EQUIV_BUILD)/$* --job tools/equiv_job.yaml \
	  $(foreach lib,$(SYNTH_LIBS),--lib=$(lib)) $(foreach cell,$(SYNTH_DONT_USE),--dont-use='$(cell)') \
	  --sdc syn/pjt_top.sdc $(foreach clock,$(PNR_EQUIV_CLOCKS),--clock=$(clock)) \
	  $(foreach cell,$(PNR_EQUIV_PHYSICAL),--physical='$(cell)') \
	  --budget $(PNR_EQUIV_BUDGET) --threads $(PNR_EQUIV_THREADS) --synth $(SYNTH_EXE) --checker $(EQUIV_EXE)

# ------------------------------------------------------------------------------
# Gate-level simulation of the synthesized builds
# ------------------------------------------------------------------------------
GATE_CELLS     = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS    = $(sort $(wildcard $(GATE_CELLS)/*RVT*.v)) $(GATE_CELLS)/empty.v
GATE_BUILDS    = cluster tag
GATE_JOBS     ?= 2
GATE_RESET_TB  = dv/tests/gates/pjt_gate_reset_tb.sv

# The cell models run without their specify blocks. Their 10 ps precision
# cannot hold the testbench's 125 ps steps, so the whole run takes 1 ps.
GATE_SIM_OPTIONS = -nospecify --timescale-override 1ns/1ps

# $(call gate_files,BUILD_NAME)
gate_files = $(GATE_MODELS) $(BUILD)/synth/$(1)/netlist.v $(GATE_SIM_OPTIONS)

# $(call gate_netlist_check,BUILD_NAME)
define gate_netlist_check
	@test -f $(BUILD)/synth/$(1)/netlist.v || { echo "no netlist $(BUILD)/synth/$(1)/netlist.v: run make synth"; exit 1; }
endef

gate-sim: venv
	@$(MAKE) --no-print-directory -k -j $(GATE_JOBS) $(addprefix gate-sim-,$(GATE_BUILDS))

gate-reset-x: venv
	@$(MAKE) --no-print-directory -k -j $(GATE_JOBS) $(addprefix gate-reset-x-,$(GATE_BUILDS))

# The netlist carries no parameters, so the testbench takes the build from the environment
gate-sim-cluster gate-reset-x-cluster: export TAG_BUILD = 0
gate-sim-tag gate-reset-x-tag: export TAG_BUILD = 1

$(addprefix gate-sim-,$(GATE_BUILDS)): gate-sim-%: venv
	$(call gate_netlist_check,$*)
	$(call run_cocotb,pjt_top,$(call gate_files,$*),test_gates,dv/tests/gates,,$(BUILD)/gate_sim/$*,$(SEED),)

# Flops start at x, with no random fill
$(addprefix gate-reset-x-,$(GATE_BUILDS)): gate-reset-x-%: venv
	$(call gate_netlist_check,$*)
	$(call run_sv_tb,pjt_gate_reset_tb,$(call gate_files,$*) $(GATE_RESET_TB),,$(BUILD)/gate_reset_x/$*,$(SEED))

# ------------------------------------------------------------------------------
# Gate-level simulation of the synthesized classifier
# ------------------------------------------------------------------------------
BDT_GATE_SIZE     ?= default
BDT_GATE_TEST     ?= test_bdt_jets
BDT_GATE_NETLIST   = $(BUILD)/synth/bdt_$(BDT_GATE_SIZE)/netlist.v
BDT_GATE_PARAMS    = $(call bdt_params,$(BDT_GATE_SIZE))
BDT_GATE_PACKAGES  = rtl/pjt_pkg.sv rtl/pjt_bdt_pkg.sv
BDT_GATE_FILES     = $(GATE_MODELS) $(BDT_GATE_PACKAGES) $(BDT_GATE_NETLIST) $(GATE_SIM_OPTIONS)
BDT_GATE_TOP_TB    = dv/tests/gates/pjt_bdt_gate_top.sv
BDT_GATE_RESET_TB  = dv/tests/gates/pjt_bdt_gate_reset_tb.sv

.PHONY: gate-sim-bdt gate-reset-x-bdt

define bdt_gate_netlist_check
	$(if $(BDT_GATE_PARAMS),,$(error size $(BDT_GATE_SIZE) is not in BDT_SIZES))
	@test -f $(BDT_GATE_NETLIST) || { echo "no netlist $(BDT_GATE_NETLIST): run make synth-bdt"; exit 1; }
endef

# The netlist runs inside a wrapper that gives the testbench the size
gate-sim-bdt: venv
	$(bdt_gate_netlist_check)
	$(call run_cocotb,pjt_bdt_gate_top,$(BDT_GATE_FILES) $(BDT_GATE_TOP_TB),$(BDT_GATE_TEST),$(BDT_TEST_PATH),$(BDT_GATE_PARAMS),$(BUILD)/gate_sim/bdt_$(BDT_GATE_SIZE),$(SEED),)

# Flops start at x, with no random fill
gate-reset-x-bdt: venv
	$(bdt_gate_netlist_check)
	$(call run_sv_tb,pjt_bdt_gate_reset_tb,$(BDT_GATE_FILES) $(BDT_GATE_RESET_TB),$(BDT_GATE_PARAMS),$(BUILD)/gate_reset_x/bdt_$(BDT_GATE_SIZE),$(SEED))

# ------------------------------------------------------------------------------
# Classifier tree table through a reset, on the routed register file
# ------------------------------------------------------------------------------
BDT_TABLE_LAYOUT    = pjt_bdt_regs_p8e8
BDT_TABLE_FROM     ?= $(PNR_BUILD)
BDT_TABLE_CORNER   ?= slow
BDT_TABLE_RESULTS   = $(BDT_TABLE_FROM)/$(BDT_TABLE_LAYOUT)/results/asap7/$(strip $(PNR_TOP_$(BDT_TABLE_LAYOUT)))/base
BDT_TABLE_BUILD     = $(BUILD)/gate_reset_table/$(BDT_TABLE_CORNER)
BDT_TABLE_SDF       = $(BDT_TABLE_BUILD)/6_final.sdf
BDT_TABLE_TB        = dv/tests/gates/pjt_bdt_gate_table_reset_tb.sv
BDT_TABLE_RTL       = rtl/pjt_pkg.sv rtl/pjt_bdt_pkg.sv rtl/pjt_ram.sv rtl/pjt_bdt_engine.sv
BDT_TABLE_LIBS_slow = $(SYNTH_LIBS)
BDT_TABLE_LIBS_fast = $(subst _SS_,_FF_,$(SYNTH_LIBS))
BDT_TABLE_MTM_slow  = max
BDT_TABLE_MTM_fast  = min

# The cell models keep their specify blocks, which take the delays and checks
# of the SDF, and a violated check makes its flop unknown.
BDT_TABLE_OPTIONS   = --timescale-override 1ns/1ps -tchk_xgen \
                      -sdf $(BDT_TABLE_MTM_$(BDT_TABLE_CORNER)):pjt_bdt_gate_table_reset_tb.u_regs=$(BDT_TABLE_SDF) \
                      -tchk_report $(BDT_TABLE_BUILD)/timing_checks.tsv
BDT_TABLE_FILES     = $(GATE_MODELS) $(BDT_TABLE_RTL) $(BDT_TABLE_RESULTS)/6_final.v $(BDT_TABLE_TB) \
                      $(BDT_TABLE_OPTIONS)

.PHONY: gate-reset-table-bdt

# The router writes the SDF from the final database, the SDC and the
# extracted parasitics of the layout.
gate-reset-table-bdt: venv
	$(if $(BDT_TABLE_LIBS_$(BDT_TABLE_CORNER)),,$(error corner $(BDT_TABLE_CORNER) is not slow or fast))
	@for file in 6_final.v 6_final.odb 6_final.sdc 6_final.spef; do \
	  test -f $(BDT_TABLE_RESULTS)/$$file || { echo "no $(BDT_TABLE_RESULTS)/$$file: run make pnr-layout-$(BDT_TABLE_LAYOUT)"; exit 1; }; \
	done
	@command -v $(PNR_EXE) >/dev/null || { echo "router $(PNR_EXE) not found"; exit 1; }
	@mkdir -p $(BDT_TABLE_BUILD)
	@rm -f $(BDT_TABLE_SDF)
	SDF_LIBS="$(BDT_TABLE_LIBS_$(BDT_TABLE_CORNER))" SDF_DB=$(BDT_TABLE_RESULTS)/6_final.odb \
	  SDF_SDC=$(BDT_TABLE_RESULTS)/6_final.sdc SDF_SPEF=$(BDT_TABLE_RESULTS)/6_final.spef \
	  SDF_OUT=$(BDT_TABLE_SDF) $(PNR_EXE) -exit tools/gate_sdf.tcl > $(BDT_TABLE_BUILD)/sdf.log 2>&1 \
	  || { tail -20 $(BDT_TABLE_BUILD)/sdf.log; exit 1; }
	@test -s $(BDT_TABLE_SDF) || { echo "no SDF in $(BDT_TABLE_SDF): see $(BDT_TABLE_BUILD)/sdf.log"; exit 1; }
	$(call run_sv_tb,pjt_bdt_gate_table_reset_tb,$(BDT_TABLE_FILES),,$(BDT_TABLE_BUILD),$(SEED))

# ------------------------------------------------------------------------------
# Gate-level simulation of the synthesized correlator
# ------------------------------------------------------------------------------
PF_GATE_SIZE     ?= default
PF_GATE_TEST     ?= test_pf_random
PF_GATE_NETLIST   = $(BUILD)/synth/pf_$(PF_GATE_SIZE)/netlist.v
PF_GATE_PARAMS    = $(call pf_params,$(PF_GATE_SIZE))
PF_GATE_PACKAGES  = rtl/pjt_pkg.sv rtl/pjt_pf_pkg.sv
PF_GATE_FILES     = $(GATE_MODELS) $(PF_GATE_PACKAGES) $(PF_GATE_NETLIST) $(GATE_SIM_OPTIONS)
PF_GATE_TOP_TB    = dv/tests/gates/pjt_pf_gate_top.sv
PF_GATE_RESET_TB  = dv/tests/gates/pjt_pf_gate_reset_tb.sv

.PHONY: gate-sim-pf gate-reset-x-pf

define pf_gate_netlist_check
	$(if $(PF_GATE_PARAMS),,$(error size $(PF_GATE_SIZE) is not in PF_SIZES))
	@test -f $(PF_GATE_NETLIST) || { echo "no netlist $(PF_GATE_NETLIST): run make synth-pf"; exit 1; }
endef

# The netlist runs inside a wrapper that gives it the packed ports of the RTL
gate-sim-pf: venv
	$(pf_gate_netlist_check)
	$(call run_cocotb,pjt_pf_gate_top,$(PF_GATE_FILES) $(PF_GATE_TOP_TB),$(PF_GATE_TEST),$(PF_TEST_PATH),$(PF_GATE_PARAMS),$(BUILD)/gate_sim/pf_$(PF_GATE_SIZE),$(SEED),)

# Flops start at x, with no random fill
gate-reset-x-pf: venv
	$(pf_gate_netlist_check)
	$(call run_sv_tb,pjt_pf_gate_reset_tb,$(PF_GATE_FILES) $(PF_GATE_RESET_TB),$(PF_GATE_PARAMS),$(BUILD)/gate_reset_x/pf_$(PF_GATE_SIZE),$(SEED))
