# Gate-level tests of the synthesized netlists, outside CI

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 2
IVERILOG ?= iverilog
VVP ?= vvp
VERILATOR ?= verilator
YOSYS ?= yosys
export TMPDIR := /tmp

# The netlists are those of make synth and make synth-soft0, with their
# hold buffers
SYN_BUILD ?= $(BUILD)/syn
GATE_SYN_RESULTS = $(abspath $(SYN_BUILD))/orfs/results/ihp-sg13g2/tkn_top
GATE_NETLIST = 1_2_yosys_hold.v
GATE_BUILD = $(BUILD)/gate
GATE_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_STDCELL_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
GATE_SRAM_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
GATE_MACROS = $(wildcard dv/macros/*.v)

# Netlist variants, their flow parameters and the build they implement
GATE_VARIANTS := default soft0
GATE_PARAMS_default :=
GATE_PARAMS_soft0 := TKN_SOFT=0
GATE_SOFT_default := 1
GATE_SOFT_soft0 := 0

# Top-level tests run on the default netlist
GATE_TOP_TESTS ?= top_corrected_page top_clean_page
GATE_TOP_OPT ?= -O1

.PHONY: gate-reset gate-top $(addprefix gate-netlist-,$(GATE_VARIANTS)) \
  $(addprefix gate-reset-,$(GATE_VARIANTS))

# Bring one netlist up to date. The flow skips synthesis when its netlist is
# newer than the RTL, and the hold repair when its own netlist is newer.
$(addprefix gate-netlist-,$(GATE_VARIANTS)): gate-netlist-%: syn-tools
	@mkdir -p $(GATE_BUILD)/$*
	@echo "gate $*: Yosys on tkn_top if the RTL changed, log in $(GATE_BUILD)/$*/synth.log"
	@$(call syn_orfs,$*,tkn_top,$(GATE_PARAMS_$*)) synth > $(GATE_BUILD)/$*/synth.log 2>&1 \
	  || { tail -n 30 $(GATE_BUILD)/$*/synth.log; echo "gate $*: synthesis failed"; exit 1; }
	$(call syn_hold,tkn_top,$*)

# Reset from unknown state in Icarus
# Icarus leaves every flop and RAM word at X until reset reaches it
$(GATE_BUILD)/%/reset_sim: $(GATE_SYN_RESULTS)/%/$(GATE_NETLIST) dv/gate/tkn_gate_tb.v $(GATE_MACROS)
	@test -f "$(GATE_CELLS)/sg13g2_stdcell.v" \
	  || { echo "gate $*: no IHP SG13G2 cell models under $(GATE_CELLS)"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@echo "gate $*: compiling the netlist with the cell and SRAM models in Icarus"
	@# The cell models' timing paths are skipped, and Icarus says so once per path
	@set -o pipefail; $(IVERILOG) -g2012 -gno-specify -o $@ -s tkn_gate_tb \
	  -Ptkn_gate_tb.TKN_SOFT=$(GATE_SOFT_$*) dv/gate/tkn_gate_tb.v \
	  $< $(GATE_CELLS)/sg13g2_stdcell.v $(GATE_CELLS)/sg13g2_udp.v $(GATE_MACROS) 2>&1 \
	  | { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }

$(addprefix gate-reset-,$(GATE_VARIANTS)): gate-reset-%: gate-netlist-%
	@$(MAKE) --no-print-directory $(GATE_BUILD)/$*/reset_sim
	@echo "gate $*: reset test in Icarus, log in $(GATE_BUILD)/$*/reset.log"
	@start=$$(date +%s); \
	set -o pipefail; $(VVP) -n $(GATE_BUILD)/$*/reset_sim | tee $(GATE_BUILD)/$*/reset.log; \
	echo "gate $*: reset test took $$(( $$(date +%s) - start )) s"
	@grep -q "^RESULT gate_reset PASSED" $(GATE_BUILD)/$*/reset.log

gate-reset: $(addprefix gate-reset-,$(GATE_VARIANTS))

# Top-level tests in Verilator
# Verilator has no model of the IHP cells, so Yosys turns every cell into its
# Liberty function and flattens the netlist around the SRAM macros.
$(GATE_BUILD)/%/netlist_sim.v: $(GATE_SYN_RESULTS)/%/$(GATE_NETLIST) dv/gate/netlist_sim.tcl
	@mkdir -p $(GATE_BUILD)/$*
	@echo "gate $*: netlist for Verilator, log in $(GATE_BUILD)/$*/netlist_sim.log"
	@TKN_NETLIST=$< TKN_OUT=$@ TKN_STDCELL_LIB=$(GATE_STDCELL_LIB) TKN_SRAM_LIB_DIR=$(GATE_SRAM_LIBS) \
	  $(YOSYS) -q -l $(GATE_BUILD)/$*/netlist_sim.log -c dv/gate/netlist_sim.tcl > /dev/null \
	  || { rm -f $@; tail -n 20 $(GATE_BUILD)/$*/netlist_sim.log; exit 1; }

# Keep the converted netlist and the Icarus build, which make would otherwise
# delete as intermediate files of the simulator builds
.PRECIOUS: $(GATE_BUILD)/%/netlist_sim.v $(GATE_BUILD)/%/reset_sim

GATE_TB_DEPS = $(TB_SV) $(wildcard dv/tb/*.svh) $(wildcard dv/model/*.h dv/model/*.svh sw/*.h)

# The testbench's own checkers are bound to RTL modules and signals that the
# netlist no longer has, so they are left out. The file of the tracking
# cache's checker is compiled for its package alone, which the recovery
# tests read, and its module is never bound.
GATE_TB_PKGS = dv/checkers/tkn_rlt_chk.sv
$(GATE_BUILD)/%/top/obj/sim: $(GATE_BUILD)/%/netlist_sim.v dv/gate/tkn_gate_top.v $(GATE_MACROS) \
    $(GATE_TB_PKGS) $(GATE_TB_DEPS) $(TB_C_LIB)
	@mkdir -p $(GATE_BUILD)/$*/top
	@echo "gate $*: building the top-level testbench on the netlist in Verilator, log in $(GATE_BUILD)/$*/top/build.log"
	@rm -f $@
	@start=$$(date +%s); \
	$(VERILATOR) --binary --timing --assert -j $(JOBS) --output-groups 0 --x-assign unique --x-initial unique \
	  -Wno-fatal -MAKEFLAGS OPT_FAST=$(GATE_TOP_OPT) -MAKEFLAGS OPT_SLOW=$(GATE_TOP_OPT) -MAKEFLAGS OPT_GLOBAL=$(GATE_TOP_OPT) \
	  --timescale 1ns/1ps --top-module tkn_tb -Mdir $(GATE_BUILD)/$*/top/obj -o sim \
	  -GTKN_SOFT=$(GATE_SOFT_$*) +define+TKN_GATE_SOFT=$(GATE_SOFT_$*) +define+TKN_GATE_RLT=1 \
	  dv/gate/tkn_gate_top.v $(GATE_BUILD)/$*/netlist_sim.v $(GATE_MACROS) \
	  +incdir+dv/model +incdir+dv/tb +incdir+rtl/include $(GATE_TB_PKGS) $(TB_SV) $(abspath $(TB_C_LIB)) -LDFLAGS -lz \
	  > $(GATE_BUILD)/$*/top/build.log 2>&1 || { tail -n 40 $(GATE_BUILD)/$*/top/build.log; exit 1; }; \
	echo "gate $*: testbench built in $$(( $$(date +%s) - start )) s"

gate-top: gate-netlist-default
	@$(MAKE) --no-print-directory $(GATE_BUILD)/default/top/obj/sim
	@mkdir -p $(GATE_BUILD)/default/logs
	@passed=0; failed=0; \
	for test in $(GATE_TOP_TESTS); do \
	  log=$(GATE_BUILD)/default/logs/$$test.log; \
	  echo "gate default: $$test on the netlist in Verilator, log in $$log"; \
	  start=$$(date +%s); \
	  if $(GATE_BUILD)/default/top/obj/sim +TEST=$$test +SEED=1 +verilator+rand+reset+2 \
	      +verilator+seed+1 2>&1 | tee $$log && \
	      grep -q "^RESULT $$test PASSED" $$log && ! grep -q "%Error" $$log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  echo "gate default: $$test took $$(( $$(date +%s) - start )) s"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
