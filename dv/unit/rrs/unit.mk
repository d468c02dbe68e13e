# Recovery sequencer unit test, run in each of the three builds and at the layout size

UNIT_TESTS += unit_rrs unit_rrs_small

UNIT_RRS_BUILD = $(BUILD)/unit_rrs
UNIT_RRS_SOURCES := -Irtl/include -Idv/unit/rrs rtl/common/tkn_fifo.v -f rtl/rrs/rrs.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_rrs_chk.sv dv/unit/rrs/tb_rrs.sv

# Loops stay rolled, which cuts the generated C++ of each build to a third
UNIT_RRS_SOURCES += --unroll-count 2 --unroll-stmts 100

# The counts at which make pnr lays the sequencer out (syn/config.mk)
UNIT_RRS_SMALL_PARAMS := -GTB_CONTEXTS=2 -GTB_JOBS=4 -GTB_TAGS=4

.PHONY: test-unit_rrs test-unit_rrs-default test-unit_rrs-soft0 test-unit_rrs-rlt0 test-unit_rrs_small

test-unit_rrs: test-unit_rrs-default test-unit_rrs-soft0 test-unit_rrs-rlt0

test-unit_rrs-default:
	$(call tkn_sim,$(UNIT_RRS_BUILD)/default,tb_rrs,$(UNIT_RRS_SOURCES),)

test-unit_rrs-soft0:
	$(call tkn_sim,$(UNIT_RRS_BUILD)/soft0,tb_rrs,$(UNIT_RRS_SOURCES) -GTB_SOFT=0,)

test-unit_rrs-rlt0:
	$(call tkn_sim,$(UNIT_RRS_BUILD)/rlt0,tb_rrs,$(UNIT_RRS_SOURCES) -GTB_RLT=0,)

test-unit_rrs_small:
	$(call tkn_sim,$(UNIT_RRS_BUILD)/small,tb_rrs,$(UNIT_RRS_SOURCES) $(UNIT_RRS_SMALL_PARAMS),)
