# Recovery sequencer unit test

UNIT_TESTS += unit_rrs

UNIT_RRS_BUILD = $(BUILD)/unit_rrs
UNIT_RRS_SOURCES := -Irtl/include rtl/common/tkn_fifo.v -f rtl/rrs/rrs.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_rrs_chk.sv dv/unit/rrs/tb_rrs.sv

.PHONY: test-unit_rrs

test-unit_rrs:
	$(call tkn_sim,$(UNIT_RRS_BUILD),tb_rrs,$(UNIT_RRS_SOURCES),)
