# Mutant runs

# Units whose own tests pass, so that their rows of the table run
MUTANT_UNITS := common ing cbm bfd reg out enc rlt sfb lsd cnu
MUTANT_CI := yes

# Survivors proved equivalent, as ID:OUTPUT=VALID,... with the outputs and
# registers compared only under a valid
MUTANT_EQUIVALENT := M04:ing_cbm_done_job=ing_cbm_done_valid,ing_fin_job_q=ing_fin_q M11 M13

# Survivors waived, at most two; doc/mutants.rst gives each one's reason
MUTANT_WAIVED := M07 M25

MUTANT_BUILD = $(BUILD)/mutants
MUTANT_JOBS ?= 2

# Wall-clock limit of one row, build included. Reaching it is no kill.
MUTANT_TIMEOUT ?= 900

.PHONY: mutants mutants-check

# Each row runs its test on its own copy of the sources, so the design is
# never touched
mutants:
	@$(PYTHON) tools/mutants.py run --units "$(MUTANT_UNITS)" --build $(MUTANT_BUILD) \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --make "$(MAKE)" --equivalent "$(MUTANT_EQUIVALENT)" \
	  --waived "$(MUTANT_WAIVED)" \
	  VERILATOR="$(VERILATOR)" CC="$(CC)"

# Check that every row's line is still where the table says
mutants-check:
	@$(PYTHON) tools/mutants.py check
