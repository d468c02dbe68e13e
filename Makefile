# Takin-ECC build and test

SHELL := /bin/bash
.DEFAULT_GOAL := ci

# Tools and locations
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
CC ?= gcc
CFLAGS ?= -O2 -Wall -Wextra
JOBS ?= 2
TKN_F ?= rtl/tkn.f
TOP ?= tkn_top

# Yosys's abc hangs with a long TMPDIR
export TMPDIR := /tmp

# Targets of one list run RUN_JOBS at a time. A waived mutant row fails
# when it runs alone and is reported as known, like the tests below.
RUN_JOBS ?= 1
RUN_TESTS = MAKE="$(MAKE)" RUN_JOBS=$(RUN_JOBS) \
  KNOWN_FAILING="$(KNOWN_FAILING) $(addprefix mutant-,$(MUTANT_WAIVED))" tools/run_tests.sh

# Tests that fail for a reason given in the README's known issues. They run
# in every make test and are reported as KNOWN instead of failing the run.
KNOWN_FAILING := test-unit_rrs_small

# Shipped builds and their top-level parameters
BUILDS := default soft0 rlt0
BUILD_PARAMS_default :=
BUILD_PARAMS_soft0 := TKN_SOFT=0
BUILD_PARAMS_rlt0 := TKN_RLT=0

# Simulation
# Unit testbenches run for seconds, so their C++ is compiled without optimization,
# which saves about a third of each build. Each generated file is compiled on its
# own (no output groups), so that a mutant copy recompiles only the files that
# its change touches and takes the rest from the compiler cache.
# Every simulator build counts line, branch and user coverage, so that make
# coverage merges the data files of the test runs themselves. The config file
# keeps line and branch points to the RTL. The unit builds also take the
# cover points, which bind only to the units they contain.
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_CHECKERS := $(wildcard dv/checkers/tkn_*_cov.sv) dv/checkers/tkn_cov_binds.sv
VERILATOR_SIM_FLAGS ?= --binary --timing --assert -j $(JOBS) --output-groups 0 \
  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(COVERAGE_CHECKERS) \
  -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
SIM_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+seed+1

# Cache the C and C++ compiles within one run: the Verilator runtime and the
# model, which every testbench repeats, and the unchanged files of each mutant.
# Paths are taken relative to the tree, so that the mutant copies share the cache.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
ifeq ($(filter ccache,$(CC)),)
CC := ccache $(CC)
endif
endif
MACRO_MODELS := dv/macros/*.v

# Build a Verilator testbench in DIR and run it, passing only when it exits
# cleanly and prints a summary with no failures. The run leaves its coverage
# data in DIR/coverage.dat.
# Usage: $(call tkn_sim,DIR,TOP_MODULE,SOURCES_AND_OPTIONS,RUN_ARGUMENTS)
define tkn_sim
	@mkdir -p $(1)
	@rm -f $(1)/coverage.dat
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --top-module $(2) -Mdir $(1)/obj -o sim $(3) > $(1)/build.log 2>&1 \
	  || { cat $(1)/build.log; exit 1; }
	set -o pipefail; $(1)/obj/sim $(SIM_RUN_FLAGS) +verilator+coverage+file+$(1)/coverage.dat $(4) 2>&1 \
	  | tee $(1)/run.log
	@grep -Eq '^[1-9][0-9]* passed, 0 failed$$' $(1)/run.log \
	  || { echo "$(2): no passing summary line"; exit 1; }
endef

# Lists that the make fragments extend
UNIT_TESTS :=
MODEL_TESTS :=
TOP_TESTS :=
MURPHI_MODELS :=
MUTANT_CI :=

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/model/*.mk)
include $(wildcard dv/tb/tb.mk)
include $(wildcard dv/murphi/model.mk)
include $(wildcard dv/formal/formal.mk)
include $(wildcard dv/gate/gate.mk)
include $(wildcard dv/coverage/coverage.mk)
include $(wildcard syn/*.mk)
include $(wildcard tools/*.mk)

.PHONY: ci lint elab test coverage model formal clean help

# Continuous integration. The targets of lint, elab, test, formal and the
# mutant rows run side by side in one list, RUN_JOBS at a time. The top-level
# builds and the longest tests start first, so that the run does not end
# waiting on one of them, and the short checks fill the cores at the end. The
# coverage report starts when every test whose data it merges has ended.
CI_LIST = $(TEST_FIRST) $(FORMAL_TARGETS) $(if $(MUTANT_CI),$(MUTANT_TARGETS)) $(TEST_LAST) \
  $(LINT_TARGETS) $(ELAB_TARGETS) $(COVERAGE_TARGET)

ci:
	@$(RUN_TESTS) ci $(CI_LIST)

# Lint. Verilator's -Wall covers unused signals and honours the *_unused names
# given to nets left unused on purpose, which slang has no way to recognize, so
# slang runs its default and extra warnings without the unused group. Every
# warning fails the run. The synth view lints the macro-tiled RAM wrappers
# against the macro models.
VERILATOR_LINT_FLAGS := --lint-only -Wall dv/lint/verilator.vlt
SLANG_LINT_FLAGS := -Wextra -Werror --error-limit=0
LINT_VIEWS := $(BUILDS) synth
LINT_TARGETS := $(foreach view,$(LINT_VIEWS),lint-verilator-$(view) lint-slang-$(view))

lint:
	@$(RUN_TESTS) lint $(LINT_TARGETS)

lint-verilator-synth:
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) +define+TKN_SYNTH -f $(TKN_F) $(MACRO_MODELS) --top-module $(TOP)

lint-slang-synth:
	$(SLANG) $(SLANG_LINT_FLAGS) -D TKN_SYNTH -f $(TKN_F) $(MACRO_MODELS) --top $(TOP)

lint-verilator-%:
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f $(TKN_F) --top-module $(TOP) \
	  $(addprefix -G,$(BUILD_PARAMS_$*))

lint-slang-%:
	$(SLANG) $(SLANG_LINT_FLAGS) -f $(TKN_F) --top $(TOP) $(addprefix -G ,$(BUILD_PARAMS_$*))

# Elaboration checks, with the input-to-output paths of every layout block
ELAB_TARGETS = $(addprefix elab-,$(BUILDS)) $(ELAB_BLOCK_TARGETS)

elab:
	@$(RUN_TESTS) elab $(ELAB_TARGETS)

elab-%:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/$*.log $(BUILD)/elab/$*.failed
	$(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang -f $(TKN_F) --top $(TOP) $(addprefix -G ,$(BUILD_PARAMS_$*)); script syn/elab.ys' \
	  > /dev/null || touch $(BUILD)/elab/$*.failed
	@syn/elab_check.sh $(BUILD)/elab/$*.log $*
	@if [ -e $(BUILD)/elab/$*.failed ]; then echo "elab $*: Yosys failed"; exit 1; fi

# Tests. A unit listed by name runs as test-<name>.
UNIT_TEST_TARGETS = $(foreach unit,$(UNIT_TESTS),$(if $(filter test-%,$(unit)),$(unit),test-$(unit)))

# Each top-level configuration is built once, by its own target, and its
# tests start when that build has ended. The libraries that the builds share
# are made before them, so that builds side by side never make one twice.
TEST_BUILD_TARGETS = tb-prebuild $(foreach config,$(TB_CONFIGS),tb-build-$(config)@tb-prebuild)
TOP_TEST_TARGETS = $(foreach config,$(TB_CONFIGS),$(foreach test,$(TB_TESTS_$(config)),test-$(test)@tb-build-$(config)))

# Tests of half a minute or more, counted in CPU time
TEST_LONG := test-top_axi_backpressure test-top_recovery_random test-top_random \
  test-top_recovery_contexts_busy test-top_throughput test-top_stats \
  test-unit_rrs test-unit_lsd test-unit_sfb model-accuracy-short

.PHONY: tb-prebuild

tb-prebuild: $(MODEL_SELFTEST) $(TB_C_LIB)

tb-build-%: $(TB_BUILD)/%/obj/sim
	@echo "tb: the $* configuration is built"

# The test list in two halves: builds and long tests first, then the short
# tests, between which make ci puts the mutant rows
TEST_FIRST = $(TEST_BUILD_TARGETS) $(filter $(addsuffix @%,$(TEST_LONG)),$(TOP_TEST_TARGETS)) \
  $(filter $(TEST_LONG),$(UNIT_TEST_TARGETS) $(MODEL_TESTS)) $(filter-out $(TEST_LONG),$(UNIT_TEST_TARGETS))
TEST_LAST = $(filter-out $(addsuffix @%,$(TEST_LONG)),$(TOP_TEST_TARGETS)) $(filter-out $(TEST_LONG),$(MODEL_TESTS))

test:
	@$(RUN_TESTS) test $(TEST_FIRST) $(TEST_LAST)

# The tests, then the coverage report on their data
coverage:
	@$(RUN_TESTS) coverage $(TEST_FIRST) $(TEST_LAST) $(COVERAGE_TARGET)

# Murphi models, outside CI
model:
	@$(RUN_TESTS) model $(MURPHI_MODELS)

clean:
	rm -rf $(BUILD)

help:
	@echo "Targets: ci lint elab test coverage model formal gate-reset clean, and those of the make fragments"
	@echo "Unit tests: $(UNIT_TEST_TARGETS)"
	@echo "Model tests: $(MODEL_TESTS)"
	@echo "Top-level tests: $(TOP_TESTS)"
	@echo "Murphi models: $(MURPHI_MODELS)"
