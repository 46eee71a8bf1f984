# ==============================================================================
# formal.mk : formal proofs at reduced size
# ==============================================================================
FORMAL_DIR     = formal
FORMAL_BUILD  ?= $(BUILD)/formal
FORMAL_TIMEOUT ?= 900

# Every task of every proof file runs in turn. A task passes only when the
# prover exits 0 and its status file reads PASS, so a timeout, an error or an
# undecided result fails the target.
.PHONY: formal
formal:
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@fail=0; \
	for file in $(FORMAL_DIR)/*.sby; do \
	  name=$$(basename $$file .sby); \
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
