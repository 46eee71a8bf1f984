# ==============================================================================
# pf_coverage.mk : coverage builds and runs of the correlator
# ==============================================================================

# ------------------------------------------------------------------------------
# Builds
# ------------------------------------------------------------------------------
# The small and large sizes add no line or branch that the default size and
# the link unit testbench leave unhit, so only the default size is built.
# The link unit testbench is built at four links, because the else arm of its
# track pair sums is taken only with three or more links.
PF_COV_SIZES ?= default

COV_BUILDS += $(addprefix pf_,$(PF_COV_SIZES)) pf_link

COV_TOP_pf_default    = $(PF_TOP)
COV_FILES_pf_default  = -f $(PF_F) -f $(PF_CHECK_F)
COV_PARAMS_pf_default = $(call pf_params,default)
COV_PATH_pf_default   = $(PF_TEST_PATH)
COV_TOP_pf_small      = $(PF_TOP)
COV_FILES_pf_small    = -f $(PF_F) -f $(PF_CHECK_F)
COV_PARAMS_pf_small   = $(call pf_params,small)
COV_PATH_pf_small     = $(PF_TEST_PATH)
COV_TOP_pf_large      = $(PF_TOP)
COV_FILES_pf_large    = -f $(PF_F) -f $(PF_CHECK_F)
COV_PARAMS_pf_large   = $(call pf_params,large)
COV_PATH_pf_large     = $(PF_TEST_PATH)

COV_TOP_pf_link       = pjt_pf_link_tb
COV_FILES_pf_link     = $(PF_LINK_FILES)
COV_PARAMS_pf_link    = $(call pf_params,large)
COV_PATH_pf_link      = dv/tests/pf_unit

# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------
# Only the themes that add lines, branches or cover points to the others run
# here. The random, latency, throughput, reset, config and events themes reach
# nothing that these leave unhit.
PF_COV_THEMES ?= review errors registers orbit windows cover saturation

# Themes of PF_COV_THEMES listed at a size
pf_cov_themes = $(foreach entry,$(PF_TOP_THEMES),\
                  $(if $(and $(filter $(firstword $(subst :, ,$(entry))),$(PF_COV_THEMES)),\
                             $(filter $(1),$(subst $(comma), ,$(lastword $(subst :, ,$(entry)))))),\
                    $(firstword $(subst :, ,$(entry)))))

COV_RUNS += $(foreach size,$(PF_COV_SIZES),\
              $(foreach theme,$(call pf_cov_themes,$(size)),pf_$(size).test_pf_$(theme))) \
            pf_link.test_link
