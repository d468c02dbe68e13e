# Bit-flipping decoder unit test

UNIT_TESTS += unit_bfd

UNIT_BFD_BUILD = $(BUILD)/unit_bfd
UNIT_BFD_COUNT ?= 24
UNIT_BFD_SEED ?= 1
UNIT_BFD_SOURCES := -Irtl/include -Idv/model -f rtl/common.f -f rtl/bfd/bfd.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_ram_chk.sv dv/checkers/tkn_binds.sv \
  dv/checkers/tkn_bfd_chk.sv dv/unit/bfd/tb_bfd.sv
UNIT_BFD_MODEL_SRCS := dv/model/tkn_model.c dv/model/tkn_model_ldpc.c dv/model/tkn_model_bf.c \
  dv/model/tkn_model_stream.c dv/model/tkn_model_tlc.c dv/model/tkn_model_open.c \
  dv/model/tkn_code.c
UNIT_BFD_MODEL_OBJS = $(patsubst dv/model/%.c,$(UNIT_BFD_BUILD)/model/%.o,$(UNIT_BFD_MODEL_SRCS))

# The model is plain C, so it is compiled apart from the C++ that Verilator generates
UNIT_BFD_C_FLAGS = $(CFLAGS) -std=c99 -Isw -Idv/model \
  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: test-unit_bfd

$(UNIT_BFD_BUILD)/model/%.o: dv/model/%.c dv/model/tkn_model.h dv/model/tkn_model_int.h \
  dv/model/tkn_code.h sw/tkn_regs.h
	@mkdir -p $(dir $@)
	$(CC) $(UNIT_BFD_C_FLAGS) -c $< -o $@

test-unit_bfd: $(UNIT_BFD_MODEL_OBJS)
	$(call tkn_sim,$(UNIT_BFD_BUILD),tb_bfd,-Wno-fatal $(UNIT_BFD_SOURCES) \
	  $(abspath $(UNIT_BFD_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_BFD_SEED) +count=$(UNIT_BFD_COUNT) +code=rtl/include/tkn_code.vh)
