# Soft information builder unit test

UNIT_TESTS += unit_sfb

UNIT_SFB_BUILD = $(BUILD)/unit_sfb
UNIT_SFB_COUNT ?= 24
UNIT_SFB_SEED ?= 1
UNIT_SFB_SOURCES := -Irtl/include -Idv/model rtl/common/tkn_fifo.v -f rtl/sfb/sfb.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_binds.sv dv/checkers/tkn_sfb_chk.sv \
  dv/unit/sfb/tb_sfb.sv
UNIT_SFB_MODEL_SRCS := dv/model/tkn_model.c dv/model/tkn_model_ldpc.c dv/model/tkn_model_bf.c \
  dv/model/tkn_model_stream.c dv/model/tkn_model_tlc.c dv/model/tkn_model_open.c \
  dv/model/tkn_model_lms.c dv/model/tkn_model_sfb.c dv/model/tkn_code.c \
  $(wildcard dv/model/tkn_model_rec.c)
UNIT_SFB_MODEL_OBJS = $(patsubst dv/model/%.c,$(UNIT_SFB_BUILD)/model/%.o,$(UNIT_SFB_MODEL_SRCS))

# The model is plain C, so it is compiled apart from the C++ that Verilator generates
UNIT_SFB_C_FLAGS = $(CFLAGS) -std=c99 -Isw -Idv/model \
  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: test-unit_sfb

$(UNIT_SFB_BUILD)/model/%.o: dv/model/%.c dv/model/tkn_model.h dv/model/tkn_model_int.h \
  dv/model/tkn_code.h sw/tkn_regs.h
	@mkdir -p $(dir $@)
	$(CC) $(UNIT_SFB_C_FLAGS) -c $< -o $@

test-unit_sfb: $(UNIT_SFB_MODEL_OBJS)
	$(call tkn_sim,$(UNIT_SFB_BUILD),tb_sfb,-Wno-fatal $(UNIT_SFB_SOURCES) \
	  $(abspath $(UNIT_SFB_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_SFB_SEED) +count=$(UNIT_SFB_COUNT))
