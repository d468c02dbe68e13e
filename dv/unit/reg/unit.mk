# Register unit tests

VERILATOR ?= verilator
BUILD ?= build
JOBS ?= 2
VERILATOR_SIM_FLAGS ?= --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique

UNIT_TESTS += unit_reg

REG_UNIT_BUILD = $(BUILD)/unit_reg
REG_UNIT_SOURCES := -Irtl/include -f rtl/common.f -f rtl/reg/reg.f dv/checkers/tkn_fifo_chk.sv \
	dv/checkers/tkn_ram_chk.sv dv/checkers/tkn_binds.sv dv/checkers/tkn_reg_chk.sv dv/checkers/tkn_reg_cq_chk.sv \
	dv/unit/reg/tb_reg.sv
REG_UNIT_DEPS := $(wildcard rtl/common/*.v rtl/reg/*.v rtl/include/*.vh dv/checkers/*.sv) \
	rtl/common.f rtl/reg/reg.f dv/unit/reg/tb_reg.sv dv/unit/reg/unit.mk
REG_UNIT_CASES := regs soft_regs basic ring_wrap cq_full jobs32 invalid fetch_err oversize cq_err \
	cq_err_burst:1 cq_err_burst:2 cq_halt drain reset sfb apb_phases table_ports table_ports:2 remote \
	skid skid:2 random:1 random:2 random:3 random:4

.PHONY: test-unit_reg

$(REG_UNIT_BUILD)/obj/sim: $(REG_UNIT_DEPS)
	@mkdir -p $(REG_UNIT_BUILD)
	@echo "unit_reg: building"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
		--top-module tb_reg -Mdir $(REG_UNIT_BUILD)/obj -o sim $(REG_UNIT_SOURCES) \
		> $(REG_UNIT_BUILD)/build.log 2>&1 || { cat $(REG_UNIT_BUILD)/build.log; exit 1; }

# Run every case in its own simulation, from random initial state
test-unit_reg: $(REG_UNIT_BUILD)/obj/sim
	@passed=0; failed=0; \
	for case in $(REG_UNIT_CASES); do \
		name=$${case%%:*}; seed=$${case#*:}; [ "$$seed" = "$$case" ] && seed=1; \
		log=$(REG_UNIT_BUILD)/$$name-$$seed.log; \
		rm -f $(REG_UNIT_BUILD)/$$name-$$seed.dat; \
		if $(REG_UNIT_BUILD)/obj/sim +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 +verilator+coverage+file+$(REG_UNIT_BUILD)/$$name-$$seed.dat \
			> $$log 2>&1 && grep -q "^TEST PASSED" $$log && \
			! grep -q "%Error" $$log; then \
			echo "PASS unit_reg $$name seed $$seed"; passed=$$((passed + 1)); \
		else \
			echo "FAIL unit_reg $$name seed $$seed ($$log)"; failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
