# Murphi models

MURPHI_DIR := dv/murphi
MURPHI_BUILD ?= $(or $(BUILD),build)/murphi
MURPHI_CFLAGS := -O2 -mcx16
MURPHI_THREADS ?= 2
MURPHI_TIMEOUT := 300

# Runs as name,model,constants,deadlock mode,expected result
# Constants are NAME=value pairs joined by "+", set in a copy of the model
# ("-" runs it as written). A variant must stop on the error given, with "_"
# standing for a space.
MURPHI_RUNS := \
  slots_ownership,slots_ownership,-,stuck,pass \
  slots_stream_faults,slots_ownership,STREAM_FAULTS=2+RESULT_FAILURES=false,stuck,pass \
  slots_soft_faults,slots_ownership,STREAM_FAULTS=1+SOFT_FAULTS_ONLY=true,stuck,pass \
  slots_no_priority,slots_ownership,PRIORITY_RULE=false,stuck,deadlock \
  slots_blocking_report,slots_ownership,FAILURE_STORE=false,stuck,deadlock \
  slots_hard_first,slots_ownership,SOFT_FIRST=false,stuck,passes_a_waiting_working_set \
  cbm_cycle,cbm_cycle,-,stuttering,pass \
  cbm_cycle_shared_encoder,cbm_cycle,INGEST_HIGH=false,stuttering,two_owner_changes \
  cbm_cycle_no_hold,cbm_cycle,PRIORITY_HOLD=false,stuttering,two_owner_changes \
  cbm_cycle_no_offer_hold,cbm_cycle,OFFER_HOLD=false,stuttering,output_offer_changed \
  cbm_cycle_hard_first,cbm_cycle,SOFT_FIRST=false,stuttering,passes_a_waiting_working_set

MURPHI_MODELS += model-murphi

.PHONY: model-murphi
model-murphi:
	@mkdir -p $(MURPHI_BUILD)
	@if ! command -v rumur >/dev/null; then \
	  echo "model: rumur not found (Debian package rumur)"; \
	  echo "0 passed, 1 failed"; \
	  exit 1; \
	fi; \
	passed=0; \
	failed=0; \
	for run in $(MURPHI_RUNS); do \
	  set -- $$(echo $$run | tr , ' '); \
	  name=$$1; model=$$2; constants=$$3; mode=$$4; expect=$$5; \
	  out=$(MURPHI_BUILD)/$$name; \
	  echo "model $$name: generating"; \
	  cp $(MURPHI_DIR)/$$model.m $$out.m; \
	  missing=; \
	  for constant in $$(echo $$constants | tr + ' '); do \
	    [ $$constant = - ] && continue; \
	    key=$${constant%%=*}; value=$${constant#*=}; \
	    sed -i "s/^  $$key: .*;/  $$key: $$value;/" $$out.m; \
	    grep -q "^  $$key: $$value;" $$out.m || missing="$$missing $$key"; \
	  done; \
	  if [ -n "$$missing" ]; then \
	    echo "model $$name: FAIL (constant$$missing not found in $$model.m)"; \
	    failed=$$((failed + 1)); \
	    continue; \
	  fi; \
	  threads=$(MURPHI_THREADS); \
	  [ $$expect = pass ] || threads=1; \
	  if ! { rumur -q --threads $$threads --deadlock-detection $$mode -o $$out.c $$out.m && \
	         gcc $(MURPHI_CFLAGS) -o $$out $$out.c -lpthread; } > $$out.build.log 2>&1; then \
	    echo "model $$name: FAIL (verifier did not build, see $$out.build.log)"; \
	    failed=$$((failed + 1)); \
	    continue; \
	  fi; \
	  echo "model $$name: checking"; \
	  start=$$(date +%s); \
	  timeout $(MURPHI_TIMEOUT) ./$$out > $$out.log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states,.*/\1/p' $$out.log | tail -n 1); \
	  rules=$$(sed -n 's/^[[:space:]]*[0-9][0-9]* states, \([0-9][0-9]*\) rules fired.*/\1/p' $$out.log | tail -n 1); \
	  error=$$(sed -n '/error trace for the error:/{n;n;p;q;}' $$out.log | sed 's/^[[:space:]]*//'); \
	  if [ $$rc -eq 124 ]; then \
	    verdict="FAIL (ran past $(MURPHI_TIMEOUT) s)"; \
	  elif [ $$expect = pass ]; then \
	    if [ $$rc -eq 0 ] && grep -q 'No error found' $$out.log && [ -n "$$states" ]; then \
	      verdict="PASS (no error)"; \
	    else \
	      verdict="FAIL ($${error:-verifier exit $$rc})"; \
	    fi; \
	  else \
	    want=$$(echo $$expect | tr _ ' '); \
	    if [ $$rc -ne 0 ] && echo "$$error" | grep -qF "$$want"; then \
	      verdict="PASS (stops on the expected error: $$error)"; \
	    else \
	      verdict="FAIL (expected an error with '$$want', got '$${error:-verifier exit $$rc}')"; \
	    fi; \
	  fi; \
	  echo "model $$name: $$verdict, $${states:-no} states, $${rules:-no} rules fired, $$seconds s, log $$out.log"; \
	  case "$$verdict" in PASS*) passed=$$((passed + 1));; *) failed=$$((failed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
