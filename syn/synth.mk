# Synthesis and layout on IHP SG13G2

SYN_BUILD ?= $(BUILD)/syn
SYN_WORK = $(abspath $(SYN_BUILD))/orfs
SYN_FILE_LIST ?= $(TKN_F)
SYN_TOP ?= $(TOP)
SYN_CORES ?= 3
PNR_BLOCKS ?= tkn_rlt tkn_out tkn_cbm tkn_enc tkn_sfb tkn_hdp tkn_reg tkn_rrs tkn_cnu_lanes tkn_cnu tkn_lsd
PNR_ABSTRACTS = tkn_cnu_lanes tkn_cnu
STA ?= sta
OPENROAD ?= openroad

SYN_PLATFORM = ihp-sg13g2
SYN_STDCELL_LIBS = $(FLOW_HOME)/platforms/$(SYN_PLATFORM)/lib
SYN_SRAM_LIBS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib
SYN_LEFS = $(FLOW_HOME)/platforms/$(SYN_PLATFORM)/lef
SYN_SRAM_LEFS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef

# Run the stock flow on one block and variant
# Usage: $(call syn_orfs,VARIANT,BLOCK,EXTRA_VARIABLES) TARGET
syn_orfs = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(1) \
  TKN_BLOCK=$(2) TKN_FILE_LIST=$(abspath $(SYN_FILE_LIST)) NUM_CORES=$(SYN_CORES) $(3)

syn_results = $(SYN_WORK)/results/$(SYN_PLATFORM)/$(1)/$(2)
syn_reports = $(SYN_BUILD)/reports/$(1)/$(2)
syn_netlist = $(call syn_results,$(1),$(2))/1_2_yosys_hold.v

.PHONY: synth synth-soft0 pnr syn-tools

syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@test -n "$(PDK_ROOT)" && test -d "$(SYN_SRAM_LIBS)" \
	  || { echo "synth: PDK_ROOT does not hold the IHP SG13G2 SRAM libraries"; exit 1; }
	@command -v $(STA) > /dev/null || { echo "synth: $(STA) not found"; exit 1; }
	@command -v $(OPENROAD) > /dev/null || { echo "synth: $(OPENROAD) not found"; exit 1; }
	@command -v $(YOSYS) > /dev/null || { echo "synth: $(YOSYS) not found"; exit 1; }

# A result is kept while it is newer than every file it is made from
# Usage: $(call syn_fresh,RESULT,SOURCES)
syn_fresh = test -s $(1) $(foreach source,$(2),&& test $(1) -nt $(source))

# Insert hold buffers into the netlist of one block and variant, at both
# corners with an ideal clock. No synthesis step inserts them, and without
# them the flops that drive SRAM macro pins and outputs miss hold. The layout
# flow repairs hold again on its own netlists.
# Usage: $(call syn_hold,BLOCK,VARIANT)
define syn_hold
	@mkdir -p $(call syn_reports,$(1),$(2))
	@if $(call syn_fresh,$(call syn_netlist,$(1),$(2)),$(call syn_results,$(1),$(2))/1_2_yosys.v \
	      syn/hold_repair.tcl syn/read_design.tcl syn/tkn_top.sdc) \
	    && grep -q "^TKN_HOLD_DONE" $(call syn_reports,$(1),$(2))/hold_repair.txt; then \
	  echo "synth $(2): hold repair up to date"; \
	else \
	  echo "synth $(2): hold repair in OpenROAD, log in $(call syn_reports,$(1),$(2))/hold_repair.log"; \
	  rm -f $(call syn_netlist,$(1),$(2)) $(call syn_reports,$(1),$(2))/hold_repair.txt; \
	  start=$$(date +%s); \
	  TKN_TOP=$(1) TKN_NETLIST=$(call syn_results,$(1),$(2))/1_2_yosys.v \
	    TKN_OUT=$(call syn_netlist,$(1),$(2)) TKN_SDC=syn/tkn_top.sdc \
	    TKN_REPORTS=$(call syn_reports,$(1),$(2)) \
	    TKN_STDCELL_LIB_DIR=$(SYN_STDCELL_LIBS) TKN_SRAM_LIB_DIR=$(SYN_SRAM_LIBS) \
	    TKN_TECH_LEF=$(SYN_LEFS)/sg13g2_tech.lef TKN_STDCELL_LEF=$(SYN_LEFS)/sg13g2_stdcell.lef \
	    TKN_SRAM_LEF_DIR=$(SYN_SRAM_LEFS) \
	    $(OPENROAD) -threads $(SYN_CORES) -no_init -no_splash -exit syn/hold_repair.tcl \
	    > $(call syn_reports,$(1),$(2))/hold_repair.log 2>&1 \
	    || { tail -n 20 $(call syn_reports,$(1),$(2))/hold_repair.log; \
	      rm -f $(call syn_netlist,$(1),$(2)); echo "synth $(2): hold repair failed"; exit 1; }; \
	  sed -n -e "s/^\[[A-Z]* RSZ-00\(32\|46\|66\)\] /synth $(2): /p" \
	    $(call syn_reports,$(1),$(2))/hold_repair.log; \
	  echo "synth $(2): hold repair took $$(( $$(date +%s) - start )) s"; \
	fi
endef

# Synthesize one variant, repair its hold, then time it and list its area
# and RAM. The flow skips synthesis when its netlist is up to date.
# Usage: $(call syn_variant,VARIANT,TOP_PARAMETERS)
define syn_variant
	@mkdir -p $(call syn_reports,$(SYN_TOP),$(1))
	@echo "synth $(1): Yosys on $(SYN_TOP), log in $(call syn_reports,$(SYN_TOP),$(1))/flow.log"
	@$(call syn_orfs,$(1),$(SYN_TOP),$(2)) synth > $(call syn_reports,$(SYN_TOP),$(1))/flow.log 2>&1 \
	  || { tail -n 30 $(call syn_reports,$(SYN_TOP),$(1))/flow.log; echo "synth $(1): flow failed"; exit 1; }
	@grep -H -E "^Elapsed time" $(SYN_WORK)/logs/$(SYN_PLATFORM)/$(SYN_TOP)/$(1)/1_*.log \
	  | sed -e "s|^.*/\(1_[^/]*\)\.log:|synth $(1): \1 |" -e "s/\[h:\]min:sec\././"
	@if $(call syn_fresh,$(call syn_reports,$(SYN_TOP),$(1))/ram_decl.txt,$(call syn_results,$(SYN_TOP),$(1))/1_2_yosys.v syn/ram_decl.tcl); then \
	  echo "synth $(1): declared RAM sizes up to date"; \
	else \
	  echo "synth $(1): declared RAM sizes"; \
	  rm -f $(call syn_reports,$(SYN_TOP),$(1))/ram_decl.txt; \
	  TKN_TOP=$(SYN_TOP) TKN_FILE_LIST=$(SYN_FILE_LIST) TKN_PARAMS="$(2)" \
	    TKN_OUT=$(call syn_reports,$(SYN_TOP),$(1))/ram_decl.txt \
	    $(YOSYS) -q -l $(call syn_reports,$(SYN_TOP),$(1))/ram_decl.log -c syn/ram_decl.tcl > /dev/null \
	    || { tail -n 20 $(call syn_reports,$(SYN_TOP),$(1))/ram_decl.log; exit 1; }; \
	fi
	$(call syn_hold,$(SYN_TOP),$(1))
	@if $(call syn_fresh,$(call syn_reports,$(SYN_TOP),$(1))/sta.log,$(call syn_netlist,$(SYN_TOP),$(1)) \
	      syn/timing.tcl syn/read_design.tcl) \
	    && grep -q "^TKN_PROGRESS done" $(call syn_reports,$(SYN_TOP),$(1))/sta.log; then \
	  echo "synth $(1): timing reports up to date"; \
	else \
	  echo "synth $(1): OpenSTA at the slow and fast corners, log in $(call syn_reports,$(SYN_TOP),$(1))/sta.log"; \
	  TKN_TOP=$(SYN_TOP) TKN_NETLIST=$(call syn_netlist,$(SYN_TOP),$(1)) \
	    TKN_SDC=syn/tkn_top.sdc TKN_REPORTS=$(call syn_reports,$(SYN_TOP),$(1)) \
	    TKN_STDCELL_LIB_DIR=$(SYN_STDCELL_LIBS) TKN_SRAM_LIB_DIR=$(SYN_SRAM_LIBS) \
	    $(STA) -no_init -no_splash -exit syn/timing.tcl > $(call syn_reports,$(SYN_TOP),$(1))/sta.log 2>&1 \
	    || { tail -n 20 $(call syn_reports,$(SYN_TOP),$(1))/sta.log; echo "synth $(1): OpenSTA failed"; exit 1; }; \
	fi
endef

# Units of the full design, and those that TKN_SOFT=0 removes
SYN_SOFT_UNITS = tkn_sfb tkn_lsd tkn_cnu
SYN_HARD_UNITS = tkn_reg tkn_rrs tkn_rlt tkn_ing tkn_cbm tkn_bfd tkn_out tkn_enc
syn_units = $(if $(filter tkn_top,$(SYN_TOP)),--units "$(1)" --absent "$(2)")

# Summarize one variant and check it
# Usage: $(call syn_summary,VARIANT,REPORT_OPTIONS)
syn_summary = $(PYTHON) syn/synth_report.py --name $(1) --top $(SYN_TOP) \
  --reports $(call syn_reports,$(SYN_TOP),$(1)) \
  --stat $(SYN_WORK)/reports/$(SYN_PLATFORM)/$(SYN_TOP)/$(1)/synth_stat.txt $(2)

.PHONY: syn-default syn-soft0

syn-default: syn-tools
	$(call syn_variant,default,)

syn-soft0: syn-tools
	$(call syn_variant,soft0,TKN_SOFT=0)

synth: syn-default
	@$(call syn_summary,default,$(call syn_units,$(SYN_HARD_UNITS) $(SYN_SOFT_UNITS),))

# The share needs the default build's area, not its timing
synth-soft0: syn-default syn-soft0
	@$(call syn_summary,soft0,--base $(call syn_reports,$(SYN_TOP),default) \
	  $(call syn_units,$(SYN_HARD_UNITS),$(SYN_SOFT_UNITS)))

# List the paths from an input to an output through logic alone in every
# layout block, and fail on one that the architecture document does not keep
# with a reason. A black box of a block is checked as a block of its own.
PNR_BLACKBOXES_tkn_cnu = tkn_cnu_lanes
PNR_BLACKBOXES_tkn_lsd = tkn_cnu
ELAB_BLOCK_TARGETS = $(addprefix elab-block-,$(PNR_BLOCKS))

.PHONY: elab-blocks

elab-blocks:
	@$(RUN_TESTS) elab-blocks $(ELAB_BLOCK_TARGETS)

elab-block-%:
	@mkdir -p $(BUILD)/elab/blocks
	@rm -f $(BUILD)/elab/blocks/$*.txt
	@TKN_BLOCK=$* TKN_BLACKBOXES="$(PNR_BLACKBOXES_$*)" TKN_FILE_LIST=$(TKN_F) \
	TKN_OUT=$(BUILD)/elab/blocks/$*.txt \
	  $(YOSYS) -q -l $(BUILD)/elab/blocks/$*.log -c syn/port_paths.tcl \
	  || { tail -n 20 $(BUILD)/elab/blocks/$*.log; echo "elab-blocks $*: Yosys failed"; exit 1; }
	@cat $(BUILD)/elab/blocks/$*.txt
	@tail -n 1 $(BUILD)/elab/blocks/$*.txt | grep -q ': PASS$$'

# Place and route each block, then check routing, DRC and both corners. The
# design is laid out unit by unit, ingest and the bit-flipping decoder as one
# block (tkn_hdp). A block goes before the block that takes its abstract:
# the lane group before tkn_cnu, and tkn_cnu before tkn_lsd.
pnr_reports = $(abspath $(SYN_BUILD))/reports
pnr_summary = PYTHONDONTWRITEBYTECODE=1 $(PYTHON) syn/pnr_report.py --blocks "$(PNR_BLOCKS)" \
  --work $(SYN_WORK) --reports $(pnr_reports)

.PHONY: pnr-report

pnr: syn-tools
	@for block in $(PNR_BLOCKS); do \
	  reports=$(pnr_reports)/$$block/pnr; mkdir -p $$reports; \
	  rm -f $$reports/check.log $$reports/finished; date +%s > $$reports/started; \
	  echo "pnr $$block: OpenROAD flow on $(SYN_CORES) cores, log in $$reports/flow.log"; \
	  if ! $(call syn_orfs,pnr,$$block,) finish > $$reports/flow.log 2>&1; then \
	    tail -n 30 $$reports/flow.log; echo "pnr $$block: flow failed"; continue; \
	  fi; \
	  if echo "$(PNR_ABSTRACTS)" | grep -qw $$block; then \
	    echo "pnr $$block: abstract for the blocks that hold it"; \
	    $(call syn_orfs,pnr,$$block,) generate_abstract >> $$reports/flow.log 2>&1 \
	      || { tail -n 20 $$reports/flow.log; echo "pnr $$block: abstract failed"; }; \
	  fi; \
	  echo "pnr $$block: checks on the finished layout"; \
	  $(call syn_orfs,pnr,$$block,RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	    RUN_LOG_NAME_STEM=tkn_check TKN_REPORTS=$$reports) run \
	    > $$reports/check.log 2>&1 || tail -n 20 $$reports/check.log; \
	  date +%s > $$reports/finished; \
	done
	@$(pnr_summary)

# Summarize the layouts already run
pnr-report:
	@$(pnr_summary)
