# ==============================================================================
# bdt_coverage.mk : coverage builds and runs of the trigger classifier
# ==============================================================================

# ------------------------------------------------------------------------------
# Builds
# ------------------------------------------------------------------------------
# The small and large sizes add one branch between them, the merge arm that
# dv/coverage_exclusions.txt leaves out, so they are not built by default. A
# run with the large size must drop that exclusion, which it would then hit.
BDT_COV_SIZES ?= default

COV_BUILDS += $(addprefix bdt_,$(BDT_COV_SIZES)) bdt_engine

COV_TOP_bdt_default    = $(BDT_TOP)
COV_FILES_bdt_default  = -f $(BDT_F) -f $(BDT_CHECK_F)
COV_PARAMS_bdt_default = $(call bdt_params,default)
COV_PATH_bdt_default   = $(BDT_TEST_PATH)
COV_TOP_bdt_small      = $(BDT_TOP)
COV_FILES_bdt_small    = -f $(BDT_F) -f $(BDT_CHECK_F)
COV_PARAMS_bdt_small   = $(call bdt_params,small)
COV_PATH_bdt_small     = $(BDT_TEST_PATH)
COV_TOP_bdt_large      = $(BDT_TOP)
COV_FILES_bdt_large    = -f $(BDT_F) -f $(BDT_CHECK_F)
COV_PARAMS_bdt_large   = $(call bdt_params,large)
COV_PATH_bdt_large     = $(BDT_TEST_PATH)

COV_TOP_bdt_engine     = pjt_bdt_engine_tb
COV_FILES_bdt_engine   = $(BDT_ENGINE_FILES)
COV_PARAMS_bdt_engine  = NUM_ENGINES=4
COV_PATH_bdt_engine    = dv/tests/bdt_unit

# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------
# Theme names of the themes listed at a size
bdt_cov_themes = $(foreach entry,$(BDT_TOP_THEMES),\
                   $(if $(filter $(1),$(subst $(comma), ,$(lastword $(subst :, ,$(entry))))),\
                     $(firstword $(subst :, ,$(entry)))))

COV_RUNS += $(foreach size,$(BDT_COV_SIZES),\
              $(foreach theme,$(call bdt_cov_themes,$(size)),bdt_$(size).test_bdt_$(theme))) \
            bdt_engine.test_engine
