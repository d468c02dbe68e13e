# Write-path encoder unit test

UNIT_TESTS += unit_enc

UNIT_ENC_BUILD = $(BUILD)/unit_enc
UNIT_ENC_SEED ?= 1
UNIT_ENC_SOURCES := -Irtl/include -Idv/model -f rtl/common.f -f rtl/enc/enc.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_ram_chk.sv dv/checkers/tkn_binds.sv \
  dv/checkers/tkn_enc_chk.sv dv/unit/enc/tb_enc.sv
UNIT_ENC_MODEL_SRCS := dv/model/tkn_model.c dv/model/tkn_model_ldpc.c dv/model/tkn_model_bf.c \
  dv/model/tkn_model_stream.c dv/model/tkn_model_tlc.c dv/model/tkn_model_open.c \
  dv/model/tkn_code.c
UNIT_ENC_MODEL_OBJS = $(patsubst dv/model/%.c,$(UNIT_ENC_BUILD)/model/%.o,$(UNIT_ENC_MODEL_SRCS))

# The model is plain C, so it is compiled apart from the C++ that Verilator generates
UNIT_ENC_C_FLAGS = $(CFLAGS) -std=c99 -Isw -Idv/model \
  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: test-unit_enc

$(UNIT_ENC_BUILD)/model/%.o: dv/model/%.c dv/model/tkn_model.h dv/model/tkn_model_int.h \
  dv/model/tkn_code.h sw/tkn_regs.h
	@mkdir -p $(dir $@)
	$(CC) $(UNIT_ENC_C_FLAGS) -c $< -o $@

# The model's encoder, scrambler and zlib CRC give every expected word
test-unit_enc: $(UNIT_ENC_MODEL_OBJS)
	$(call tkn_sim,$(UNIT_ENC_BUILD),tb_enc,$(UNIT_ENC_SOURCES) \
	  $(abspath $(UNIT_ENC_MODEL_OBJS)) -LDFLAGS "-lz -lm",\
	  +seed=$(UNIT_ENC_SEED) +code=rtl/include/tkn_code.vh)
