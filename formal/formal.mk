# ==============================================================================
# formal.mk : formal proofs at reduced size
# ==============================================================================
FORMAL_DIR     = formal
FORMAL_BUILD  ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS  ?= $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))

# Every task of every proof file runs in turn. A task passes only when the
# prover exits 0 and its status file reads PASS, so a timeout, an error or an
# undecided result fails the target. A proof that assumes the lemmas of
# other files never runs without them, as listed below (proof:lemma).
FORMAL_LEMMAS = sort_merge:sort_network sort_merge:sort_merge_step sort_reference:sort_insert

.PHONY: formal
formal:
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@for pair in $(FORMAL_LEMMAS); do \
	  proof=$${pair%%:*}; lemma=$${pair#*:}; \
	  case " $(FORMAL_PROOFS) " in *" $$proof "*) \
	    case " $(FORMAL_PROOFS) " in *" $$lemma "*) ;; \
	      *) echo "formal: $$proof needs its lemma $$lemma"; exit 1 ;; esac ;; esac; \
	done
	@mkdir -p $(FORMAL_BUILD)
	@fail=0; \
	for name in $(FORMAL_PROOFS); do \
	  tasks=$$(cd $(FORMAL_DIR) && sby --dumptasks $$name.sby); \
	  [ -n "$$tasks" ] || tasks=default; \
	  for task in $$tasks; do \
	    dir=$(abspath $(FORMAL_BUILD))/$$name-$$task; \
	    log=$(abspath $(FORMAL_BUILD))/$$name-$$task.log; \
	    [ $$task = default ] && args="" || args=$$task; \
	    start=$$(date +%s); \
	    ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$name.sby $$args ) \
	      > $$log 2>&1; rc=$$?; \
	    status=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null); \
	    seconds=$$(( $$(date +%s) - start )); \
	    if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then \
	      echo "formal $$name $$task: PASS ($$seconds s)"; \
	    else \
	      echo "formal $$name $$task: FAIL (exit $$rc, status $${status:-none}, $$seconds s)"; \
	      grep -E "summary|Assert failed" $$log | tail -8; \
	      fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
