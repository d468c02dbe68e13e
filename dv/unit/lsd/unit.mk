# Layered decoder unit test

UNIT_TESTS += unit_lsd

UNIT_LSD_BUILD = $(BUILD)/unit_lsd
UNIT_LSD_COUNT ?= 6
UNIT_LSD_SYNTH_COUNT ?= 2
UNIT_LSD_REVERSED_COUNT ?= 2
UNIT_LSD_REVERSED_INC = $(UNIT_LSD_BUILD)/reversed/include
UNIT_LSD_SEED ?= 1
UNIT_LSD_SOURCES := -Irtl/include -Idv/model -f rtl/common.f -f rtl/cnu/cnu.f -f rtl/lsd/lsd.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_ram_chk.sv dv/checkers/tkn_binds.sv \
  dv/checkers/tkn_cnu_chk.sv dv/checkers/tkn_lsd_chk.sv dv/unit/lsd/tb_lsd.sv
UNIT_LSD_MODEL_SRCS := dv/model/tkn_model.c dv/model/tkn_model_ldpc.c dv/model/tkn_model_bf.c \
  dv/model/tkn_model_stream.c dv/model/tkn_model_tlc.c dv/model/tkn_model_open.c \
  dv/model/tkn_model_lms.c dv/model/tkn_model_sfb.c dv/model/tkn_code.c
UNIT_LSD_MODEL_OBJS = $(patsubst dv/model/%.c,$(UNIT_LSD_BUILD)/model/%.o,$(UNIT_LSD_MODEL_SRCS))

# The model is plain C, so it is compiled apart from the C++ that Verilator generates
UNIT_LSD_C_FLAGS = $(CFLAGS) -std=c99 -Isw -Idv/model \
  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: test-unit_lsd test-unit_lsd-rtl test-unit_lsd-synth test-unit_lsd-reversed

$(UNIT_LSD_BUILD)/model/%.o: dv/model/%.c dv/model/tkn_model.h dv/model/tkn_model_int.h \
  dv/model/tkn_code.h sw/tkn_regs.h
	@mkdir -p $(dir $@)
	$(CC) $(UNIT_LSD_C_FLAGS) -c $< -o $@

# The RTL view, the macro-tiled view, whose macro models stop on a port conflict,
# and the code with every layer's edge order reversed, where reads wait on the scoreboard
test-unit_lsd:
	@$(RUN_TESTS) unit_lsd test-unit_lsd-rtl test-unit_lsd-synth test-unit_lsd-reversed

test-unit_lsd-rtl: $(UNIT_LSD_MODEL_OBJS)
	$(call tkn_sim,$(UNIT_LSD_BUILD)/rtl,tb_lsd,-Wno-fatal $(UNIT_LSD_SOURCES) \
	  $(abspath $(UNIT_LSD_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_LSD_SEED) +count=$(UNIT_LSD_COUNT) +code=rtl/include/tkn_code.vh)
	@grep -E '^lsd: worst iteration' $(UNIT_LSD_BUILD)/rtl/run.log

test-unit_lsd-synth: $(UNIT_LSD_MODEL_OBJS)
	$(call tkn_sim,$(UNIT_LSD_BUILD)/synth,tb_lsd,-Wno-fatal +define+TKN_SYNTH $(MACRO_MODELS) \
	  $(UNIT_LSD_SOURCES) $(abspath $(UNIT_LSD_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_LSD_SEED) +count=$(UNIT_LSD_SYNTH_COUNT) +code=rtl/include/tkn_code.vh)
	@grep -E '^lsd: worst iteration' $(UNIT_LSD_BUILD)/synth/run.log

$(UNIT_LSD_REVERSED_INC)/tkn_code.vh: rtl/include/tkn_code.vh dv/unit/lsd/reverse_layers.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/unit/lsd/reverse_layers.py $< $@

test-unit_lsd-reversed: $(UNIT_LSD_MODEL_OBJS) $(UNIT_LSD_REVERSED_INC)/tkn_code.vh
	$(call tkn_sim,$(UNIT_LSD_BUILD)/reversed,tb_lsd,-Wno-fatal -I$(UNIT_LSD_REVERSED_INC) \
	  $(UNIT_LSD_SOURCES) $(abspath $(UNIT_LSD_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_LSD_SEED) +count=$(UNIT_LSD_REVERSED_COUNT) \
	  +code=$(UNIT_LSD_REVERSED_INC)/tkn_code.vh +expect_waits)
	@grep -E '^lsd: worst iteration' $(UNIT_LSD_BUILD)/reversed/run.log

# Search program for the check-pass cases in dv/tests/cases, run by hand
.PHONY: lsd-case-search
lsd-case-search: $(UNIT_LSD_BUILD)/lsd_case_search

$(UNIT_LSD_BUILD)/lsd_case_search: dv/model/lsd_case_search.c $(filter-out %_open.c,$(UNIT_LSD_MODEL_SRCS))
	@mkdir -p $(dir $@)
	$(CC) $(UNIT_LSD_C_FLAGS) -o $@ $^ -lz -lm
