# QC-LDPC code library self-test

CODE_CFLAGS := -std=c99 -O2 -Wall -Wextra -Werror
CODE_INCLUDE := rtl/include/tkn_code.vh
CODE_BUILD := $(BUILD)/model
CODE_SELFTEST := $(CODE_BUILD)/code_selftest

MODEL_TESTS += code-selftest

$(CODE_SELFTEST): dv/model/code_selftest.c dv/model/tkn_code.c dv/model/tkn_code.h
	@mkdir -p $(CODE_BUILD)
	$(CC) $(CODE_CFLAGS) -o $@ dv/model/code_selftest.c dv/model/tkn_code.c

# Run the self-test on the committed include
.PHONY: code-selftest
code-selftest: $(CODE_SELFTEST) $(CODE_INCLUDE)
	$(CODE_SELFTEST) $(CODE_INCLUDE) $(CODE_BUILD)

# Rerun the generator and compare its output with the include, which takes
# about two minutes
.PHONY: code-gen-check
code-gen-check:
	$(PYTHON) tools/gen_code.py --check
