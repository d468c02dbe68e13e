# Coverage report

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_PLAN := doc/test_plan.rst
COVERAGE_MIN_LINE := 90
COVERAGE_MIN_BRANCH := 90

# Data files of the unit and top-level test runs. The collision test of the
# RAM checker ends on its assertion, so it leaves none.
COVERAGE_UNIT_DATA = $(UNIT_BFD_BUILD)/coverage.dat $(UNIT_CBM_BUILD)/coverage.dat \
  $(foreach test,$(filter-out ram_collision,$(COMMON_TESTS)),$(COMMON_BUILD)/$(test)/coverage.dat) \
  $(UNIT_ENC_BUILD)/coverage.dat $(UNIT_ING_BUILD)/coverage.dat \
  $(foreach view,rtl synth reversed,$(UNIT_LSD_BUILD)/$(view)/coverage.dat) \
  $(UNIT_OUT_BUILD)/coverage.dat \
  $(foreach case,$(REG_UNIT_CASES),$(REG_UNIT_BUILD)/$(firstword $(subst :, ,$(case)))-$(or $(word 2,$(subst :, ,$(case))),1).dat) \
  $(foreach view,default synth,$(UNIT_RLT_BUILD)/$(view)/coverage.dat) \
  $(foreach config,default soft0 rlt0,$(UNIT_RRS_BUILD)/$(config)/coverage.dat) \
  $(UNIT_SFB_BUILD)/coverage.dat
# A top-level test in KNOWN_FAILING ends on its failure, which leaves no data
# file, so the report neither merges nor waits for it.
COVERAGE_TOP_DATA = $(foreach config,$(TB_CONFIGS),\
  $(foreach test,$(filter-out $(KNOWN_FAILING:test-%=%),$(TB_TESTS_$(config))),\
  $(foreach seed,$(call tb_seeds,$(test)),$(TB_BUILD)/logs/$(test)-$(seed).dat)))
COVERAGE_DATA = $(COVERAGE_UNIT_DATA) $(COVERAGE_TOP_DATA)

# The report waits for every test whose data it merges
COVERAGE_TESTS = $(filter-out $(KNOWN_FAILING),$(UNIT_TEST_TARGETS)) \
  $(filter-out $(KNOWN_FAILING),$(addprefix test-,$(foreach config,$(TB_CONFIGS),$(TB_TESTS_$(config)))))
coverage_empty :=
coverage_space := $(coverage_empty) $(coverage_empty)
COVERAGE_TARGET = coverage-report$(subst $(coverage_space),,$(addprefix @,$(COVERAGE_TESTS)))

.PHONY: coverage-report

# Merge the data of the last test runs and check it against the thresholds
# and the test plan. A data file that is missing fails the report.
coverage-report:
	@mkdir -p $(COVERAGE_BUILD)
	@rm -f $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/merged.info
	@missing=0; \
	for data in $(COVERAGE_DATA); do \
	  if [ ! -s $$data ]; then echo "coverage: FAIL $$data is missing"; missing=$$((missing + 1)); fi; \
	done; \
	if [ $$missing -ne 0 ]; then echo "coverage: $$missing data files missing, run make test first"; exit 1; fi
	@echo "coverage: merging $(words $(COVERAGE_DATA)) data files"
	$(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/merged.dat
	$(PYTHON) tools/coverage.py $(COVERAGE_BUILD)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(COVERAGE_PLAN) --min-line $(COVERAGE_MIN_LINE) --min-branch $(COVERAGE_MIN_BRANCH) \
	  | tee $(COVERAGE_BUILD)/report.txt; \
	  status=$${PIPESTATUS[0]}; \
	  if [ $$status -eq 0 ]; then echo "1 passed, 0 failed"; else echo "0 passed, 1 failed"; fi; \
	  exit $$status
