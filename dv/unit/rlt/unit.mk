# Tracking cache unit test

UNIT_TESTS += unit_rlt

UNIT_RLT_BUILD = $(BUILD)/unit_rlt
UNIT_RLT_SEED ?= 1
UNIT_RLT_SOURCES := -Irtl/include -f rtl/common.f -f rtl/rlt/rlt.f \
  dv/checkers/tkn_fifo_chk.sv dv/checkers/tkn_ram_chk.sv dv/checkers/tkn_binds.sv \
  dv/checkers/tkn_rlt_chk.sv dv/unit/rlt/tb_rlt.sv

.PHONY: test-unit_rlt test-unit_rlt-default test-unit_rlt-synth

# The testbench's reference model follows the specification's ordering rules.
# The second run maps the RAM onto the macro models.
test-unit_rlt:
	@$(RUN_TESTS) unit_rlt test-unit_rlt-default test-unit_rlt-synth

test-unit_rlt-default:
	$(call tkn_sim,$(UNIT_RLT_BUILD)/default,tb_rlt,$(UNIT_RLT_SOURCES),+seed=$(UNIT_RLT_SEED))

test-unit_rlt-synth:
	$(call tkn_sim,$(UNIT_RLT_BUILD)/synth,tb_rlt,+define+TKN_SYNTH $(MACRO_MODELS) $(UNIT_RLT_SOURCES),\
	  +seed=$(UNIT_RLT_SEED))
