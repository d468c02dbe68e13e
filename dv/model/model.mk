# C reference model

MODEL_CC ?= gcc
MODEL_BUILD := $(or $(BUILD),build)/model
MODEL_VLTSTD := $(shell $(or $(VERILATOR),verilator) --getenv VERILATOR_ROOT)/include/vltstd
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -I sw -I dv/model -I $(MODEL_VLTSTD)
MODEL_LDLIBS := -lz -lm
MODEL_CODE_VH := rtl/include/tkn_code.vh
MODEL_KAT := dv/tests/cases/scrambler_kat.txt
MODEL_BF_RATE_CODEWORDS ?= 2000

# Sources a testbench links; the open-array imports need the simulator's DPI runtime
MODEL_SRCS := dv/model/tkn_model.c dv/model/tkn_model_ldpc.c dv/model/tkn_model_bf.c \
  dv/model/tkn_model_stream.c dv/model/tkn_model_tlc.c dv/model/tkn_model_open.c \
  dv/model/tkn_model_lms.c dv/model/tkn_model_sfb.c dv/model/tkn_code.c \
  $(wildcard dv/model/tkn_model_rec.c)
MODEL_HEADERS := dv/model/tkn_model.h dv/model/tkn_model_int.h dv/model/tkn_code.h sw/tkn_regs.h \
  $(wildcard dv/model/tkn_model_rec.h)
MODEL_LIB_SRCS := $(filter-out %_open.c %_rec.c,$(MODEL_SRCS)) dv/model/tkn_model_float.c
MODEL_SELFTEST_SRCS := $(MODEL_LIB_SRCS) dv/model/model_selftest.c
MODEL_SELFTEST := $(MODEL_BUILD)/model_selftest
MODEL_ACCURACY_SRCS := $(MODEL_LIB_SRCS) dv/model/model_accuracy.c
MODEL_ACCURACY := $(MODEL_BUILD)/model_accuracy
MODEL_ACCURACY_JOBS ?= $(shell nproc)
MODEL_ACCURACY_SHORT := --codewords 480 --search-codewords 240 --calibration 240 --steps 3 \
  --bracket 1e-2 1.3e-2

$(MODEL_SELFTEST): $(MODEL_SELFTEST_SRCS) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SELFTEST_SRCS) $(MODEL_LDLIBS)

$(MODEL_ACCURACY): $(MODEL_ACCURACY_SRCS) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_ACCURACY_SRCS) $(MODEL_LDLIBS)

.PHONY: model-selftest test-model_selftest bf-rate accuracy model-accuracy-short

model-selftest: $(MODEL_SELFTEST) $(MODEL_CODE_VH) $(MODEL_KAT)
	$(MODEL_SELFTEST) $(MODEL_CODE_VH) $(MODEL_KAT)

test-model_selftest: model-selftest

# Bit-flipping success rate at BSC RBER 1e-3 against the throughput target
bf-rate: $(MODEL_SELFTEST) $(MODEL_CODE_VH)
	$(MODEL_SELFTEST) $(MODEL_CODE_VH) $(MODEL_KAT) --bf-rate $(MODEL_BF_RATE_CODEWORDS)

# Soft decoding accuracy: the RBER where float scaled min-sum fails 1% of 20,000
# codewords, and fixed point at that RBER against its 2% bound, on all cores
accuracy: $(MODEL_ACCURACY) $(MODEL_CODE_VH)
	$(MODEL_ACCURACY) $(MODEL_CODE_VH) --jobs $(MODEL_ACCURACY_JOBS)

# The same search and bound on a few hundred codewords
model-accuracy-short: $(MODEL_ACCURACY) $(MODEL_CODE_VH)
	$(MODEL_ACCURACY) $(MODEL_CODE_VH) --jobs $(JOBS) $(MODEL_ACCURACY_SHORT)

MODEL_TESTS += model-selftest model-accuracy-short
