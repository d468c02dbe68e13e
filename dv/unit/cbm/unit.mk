# Buffer manager unit test

UNIT_TESTS += unit_cbm

UNIT_CBM_BUILD = $(BUILD)/unit_cbm
UNIT_CBM_SOURCES := -Irtl/include rtl/common/tkn_fifo.v rtl/common/tkn_ram_1r1w.v -f rtl/cbm/cbm.f \
  dv/checkers/tkn_cbm_chk.sv dv/unit/cbm/tkn_cbm_tb.sv

.PHONY: test-unit_cbm

test-unit_cbm:
	$(call tkn_sim,$(UNIT_CBM_BUILD),tkn_cbm_tb,-Wno-fatal -Wno-lint -Wno-style \
	  $(UNIT_CBM_SOURCES) -CFLAGS -O2,)
