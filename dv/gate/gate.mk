# Gate-level reset test, outside CI

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
TKN_F ?= rtl/tkn.f
IVERILOG ?= iverilog
VVP ?= vvp
export TMPDIR := /tmp

# The TKN_SOFT=0 build is synthesized in its own folder by the stock flow,
# with the settings of the layout configuration
GATE_BUILD = $(BUILD)/gate
GATE_WORK = $(abspath $(GATE_BUILD))/orfs
GATE_NETLIST = $(GATE_WORK)/results/ihp-sg13g2/tkn_top/soft0/1_2_yosys.v
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_MACROS = $(wildcard dv/macros/*.v)
GATE_RTL = $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/include/*.vh)

.PHONY: gate-reset

$(GATE_NETLIST): $(GATE_RTL) syn/config.mk
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "gate-reset: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate-reset: synthesizing the TKN_SOFT=0 build, log in $(GATE_BUILD)/synth.log"
	@$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(GATE_WORK) FLOW_VARIANT=soft0 TKN_BLOCK=tkn_top \
	  TKN_FILE_LIST=$(abspath $(TKN_F)) NUM_CORES=$(JOBS) TKN_SOFT=0 synth \
	  > $(GATE_BUILD)/synth.log 2>&1 \
	  || { tail -n 30 $(GATE_BUILD)/synth.log; echo "gate-reset: synthesis failed"; exit 1; }

# Icarus leaves every flop and RAM word at X until reset reaches it
$(GATE_BUILD)/sim: $(GATE_NETLIST) dv/gate/tkn_gate_tb.v $(GATE_MACROS)
	@test -f "$(GATE_CELLS)/sg13g2_stdcell.v" \
	  || { echo "gate-reset: no IHP SG13G2 cell models under $(GATE_CELLS)"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate-reset: compiling the netlist with the cell and SRAM models"
	@# The cell models' timing paths are skipped, and Icarus says so once per path
	set -o pipefail; $(IVERILOG) -g2012 -gno-specify -o $@ -s tkn_gate_tb dv/gate/tkn_gate_tb.v \
	  $(GATE_NETLIST) $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_MACROS) 2>&1 \
	  | { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }

gate-reset: $(GATE_BUILD)/sim
	@set -o pipefail; $(VVP) -n $(GATE_BUILD)/sim | tee $(GATE_BUILD)/run.log
	@grep -q "^RESULT gate_reset PASSED" $(GATE_BUILD)/run.log
