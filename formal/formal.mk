# ==============================================================================
# formal.mk : formal proofs at reduced size
# ==============================================================================
FORMAL_DIR     = formal
FORMAL_BUILD  ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS  ?= $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))

# Every task of every proof file runs as a job of its own, named PROOF.TASK. A
# task passes only when the prover exits 0 and its status file reads PASS, so
# a timeout, an error or an undecided result fails the target. A proof that
# assumes the lemmas of other files never runs without them, as listed below
# (proof:lemma).
FORMAL_LEMMAS = sort_merge:sort_network sort_merge:sort_merge_step sort_reference:sort_insert \
                bdt_merge:bdt_merge_network bdt_merge:bdt_merge_step bdt_merge_reference:bdt_merge_insert \
                bdt_engine:bdt_engine_walk bdt_engine_walk:bdt_engine_tables \
                pf_sort:pf_sort_group pf_sort:pf_sort_step pf_sort:pf_sort_charged \
                pf_sort_charged:pf_sort_group pf_sort_charged:pf_sort_step \
                pf_sort_insert_step:pf_sort_insert pf_sort_insert_group:pf_sort_insert \
                pf_sort_reference:pf_sort_insert_group pf_sort_reference:pf_sort_group \
                pf_sort_reference:pf_sort_reference_charged \
                pf_sort_reference_charged:pf_sort_insert_step pf_sort_reference_charged:pf_sort_group

# Listed on first use and kept, because each file costs a prover start
FORMAL_TASK_LIST = $(foreach name,$(FORMAL_PROOFS), \
                     $(addprefix $(name).,$(or $(shell cd $(FORMAL_DIR) && sby --dumptasks $(name).sby),default)))
FORMAL_TASKS     = $(eval FORMAL_TASKS := $(FORMAL_TASK_LIST))$(FORMAL_TASKS)

# Started first, because they set the length of a parallel run
FORMAL_FIRST ?= pf_sort.default pf_sort_insert_group.default out_frames.cluster_bmc bdt_merge_insert.default \
                sort_insert.default bdt_merge_reference.default out_frames.tag_bmc pf_frames.default \
                bdt_engine_walk.default bdt_beats.default pf_sort_insert_step.default pf_sort_reference.default \
                pf_sort_step.default pf_sort_insert.default bdt_engine_tables.default bdt_engine.default \
                pf_sort_charged.default pf_sort_reference_charged.default
FORMAL_ORDER  = $(foreach t,$(FORMAL_FIRST),$(filter $(t),$(FORMAL_TASKS))) $(filter-out $(FORMAL_FIRST),$(FORMAL_TASKS))

.PHONY: formal
formal:
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@for pair in $(FORMAL_LEMMAS); do \
	  proof=$${pair%%:*}; lemma=$${pair#*:}; \
	  case " $(FORMAL_PROOFS) " in *" $$proof "*) \
	    case " $(FORMAL_PROOFS) " in *" $$lemma "*) ;; \
	      *) echo "formal: $$proof needs its lemma $$lemma"; exit 1 ;; esac ;; esac; \
	done
	@test -n "$(strip $(FORMAL_ORDER))" || { echo "formal: no proof found"; exit 1; }
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@$(call timed,formal) $(MAKE) --no-print-directory -k $(PARALLEL) $(addprefix formal-task-,$(FORMAL_ORDER))

formal-task-%:
	@dir=$(abspath $(FORMAL_BUILD))/$(subst .,-,$*); \
	  start=$$(date +%s); \
	  ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) \
	      sby -f -d $$dir $(basename $*).sby $(filter-out default,$(subst .,,$(suffix $*))) ) \
	    > $$dir.log 2>&1; rc=$$?; \
	  status=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	    echo "formal $(subst ., ,$*): PASS ($$seconds s)"; \
	  else \
	    echo "formal $(subst ., ,$*): FAIL (exit $$rc, status $${status:-none}, $$seconds s)"; \
	    grep -E "summary|Assert failed" $$dir.log | tail -8; \
	    exit 1; \
	  fi
