# Mutant runs

# Units whose own tests pass, so that their rows of the table run
MUTANT_UNITS := common ing cbm bfd reg out enc rlt sfb lsd cnu rrs
MUTANT_CI := yes

# Survivors proved equivalent, as ID:OUTPUT=VALID,... with the outputs and
# registers compared only under a valid, or as ID:@TASK with the SymbiYosys
# task whose properties prove the row equivalent. %pdr or %induction runs
# only the engine that finishes the row's miter.
MUTANT_EQUIVALENT := M04:@dv/unit/ing/tkn_ing_fin_prop.sby \
  M11:%pdr M13:%pdr M07:@dv/unit/bfd/tkn_bfd_rows_prop.sby

# Survivors waived, at most two; doc/mutants.rst gives each one's reason
MUTANT_WAIVED := M25

# Whole-unit miters too long for a run, proved apart with make
# mutant-miter-<id>. The M07 miter takes about 12 CPU minutes, the M04
# miter 8 to 9.
MUTANT_MITER_M07 := u_loop.bfd_syn_q,bfd_code_s4,+dv/unit/bfd/tkn_bfd_m07_miter.svh
MUTANT_MITER_FLAGS_M07 := --depth 2 --engine "smtbmc bitwuzla"
MUTANT_MITER_M04 := ing_cbm_done_job=ing_cbm_done_valid,ing_fin_job_q=ing_fin_q,+dv/unit/ing/tkn_ing_m04_miter.svh
MUTANT_MITER_FLAGS_M04 := --depth 2 --engine "smtbmc bitwuzla"

MUTANT_BUILD = $(BUILD)/mutants
MUTANT_JOBS ?= 2

# Wall-clock limit of one row, build included. Reaching it is no kill.
MUTANT_TIMEOUT ?= 900

# One target per row, each started after the unit test that holds the row's
# test, so that the row's build finds the unchanged files in the compiler cache
MUTANT_TARGETS = $(shell $(PYTHON) tools/mutants.py targets $(MUTANT_UNITS))

.PHONY: mutants mutants-check

# Each row runs its test on its own copy of the sources, so the design is
# never touched
MUTANT_RUN = $(PYTHON) tools/mutants.py run --units "$(MUTANT_UNITS)" --build $(MUTANT_BUILD) \
  --timeout $(MUTANT_TIMEOUT) --make "$(MAKE)" --equivalent "$(MUTANT_EQUIVALENT)" \
  --waived "$(MUTANT_WAIVED)" $(if $(OBJCACHE),--cache $(CCACHE_DIR)) \
  VERILATOR="$(VERILATOR)" CC="$(CC)" JOBS=$(JOBS)

mutants:
	@$(MUTANT_RUN) --jobs $(MUTANT_JOBS)

mutant-miter-%:
	@$(PYTHON) tools/mutants.py miter $* --options "$(MUTANT_MITER_$*)" $(MUTANT_MITER_FLAGS_$*) \
	  --build $(MUTANT_BUILD) --timeout 3600

mutant-%:
	@$(MUTANT_RUN) --jobs 1 --rows $*

# Check that every row's line is still where the table says
mutants-check:
	@$(PYTHON) tools/mutants.py check
