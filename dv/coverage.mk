# ==============================================================================
# coverage.mk : line, branch and cover point coverage of the tests
# ==============================================================================

COV_DIR        = $(BUILD)/coverage
COV_OBJ        = $(COV_DIR)/obj
COV_RUN        = $(COV_DIR)/run
VERILATOR     ?= verilator
VERILATOR_COV ?= verilator_coverage
COV_OPT       ?= -O1
COV_OPT_SLOW  ?= -O0
COV_KINDS     ?= --coverage-line --coverage-user
COV_PLUSARGS  ?=
COV_PLAN       = doc/test_plan.rst
COV_CHECKERS   = rtl/checkers/*.sv
COV_LINE_MIN   = 90
COV_BRANCH_MIN = 90

# Optimization is set here so that the C++ compiler never tunes for the host.
# The code that runs once at start-up is not optimized, because at -O1 it takes
# most of the compile time of a top-level build and saves nothing at run time.
COV_MAKE_OPT  = OPT_FAST=$(COV_OPT) OPT_SLOW=$(COV_OPT_SLOW) OPT_GLOBAL=$(COV_OPT) CXXFLAGS= CFLAGS=

COV_FLAGS     = $(COV_KINDS) --assert --timescale 1ns/1ps \
                -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT
COV_LIB_DIR   = $(shell $(VENV_BIN)/cocotb-config --lib-dir)
COV_MAIN      = $(shell $(VENV_BIN)/cocotb-config --share)/lib/verilator/verilator.cpp
COV_VPI_FLAGS = --vpi --public-flat-rw --prefix Vtop -o Vtop \
                -LDFLAGS "-Wl,-rpath,$(COV_LIB_DIR) -L$(COV_LIB_DIR) -lcocotbvpi_verilator"
COV_USERS     = $(eval COV_USERS := $(shell $(VENV_BIN)/cocotb-config --libpython);$(shell \
                  $(VENV_BIN)/python -m cocotb_tools.config --pygpi-entry-point))$(COV_USERS)

# Sub-makes read the makefile that includes this file.
COV_MAKEFILE ?= $(firstword $(MAKEFILE_LIST))

# ------------------------------------------------------------------------------
# Builds and runs
# ------------------------------------------------------------------------------
# Another make include adds its own builds and runs with +=, before or after
# this file, and gives COV_TOP_, COV_FILES_, COV_PARAMS_ and COV_PATH_ of each
# build. COV_PATH_ defaults to dv/tests/unit for unit_ builds and to
# dv/tests/top otherwise.
COV_BUILDS += cluster tag unit_sort unit_sort_small unit_link unit_tag

COV_TOP_cluster            = pjt_top
COV_FILES_cluster          = -f $(CLUSTER_F) -f $(CHECK_F)
COV_PARAMS_cluster         = TAG_BUILD=0
COV_TOP_tag                = pjt_top
COV_FILES_tag              = -f $(TAG_F) -f $(CHECK_TAG_F)
COV_PARAMS_tag             = TAG_BUILD=1
COV_TOP_unit_sort          = pjt_sort
COV_FILES_unit_sort        = $(SORT_FILES)
COV_PARAMS_unit_sort       = NUM_RINGS=14 NUM_CANDIDATES=9
COV_TOP_unit_sort_small    = pjt_sort
COV_FILES_unit_sort_small  = $(SORT_FILES)
COV_PARAMS_unit_sort_small = NUM_RINGS=4 NUM_CANDIDATES=3
COV_TOP_unit_link          = pjt_link
COV_FILES_unit_link        = $(LINK_FILES)
COV_PARAMS_unit_link       =
COV_TOP_unit_tag           = pjt_tag_tb
COV_FILES_unit_tag         = $(TAG_FILES)
COV_PARAMS_unit_tag        =

# Runs as BUILD.MODULE, each into its own coverage file
COV_RUNS += $(foreach m,$(TOP_TAG_ONLY) $(TOP_BOTH),tag.$(m)) \
            $(foreach m,$(TOP_BOTH) $(TOP_CLUSTER_ONLY),cluster.$(m)) \
            unit_sort.test_sort unit_sort_small.test_sort unit_link.test_link unit_tag.test_tag

# Started first, because they set the length of a parallel run
COV_BUILD_FIRST ?= tag cluster unit_tag unit_link
COV_FIRST       ?= tag.test_top_random tag.test_top_random_faults cluster.test_top_saturation \
                   cluster.test_top_random cluster.test_top_random_faults tag.test_top_cover
COV_BUILD_ORDER  = $(foreach b,$(COV_BUILD_FIRST),$(filter $(b),$(COV_BUILDS))) $(filter-out $(COV_BUILD_FIRST),$(COV_BUILDS))
COV_ORDER        = $(foreach r,$(COV_FIRST),$(filter $(r),$(COV_RUNS))) $(filter-out $(COV_FIRST),$(COV_RUNS))

.PHONY: coverage coverage-report cov-library

# ------------------------------------------------------------------------------
# Verilator library objects, compiled once
# ------------------------------------------------------------------------------
COV_LIBRARY = $(COV_OBJ)/library

# $(call cov_library_commands,DIR) prints the compile commands of the library
# objects of the build in DIR, whether or not they are up to date
cov_library_commands = $(MAKE) -s --no-print-directory -n -B -C $(1) -f Vtop.mk $(COV_MAKE_OPT) \
                       $$($(MAKE) -s --no-print-directory -C $(1) -f Vtop.mk \
                            --eval 'cov-print-objects: ; @echo $$(VK_GLOBAL_OBJS)' cov-print-objects)

# The library objects depend on the Verilator options alone, which every build
# shares, so they are compiled once beside an empty design. A build takes the
# copies only when its own compile commands for them are the same.
cov-library: venv
	@mkdir -p $(COV_LIBRARY)
	@command -v $(VERILATOR) >/dev/null || { echo "$(VERILATOR) not found"; exit 1; }
	@echo 'module cov_library; endmodule' > $(COV_LIBRARY)/cov_library.sv
	@$(VERILATOR) -cc --exe -Mdir $(COV_LIBRARY) --top-module cov_library $(COV_VPI_FLAGS) $(COV_FLAGS) \
	  $(COV_LIBRARY)/cov_library.sv $(COV_MAIN) \
	  > $(COV_LIBRARY)/verilate.log 2>&1 || { tail -40 $(COV_LIBRARY)/verilate.log; exit 1; }
	@$(call cov_library_commands,$(COV_LIBRARY)) > $(COV_LIBRARY)/commands.txt
	@$(MAKE) --no-print-directory -C $(COV_LIBRARY) -f Vtop.mk $(COV_MAKE_OPT) \
	  $$(grep -o ' -o [^ ]*' $(COV_LIBRARY)/commands.txt | cut -c5-) \
	  > $(COV_LIBRARY)/compile.log 2>&1 || { tail -40 $(COV_LIBRARY)/compile.log; exit 1; }

# ------------------------------------------------------------------------------
# Build of one design with coverage counters
# ------------------------------------------------------------------------------
cov-build-%: venv cov-library
	@mkdir -p $(COV_OBJ)/$*
	@echo "coverage build $*"
	@command -v $(VERILATOR) >/dev/null || { echo "$(VERILATOR) not found"; exit 1; }
	@$(VERILATOR) -cc --exe -Mdir $(COV_OBJ)/$* --top-module $(COV_TOP_$*) $(COV_VPI_FLAGS) \
	  $(COV_FLAGS) $(foreach p,$(COV_PARAMS_$*),-G$(p)) $(COV_FILES_$*) $(COV_MAIN) \
	  > $(COV_OBJ)/$*/verilate.log 2>&1 || { tail -40 $(COV_OBJ)/$*/verilate.log; exit 1; }
	@$(call cov_library_commands,$(COV_OBJ)/$*) > $(COV_OBJ)/$*/library.txt
	@if cmp -s $(COV_OBJ)/$*/library.txt $(COV_LIBRARY)/commands.txt; then \
	  for object in $$(grep -o ' -o [^ ]*' $(COV_LIBRARY)/commands.txt | cut -c5-); do \
	    cp $(COV_LIBRARY)/$$object $(COV_LIBRARY)/$${object%.o}.d $(COV_OBJ)/$*/; \
	  done; \
	fi
	@$(MAKE) --no-print-directory -C $(COV_OBJ)/$* -f Vtop.mk $(COV_MAKE_OPT) \
	  > $(COV_OBJ)/$*/compile.log 2>&1 || { tail -40 $(COV_OBJ)/$*/compile.log; exit 1; }

# ------------------------------------------------------------------------------
# Runs of one build, started as soon as that build is done
# ------------------------------------------------------------------------------
cov-runs-%: cov-build-%
	@$(MAKE) -f $(COV_MAKEFILE) --no-print-directory -k $(addprefix cov-run-,$(filter $*.%,$(COV_ORDER)))

# ------------------------------------------------------------------------------
# One cocotb module on its build, failing on a crash or a failed test
# ------------------------------------------------------------------------------
COV_BUILD = $(firstword $(subst ., ,$*))
COV_TOP   = $(COV_TOP_$(COV_BUILD))
COV_PATH  = $(or $(COV_PATH_$(COV_BUILD)),$(if $(filter unit_%,$(COV_BUILD)),dv/tests/unit,dv/tests/top))

cov-run-%:
	@mkdir -p $(COV_RUN)/$*
	@rm -f $(COV_RUN)/$*/results.xml $(COV_RUN)/$*/coverage.dat
	@echo "coverage run $(subst .,: ,$*) seed $(SEED)"
	@start=$$(date +%s); \
	  PATH=$(VENV_BIN):$$PATH \
	  COCOTB_TEST_MODULES=$(lastword $(subst ., ,$*)) COCOTB_TOPLEVEL=$(COV_TOP) TOPLEVEL_LANG=verilog \
	  COCOTB_RESULTS_FILE=$(abspath $(COV_RUN))/$*/results.xml COCOTB_RANDOM_SEED=$(SEED) \
	  PYGPI_PYTHON_BIN=$(VENV_BIN)/python GPI_USERS="$(COV_USERS)" \
	  PYTHONPATH=$(abspath $(COV_PATH)):$(abspath dv/model):$(abspath dv/tb) \
	  $(COV_OBJ)/$(COV_BUILD)/Vtop +verilator+coverage+file+$(COV_RUN)/$*/coverage.dat $(COV_PLUSARGS) \
	    > $(COV_RUN)/$*/sim.log 2>&1; status=$$?; \
	  echo $$(( $$(date +%s) - start )) > $(COV_RUN)/$*/seconds; \
	  if [ $$status -ne 0 ]; then tail -40 $(COV_RUN)/$*/sim.log; echo "$*: exit status $$status"; exit 1; fi
	@test -s $(COV_RUN)/$*/coverage.dat || { echo "$*: no coverage file"; exit 1; }
	@$(VENV_BIN)/python dv/scripts/check_results.py $(COV_RUN)/$*/results.xml $(COV_RUN)/$*/sim.log

# ------------------------------------------------------------------------------
# Every build and run, merge, annotated sources and summary
# ------------------------------------------------------------------------------
coverage: venv
	@$(call timed,coverage) $(MAKE) -f $(COV_MAKEFILE) --no-print-directory coverage-report

coverage-report:
	@rm -rf $(COV_RUN) $(COV_DIR)/annotated $(COV_DIR)/merged.dat $(COV_DIR)/merged.info
	@$(MAKE) -f $(COV_MAKEFILE) --no-print-directory -k $(PARALLEL) $(addprefix cov-runs-,$(COV_BUILD_ORDER)); \
	  status=$$?; \
	  $(VENV_BIN)/python dv/scripts/summary.py $(COV_RUN) $$status || status=1; \
	  dats=$$(ls $(COV_RUN)/*/coverage.dat 2>/dev/null); \
	  [ -n "$$dats" ] || { echo "no coverage files"; exit 1; }; \
	  $(VERILATOR_COV) --write $(COV_DIR)/merged.dat $$dats > $(COV_DIR)/merge.log 2>&1 || exit 1; \
	  $(VERILATOR_COV) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat || exit 1; \
	  $(VERILATOR_COV) --annotate $(COV_DIR)/annotated --annotate-all --annotate-min 1 --annotate-points \
	    $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || exit 1; \
	  $(VENV_BIN)/python dv/scripts/coverage_summary.py $(COV_DIR) dv/coverage_exclusions.txt \
	    --plan $(COV_PLAN) --checkers '$(COV_CHECKERS)' \
	    --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) || status=1; \
	  exit $$status
