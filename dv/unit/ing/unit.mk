# Ingest unit test

UNIT_TESTS += unit_ing

UNIT_ING_BUILD = $(BUILD)/unit_ing
UNIT_ING_SOURCES := -Irtl/include rtl/common/tkn_rot.v rtl/common/tkn_scr_lfsr.v -f rtl/ing/ing.f \
  dv/checkers/tkn_ing_chk.sv dv/unit/ing/tkn_ing_tb.sv

# The code library and the testbench's access to it are plain C, so they are
# compiled apart from the C++ that Verilator generates
UNIT_ING_C_FLAGS = $(CFLAGS) -std=c99 -Idv/model \
  -I$(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: test-unit_ing

test-unit_ing:
	@mkdir -p $(UNIT_ING_BUILD)
	$(CC) $(UNIT_ING_C_FLAGS) -c dv/model/tkn_code.c -o $(UNIT_ING_BUILD)/tkn_code.o
	$(CC) $(UNIT_ING_C_FLAGS) -c dv/unit/ing/tkn_ing_code.c -o $(UNIT_ING_BUILD)/tkn_ing_code.o
	$(call tkn_sim,$(UNIT_ING_BUILD),tkn_ing_tb,-Wno-fatal -Wno-lint -Wno-style \
	  $(UNIT_ING_SOURCES) $(abspath $(UNIT_ING_BUILD)/tkn_code.o $(UNIT_ING_BUILD)/tkn_ing_code.o),\
	  +code=rtl/include/tkn_code.vh)
