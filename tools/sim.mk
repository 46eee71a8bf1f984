# ==============================================================================
# sim.mk : simulator, elaboration-lint and synthesis commands
# ==============================================================================

# ------------------------------------------------------------------------------
# Simulator (cocotb through the VPI)
# ------------------------------------------------------------------------------
SIM_EXE      ?= poppy

# Asked of cocotb on first use and kept, because each call starts Python and
# a test run has over a hundred simulations
COCOTB_VPI    = $(eval COCOTB_VPI := $(shell $(VENV_BIN)/cocotb-config --lib-name-path vpi icarus))$(COCOTB_VPI)
COCOTB_USERS  = $(eval COCOTB_USERS := $(shell $(VENV_BIN)/cocotb-config --libpython);$(shell \
                  $(VENV_BIN)/python -m cocotb_tools.config --pygpi-entry-point))$(COCOTB_USERS)

# $(call run_cocotb,TOP,FILES,MODULE,PATH,PARAMS,BUILD,SEED,EXTRA)
define run_cocotb
	@mkdir -p $(6)
	@rm -f $(6)/results.xml
	@echo "sim $(3) on $(1) $(5) seed $(7)"
	@command -v $(SIM_EXE) >/dev/null || { echo "simulator $(SIM_EXE) not found"; exit 1; }
	@PATH=$(VENV_BIN):$$PATH \
	  COCOTB_TEST_MODULES=$(3) COCOTB_TOPLEVEL=$(1) \
	  COCOTB_RESULTS_FILE=$(abspath $(6))/results.xml COCOTB_RANDOM_SEED=$(7) \
	  PYGPI_PYTHON_BIN=$(VENV_BIN)/python GPI_USERS="$(COCOTB_USERS)" \
	  PYTHONPATH=$(abspath $(4)):$(abspath dv/model):$(abspath dv/tb) \
	  $(SIM_EXE) sim $(2) --top $(1) --timescale 1ns/1ps --seed $(7) \
	    -vpi $(COCOTB_VPI) $(foreach p,$(5),-G $(p)) $(8) \
	    > $(6)/sim.log 2>&1 || { tail -40 $(6)/sim.log; exit 1; }
	@$(VENV_BIN)/python dv/scripts/check_results.py $(6)/results.xml $(6)/sim.log
endef

# Random start state of every flop of the named module
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# ------------------------------------------------------------------------------
# Elaboration lint (latches, loops, undriven and multiply driven nets, reads
# past the end of an array)
# ------------------------------------------------------------------------------
ELAB_EXE ?= gatesyn

# $(call run_elab,FILELIST,PARAMS,BUILD[,TOP])
define run_elab
	@mkdir -p $(3)
	@command -v $(ELAB_EXE) >/dev/null || { echo "elaboration tool $(ELAB_EXE) not found"; exit 1; }
	$(ELAB_EXE) lint --top $(or $(strip $(4)),pjt_top) --rules chip --no-latches $(foreach p,$(2),-G $(p)) -f $(1) \
	  > $(3)/elab.log 2>&1 || { cat $(3)/elab.log; exit 1; }
	@grep -n 'SV-276' $(3)/elab.log; test $$? -eq 1 || { echo "$(3)/elab.log: read past the end of an array (SV-276)"; exit 1; }
	@tail -5 $(3)/elab.log
endef

# ------------------------------------------------------------------------------
# Plain SystemVerilog testbench, judged by the simulator's exit code
# ------------------------------------------------------------------------------
# $(call run_sv_tb,TOP,FILES,PARAMS,BUILD,SEED)
define run_sv_tb
	@mkdir -p $(4)
	@rm -f $(4)/results.xml
	@echo "sim $(1) $(3) seed $(5)"
	@command -v $(SIM_EXE) >/dev/null || { echo "simulator $(SIM_EXE) not found"; exit 1; }
	@$(SIM_EXE) sim $(2) --top $(1) --timescale 1ns/1ps --seed $(5) $(foreach p,$(3),-G $(p)) \
	  > $(4)/sim.log 2>&1; \
	  $(VENV_BIN)/python dv/scripts/sv_result.py $(1) $$? $(4)/sim.log $(4)/results.xml
endef
