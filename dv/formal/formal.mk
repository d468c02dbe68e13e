# Formal proofs

FORMAL_DIR := dv/formal
FORMAL_BUILD ?= $(or $(BUILD),build)/formal
SBY ?= sby
FORMAL_TIMEOUT := 900

# Proofs as name,script,task ("-" for a script without tasks). Every proof
# is unbounded (abc pdr) and passes only on a proof; a counterexample, an
# unknown result, an error or the timeout fails it.
FORMAL_PROOFS := \
  fifo_depth4,fifo,depth4 \
  fifo_depth3,fifo,depth3 \
  fifo_depth2,fifo,depth2 \
  fifo_depth1,fifo,depth1 \
  rst_sync,rst_sync,- \
  cbm,cbm,- \
  rrs_cpl,rrs_cpl,- \
  rrs_req,rrs_req,- \
  rlt,rlt,-

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@if ! command -v $(SBY) >/dev/null; then \
	  echo "formal: $(SBY) not found"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	passed=0; \
	failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  set -- $$(echo $$proof | tr , ' '); \
	  name=$$1; script=$$2; task=$$3; \
	  [ $$task = - ] && task=; \
	  echo "formal $$name: proving"; \
	  start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$$name $(FORMAL_DIR)/$$script.sby $$task \
	    > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 124 ]; then \
	    verdict="FAIL (ran past $(FORMAL_TIMEOUT) s)"; \
	  elif [ $$rc -eq 0 ] && grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$$name.log; then \
	    verdict="PASS (proved)"; \
	  else \
	    verdict="FAIL ($$(grep -o 'DONE ([A-Z]*' $(FORMAL_BUILD)/$$name.log | tail -n 1 | cut -c7-)" ; \
	    verdict="$$verdict, $$(grep -c 'Assert failed' $(FORMAL_BUILD)/$$name.log) failed assertions)"; \
	  fi; \
	  echo "formal $$name: $$verdict, $$seconds s, log $(FORMAL_BUILD)/$$name.log"; \
	  case "$$verdict" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
