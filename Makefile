# ==============================================================================
# Makefile : lint, elaboration, tests and synthesis of Pericona-JTP
# ==============================================================================

PYTHON    ?= python3
BUILD     ?= build
VENV      ?= $(BUILD)/venv
VENV_BIN   = $(abspath $(VENV))/bin
SEED      ?= 1
CLUSTER_F  = rtl/build_cluster.f
TAG_F      = rtl/build_tag.f
CHECK_F    = rtl/checkers.f
CHECK_TAG_F = rtl/checkers_tag.f

include tools/sim.mk
include bdt.mk
include pf.mk

JOBS ?= $(shell nproc)

# A sub-make joins the jobserver of a parallel parent and starts its own otherwise
PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(JOBS))

# $(call timed,NAME) prefixes a command that prints the wall and CPU time of NAME
timed = /usr/bin/time -f "time $(1): %e s wall, %U s user, %S s system"

.PHONY: all lint test elab synth synth-jet pnr venv sim clean
all: lint test elab

# ------------------------------------------------------------------------------
# Python environment
# ------------------------------------------------------------------------------
venv: $(VENV)/.done
$(VENV)/.done: dv/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV_BIN)/pip install --quiet --disable-pip-version-check -r dv/requirements.txt
	@touch $@

# ------------------------------------------------------------------------------
# Lint of each shipped build
# ------------------------------------------------------------------------------
LINT_BUILDS = cluster:0:$(CLUSTER_F) tag:1:$(TAG_F)

# Recipe lines are expanded together before the first runs, so the $(shell
# date) of the last line holds the start time.
lint:
	@for entry in $(LINT_BUILDS); do \
	  name=$${entry%%:*}; rest=$${entry#*:}; tag=$${rest%%:*}; files=$${rest#*:}; \
	  echo "lint $$name: verilator"; \
	  verilator --lint-only -Wall --top-module pjt_top -GTAG_BUILD=$$tag \
	    rtl/lint_waivers.vlt -f $$files || exit 1; \
	  echo "lint $$name: slang"; \
	  slang --quiet --top pjt_top -G TAG_BUILD=$$tag -f $$files || exit 1; \
	done
	@$(MAKE) --no-print-directory lint-bdt
	@$(MAKE) --no-print-directory lint-pf
	@echo "time lint: $$(( $$(date +%s) - $(shell date +%s) )) s wall"

# ------------------------------------------------------------------------------
# Elaboration checks of each shipped build
# ------------------------------------------------------------------------------
elab:
	$(call run_elab,$(CLUSTER_F),TAG_BUILD=0,$(BUILD)/elab/cluster)
	$(call run_elab,$(TAG_F),TAG_BUILD=1,$(BUILD)/elab/tag)
	@$(MAKE) --no-print-directory elab-bdt
	@$(MAKE) --no-print-directory elab-pf
	@echo "time elab: $$(( $$(date +%s) - $(shell date +%s) )) s wall"

# ------------------------------------------------------------------------------
# One cocotb module (for development)
# ------------------------------------------------------------------------------
SIM_PARAMS ?=
SIM_BUILD  ?= $(BUILD)/sim
sim: venv
	$(call run_cocotb,$(SIM_TOP),$(SIM_FILES),$(SIM_MODULE),$(SIM_PATH),$(SIM_PARAMS),$(SIM_BUILD),$(SEED),)

# ------------------------------------------------------------------------------
# Test suite
# ------------------------------------------------------------------------------
TEST_DIR = $(BUILD)/test
UNIT_PKG = rtl/pjt_pkg.sv rtl/pjt_ram.sv

LINK_FILES = $(UNIT_PKG) rtl/pjt_link_rx.sv rtl/pjt_link_timer.sv rtl/pjt_link_read.sv \
             rtl/pjt_link.sv rtl/checkers/pjt_link_rx_checker.sv \
             rtl/checkers/pjt_link_timer_checker.sv rtl/checkers/pjt_link_checker.sv
SORT_FILES = $(UNIT_PKG) rtl/pjt_sort_network.sv rtl/pjt_sort.sv rtl/checkers/pjt_sort_checker.sv
TAG_FILES  = $(UNIT_PKG) $(filter rtl/pjt_map.sv rtl/pjt_tag%,$(shell grep -v '^//' $(TAG_F))) \
             $(filter rtl/checkers/pjt_map% rtl/checkers/pjt_tag%,$(shell cat $(CHECK_TAG_F))) \
             dv/tests/unit/pjt_tag_tb.sv

TOP_BOTH         = test_top_corners test_top_links test_top_timer test_top_config test_top_review \
                   test_top_registers test_top_random test_top_random_faults test_top_cover test_top_cover_timing \
                   test_top_idle
TOP_TAG_ONLY     = test_top_tag test_top_cover_tag
TOP_CLUSTER_ONLY = test_top_saturation
TOP_TARGETS      = $(foreach m,$(TOP_BOTH),top-cluster-$(m) top-tag-$(m)) \
                   $(foreach m,$(TOP_TAG_ONLY),top-tag-$(m)) \
                   $(foreach m,$(TOP_CLUSTER_ONLY),top-cluster-$(m))

RANDOM_STATE_TARGETS = random-state-cluster-test_top_links random-state-tag-test_top_links \
                       random-state-cluster-test_top_idle random-state-tag-test_top_idle

# The formal harnesses' concurrent properties under random legal stimulus
FORMAL_SIM_TARGETS = formal-sim-sort formal-sim-out-cluster formal-sim-out-tag
FORMAL_SORT_FILES  = $(SORT_FILES) formal/pjt_sort_formal.sv formal/sim/pjt_sort_formal_tb.sv
FORMAL_OUT_FILES   = $(UNIT_PKG) rtl/pjt_out.sv rtl/checkers/pjt_out_checker.sv formal/pjt_out_formal.sv \
                     formal/sim/pjt_out_formal_tb.sv

formal-sim-sort: venv
	$(call run_sv_tb,pjt_sort_formal_tb,$(FORMAL_SORT_FILES),,$(TEST_DIR)/formal_sim_sort,$(SEED))

formal-sim-out-cluster: venv
	$(call run_sv_tb,pjt_out_formal_tb,$(FORMAL_OUT_FILES),TAG_BUILD=0,$(TEST_DIR)/formal_sim_out_cluster,$(SEED))

formal-sim-out-tag: venv
	$(call run_sv_tb,pjt_out_formal_tb,$(FORMAL_OUT_FILES),TAG_BUILD=1,$(TEST_DIR)/formal_sim_out_tag,$(SEED))

TEST_TARGETS = test-model test-unit-sort test-unit-sort-small test-unit-link test-unit-tag \
               $(TOP_TARGETS) $(RANDOM_STATE_TARGETS) $(FORMAL_SIM_TARGETS) \
               $(BDT_TEST_TARGETS) $(BDT_UNIT_TEST_TARGETS) $(BDT_FORMAL_SIM_TARGETS) \
               $(PF_TEST_TARGETS) $(PF_FORMAL_SIM_TARGETS) $(SHARED_FORMAL_SIM_TARGETS)

# Started first, because they set the length of a parallel run
TEST_FIRST ?= top-tag-test_top_random top-tag-test_top_random_faults top-tag-test_top_timer \
              top-cluster-test_top_saturation top-tag-test_top_registers top-tag-test_top_cover \
              top-tag-test_top_tag top-tag-test_top_review
TEST_ORDER  = $(foreach t,$(TEST_FIRST),$(filter $(t),$(TEST_TARGETS))) $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

top-cluster-%: venv
	$(call run_cocotb,pjt_top,-f $(CLUSTER_F) -f $(CHECK_F),$*,dv/tests/top,TAG_BUILD=0,$(TEST_DIR)/cluster_$*,$(SEED),)

random-state-cluster-%: venv
	$(call run_cocotb,pjt_top,-f $(CLUSTER_F) -f $(CHECK_F),$*,dv/tests/top,TAG_BUILD=0,$(TEST_DIR)/random_state_cluster_$*,$(SEED),$(call SIM_RANDOM_STATE,$(SEED),pjt_top))

random-state-tag-%: venv
	$(call run_cocotb,pjt_top,-f $(TAG_F) -f $(CHECK_TAG_F),$*,dv/tests/top,TAG_BUILD=1,$(TEST_DIR)/random_state_tag_$*,$(SEED),$(call SIM_RANDOM_STATE,$(SEED),pjt_top))

top-tag-%: venv
	$(call run_cocotb,pjt_top,-f $(TAG_F) -f $(CHECK_TAG_F),$*,dv/tests/top,TAG_BUILD=1,$(TEST_DIR)/tag_$*,$(SEED),)

test-unit-sort: venv
	$(call run_cocotb,pjt_sort,$(SORT_FILES),test_sort,dv/tests/unit,NUM_RINGS=14 NUM_CANDIDATES=9,$(TEST_DIR)/unit_sort,$(SEED),)

test-unit-sort-small: venv
	$(call run_cocotb,pjt_sort,$(SORT_FILES),test_sort,dv/tests/unit,NUM_RINGS=4 NUM_CANDIDATES=3,$(TEST_DIR)/unit_sort_small,$(SEED),)

test-unit-link: venv
	$(call run_cocotb,pjt_link,$(LINK_FILES),test_link,dv/tests/unit,,$(TEST_DIR)/unit_link,$(SEED),)

test-unit-tag: venv
	$(call run_cocotb,pjt_tag_tb,$(TAG_FILES),test_tag,dv/tests/unit,,$(TEST_DIR)/unit_tag,$(SEED),)

test-model: venv
	@mkdir -p $(TEST_DIR)/model
	@$(VENV_BIN)/python -m pytest -q dv/tests/model --junitxml=$(TEST_DIR)/model/results.xml \
	  -p no:cacheprovider > $(TEST_DIR)/model/pytest.log 2>&1 || true
	@$(VENV_BIN)/python dv/scripts/check_results.py $(TEST_DIR)/model/results.xml $(TEST_DIR)/model/pytest.log

test: venv
	@rm -rf $(TEST_DIR)
	@$(call timed,test) $(MAKE) --no-print-directory -k $(PARALLEL) $(TEST_ORDER); \
	  $(VENV_BIN)/python dv/scripts/summary.py $(TEST_DIR) $$?

clean:
	rm -rf $(BUILD)

# ------------------------------------------------------------------------------
# Synthesis of both builds, area per unit and worst slack
# ------------------------------------------------------------------------------
include tools/synth.mk
include tools/pnr.mk
include tools/gates.mk
include syn/bdt_pnr.mk
include syn/pf_pnr.mk

# ------------------------------------------------------------------------------
# Coverage, formal proofs, mutants
# ------------------------------------------------------------------------------
include dv/coverage.mk
include dv/mutants/mutants.mk
include formal/equiv/equiv.mk
include formal/formal.mk
include formal/pf_formal.mk
include formal/shared_formal.mk

CLUSTER_UNITS = pjt_link pjt_regs pjt_pileup pjt_window pjt_seed pjt_sort pjt_out
TAG_UNITS     = $(CLUSTER_UNITS) pjt_map pjt_tag

# $(call run_steps,NAME,STEPS) runs each step even after a failed one, so
# one call reports them all
define run_steps
	@status=0; for step in $(2); do \
	  $(MAKE) --no-print-directory $$step || { echo "$(1): $$step failed"; status=1; }; \
	done; exit $$status
endef

SYNTH_STEPS = synth-jet synth-bdt synth-pf

synth: venv
	$(call run_steps,synth,$(SYNTH_STEPS))

synth-jet: venv
	$(call run_synth,0,$(CLUSTER_F),$(CLUSTER_UNITS),$(BUILD)/synth/cluster)
	$(call run_synth,1,$(TAG_F),$(TAG_UNITS),$(BUILD)/synth/tag)
	$(SYNTH_REPORT) $(BUILD)/synth "$(TAG_UNITS)"

# ------------------------------------------------------------------------------
# Sign-off: layouts, equivalence of the routed netlists, gate-level checks
# ------------------------------------------------------------------------------
PNR_STEPS = synth pnr-layout pnr-equiv gate-sim gate-reset-x gate-sim-bdt gate-reset-x-bdt \
            gate-reset-table-bdt gate-sim-pf gate-reset-x-pf

pnr: venv
	$(call run_steps,pnr,$(PNR_STEPS))
