# Takin-ECC layout configuration

# The top Makefile includes every syn/*.mk, so this file sets nothing unless
# the OpenROAD flow reads it as its design config.
ifeq ($(abspath $(lastword $(MAKEFILE_LIST))),$(abspath $(DESIGN_CONFIG)))

TKN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Design
TKN_BLOCK ?= tkn_top
export DESIGN_NAME = $(TKN_BLOCK)
export DESIGN_NICKNAME = $(TKN_BLOCK)
export PLATFORM = ihp-sg13g2

TKN_FILE_LIST ?= $(TKN_ROOT)/rtl/tkn.f

# Expand a file list, nested lists included, to absolute paths
# (the flow expands every variable once without arguments, hence the guard)
tkn_read_list = $(if $(1),$(if $(wildcard $(1)),,$(error File list $(1) not found)) \
  $(foreach entry,$(shell sed -e 's/^-f[[:space:]]*/@/' -e '/^+/d' -e '/^[[:space:]]*$$/d' $(1)), \
  $(if $(filter @%,$(entry)),$(call tkn_read_list,$(TKN_ROOT)/$(patsubst @%,%,$(entry))),$(TKN_ROOT)/$(entry))))

# Sources, with the RAM wrappers tiled onto the SRAM macros
export VERILOG_FILES = $(strip $(call tkn_read_list,$(TKN_FILE_LIST)))
export VERILOG_INCLUDE_DIRS = $(TKN_ROOT)/rtl/include
export VERILOG_DEFINES = -DTKN_SYNTH
ifneq ($(TKN_SOFT),)
export VERILOG_TOP_PARAMS = TKN_SOFT $(TKN_SOFT)
endif
export SDC_FILE = $(TKN_ROOT)/syn/tkn_top.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Constant tables of the code come out of Yosys as ROMs, which are mapped to
# logic, so the memory limit is raised above them. The synthesis report holds
# every writable array outside the RAM wrappers to 4,096 bits instead.
export SYNTH_MEMORY_MAX_BITS = 32768

# SRAM macros that the RAM wrappers can select
TKN_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
TKN_SRAM_MACROS = \
  RM_IHPSG13_2P_64x22_c2 \
  RM_IHPSG13_2P_64x32_c2 \
  RM_IHPSG13_2P_256x8_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_64x64_c2_bm_bist \
  RM_IHPSG13_1P_256x8_c3_bm_bist \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist \
  RM_IHPSG13_1P_512x8_c3_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x8_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(TKN_SRAM_MACROS),$(TKN_SRAM_DIR)/lef/$(macro).lef) \
  $(TKN_BLOCK_LEFS)
export ADDITIONAL_GDS = $(foreach macro,$(TKN_SRAM_MACROS),$(TKN_SRAM_DIR)/gds/$(macro).gds) \
  $(TKN_BLOCK_GDS)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(TKN_SRAM_MACROS),$(TKN_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib) \
  $(TKN_BLOCK_SLOW_LIBS)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(TKN_SRAM_MACROS),$(TKN_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib) \
  $(TKN_BLOCK_FAST_LIBS)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(TKN_SRAM_MACROS),$(TKN_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Corners
export CORNERS = slow fast

# Block settings
# Ingest and the bit-flipping decoder share one block, so the 1,920-bit
# syndrome stays inside. On a 30% core at density 0.50 global routing found
# room for the decoder's row selects and rotators, but the detailed router
# left 71,058 violations after its first pass. Global routing of that
# placement with half of each layer kept free overflowed 221 times, so the
# block gets a larger core, a sparser placement and cells padded by two
# sites a side in global placement and one in detailed placement, which
# routes with no overflow under the same check.
ifeq ($(TKN_BLOCK),tkn_hdp)
export CORE_UTILIZATION ?= 20
export PLACE_DENSITY ?= 0.40
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1
endif

# The core of the tracking cache is sized by its one macro, 417 um wide with
# its halo, rather than by its cells.
ifeq ($(TKN_BLOCK),tkn_rlt)
export CORE_UTILIZATION ?= 12
endif

# The 16 slot macros are placed by hand in four rows, with the pins on the
# left and right edges beside the two channels between them. That leaves
# 1,120 um of edge for 1,020 pin bits, so the pins take Metal5 as well as
# Metal3 to stay 3 tracks apart.
ifeq ($(TKN_BLOCK),tkn_cbm)
export DIE_AREA = 0 0 3200 1340
export CORE_AREA = 20 20 3180 1320
export MACRO_PLACEMENT_TCL = $(TKN_ROOT)/syn/cbm_macros.tcl
export IO_PLACER_H = Metal3 Metal5
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks -exclude top:* -exclude bottom:* \
  -exclude left:0-220 -exclude left:500-870 -exclude left:1150-1340 \
  -exclude right:0-220 -exclude right:500-870 -exclude right:1150-1340
endif

# The output unit's CRC over a 128-bit column is a dense XOR tree with four
# signal layers above it. A lower target density spreads it over a core that
# is only 40% used.
ifeq ($(TKN_BLOCK),tkn_out)
export PLACE_DENSITY ?= 0.50
endif

# The encoder's parity generator is a dense XOR network over the 128-bit
# column. On a 40% core at density 0.60 global routing found room for it,
# but the detailed router left 18,085 violations after its first pass, so
# the encoder gets a larger core and a sparser placement.
ifeq ($(TKN_BLOCK),tkn_enc)
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.40
endif

# The soft builder (2,545 pin bits) has more pins than the edge of a 40%
# core holds at 2 um a pin, so its die is sized from the pin count instead.
ifeq ($(TKN_BLOCK),tkn_sfb)
export DIE_AREA = 0 0 1280 1280
export CORE_AREA = 20 20 1260 1260
endif

# The register block is laid out with 4 jobs in flight instead of 32, because
# at full size (56,766 cells) one layout run would not end in four hours.
# TKN_PNR_REDUCED=0 lays it out at full size. Its narrow table ports leave
# 1,583 pin bits, which take about 2,140 um at 3 tracks apart, against a
# perimeter of about 4,900 um on the default 40% core of the 4-job block, so
# the die is no longer sized from the pins.
TKN_PNR_REDUCED ?= 1
ifeq ($(TKN_BLOCK),tkn_reg)
ifneq ($(TKN_PNR_REDUCED),0)
export VERILOG_TOP_PARAMS += JOBS 4
endif
endif

# The recovery sequencer is laid out with 2 recovery contexts, 4 jobs in flight
# and 4 request tags instead of 8, 32 and 32, because at full size (about
# 150,000 cells) one layout run took almost six hours. This is the smallest
# legal size, and it synthesizes to 38,737 cells, most of them in the retry
# table unit and the ladder rule, which do not scale with these counts.
# TKN_PNR_REDUCED=0 lays it out at full size.
ifeq ($(TKN_BLOCK),tkn_rrs)
ifneq ($(TKN_PNR_REDUCED),0)
export VERILOG_TOP_PARAMS += CONTEXTS 2 JOBS 4 TAGS 4
endif
endif

# The check-node unit is split for layout. One group of 16 check lanes
# (tkn_cnu_lanes) is laid out once and enters tkn_cnu 8 times as an abstract,
# and tkn_cnu with its memories enters the layered decoder as an abstract in
# turn, so the blocks run in that order. Each abstract is a LEF view with a
# timing model at each corner, taken from the block's finished layout.
tkn_abstract = $(WORK_HOME)/results/$(PLATFORM)/$(1)/$(FLOW_VARIANT)/$(1)
TKN_BLOCK_LEFS = $(foreach block,$(TKN_BLOCK_MACROS),$(call tkn_abstract,$(block)).lef)
TKN_BLOCK_GDS = $(foreach block,$(TKN_BLOCK_MACROS),$(dir $(call tkn_abstract,$(block)))6_final.gds)
TKN_BLOCK_SLOW_LIBS = $(foreach block,$(TKN_BLOCK_MACROS),$(call tkn_abstract,$(block))_slow.lib)
TKN_BLOCK_FAST_LIBS = $(foreach block,$(TKN_BLOCK_MACROS),$(call tkn_abstract,$(block))_fast.lib)

# The lane group's grid ends in Metal5 stripes, which tkn_cnu straps from
# its own TopMetal1 stripes. The pins that go to the layered decoder are on
# the left edge and those of the memories and controls of tkn_cnu on the
# right edge (syn/cnu_lanes_pins.tcl), so that the groups can stand in two
# columns facing the memories. The right edge holds 485 pin bits, so the pins
# take Metal5 as well as Metal3 to stay 3 tracks apart.
ifeq ($(TKN_BLOCK),tkn_cnu_lanes)
export TKN_PDN_TOP = Metal5
export IO_CONSTRAINTS = $(TKN_ROOT)/syn/cnu_lanes_pins.tcl
export IO_PLACER_H = Metal3 Metal5
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks -exclude top:* -exclude bottom:*
endif

# The 8 lane groups and 11 memory macros of tkn_cnu are placed by hand
# (syn/cnu_macros.tcl), and the die is the size of that plan: two columns of
# four groups along the left and right edges and the memories in a column
# between them. The pins to the layered decoder are on the left and right
# edges beside the groups. On a die of 2,600 x 3,300 um the channels were
# 290 um at the sides and 100 um between facing memories, and global
# placement diverged on their congestion, so the channels are twice as wide.
ifeq ($(TKN_BLOCK),tkn_cnu)
export DIE_AREA = 0 0 3200 3800
export CORE_AREA = 20 20 3180 3780
export MACRO_PLACEMENT_TCL = $(TKN_ROOT)/syn/cnu_macros.tcl
export IO_PLACER_H = Metal3 Metal5
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks -exclude top:* -exclude bottom:*
export TKN_PDN_TOP = TopMetal1
export SYNTH_BLACKBOXES = tkn_cnu_lanes
export SYNTH_CANONICALIZE_TCL = $(TKN_ROOT)/syn/cnu_blackbox_params.tcl
export TKN_BLOCK_MACROS = tkn_cnu_lanes
# The 6,000 placed cells of tkn_cnu sit among nets that join the fixed
# groups and memories, many of them (the row data and s1 tags) to all eight
# groups. The placer's congestion estimate spreads each such net over its
# whole bounding box, which no inflation of cells relieves, and its
# routability loop never brought the overflow under 0.3. The global router
# judges the real wiring instead.
export GPL_ROUTABILITY_DRIVEN = 0
endif

# The check-node unit and the 56 memory macros of the layered decoder are
# placed by hand (syn/lsd_macros.tcl), and the die is the size of that plan:
# the check-node unit at the bottom in the middle, the V2C macros in a column
# at each side beyond a 450 um channel for the variable lanes, and the APP
# memory in a band of four rows across the top. The 1,960 pin bits go on the
# top edge above the APP memory, whose words they carry, and take about
# 2,820 um of it at 3 tracks apart. The check-node unit is a black box whose
# parameters are removed from its instance, as for the lane groups.
ifeq ($(TKN_BLOCK),tkn_lsd)
export DIE_AREA = 0 0 5600 5280
export CORE_AREA = 20 20 5580 5260
export MACRO_PLACEMENT_TCL = $(TKN_ROOT)/syn/lsd_macros.tcl
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks -exclude left:* -exclude right:* \
  -exclude bottom:*
export SYNTH_BLACKBOXES = tkn_cnu
export SYNTH_CANONICALIZE_TCL = $(TKN_ROOT)/syn/cnu_blackbox_params.tcl
export TKN_BLOCK_MACROS = tkn_cnu
endif

# Floorplan and power grid
ifeq ($(DIE_AREA),)
export CORE_UTILIZATION ?= 40
endif

# Keep 3 tracks between pins, so that a wide bus is spread along the edge
# instead of packed at the minimum pitch beside the cells it drives
export PLACE_PINS_ARGS ?= -min_distance 3 -min_distance_in_tracks
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 40 40
export PDN_TCL = $(TKN_ROOT)/syn/pdn.tcl

# Routing layers and global routing capacity
export ROUTING_LAYER_ADJUSTMENT ?= 0.20
export FASTROUTE_TCL = $(TKN_ROOT)/syn/fastroute.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TKN_ROOT)/syn/fastroute.tcl

# The reset net is buffered only at placement, so the floorplan step times
# data pins alone.
export PRE_FLOORPLAN_TCL = $(TKN_ROOT)/syn/data_pins_only.tcl

# Timing repair. On the large dies of tkn_cnu, tkn_lsd and tkn_rrs hold after
# detailed routing came out up to 0.25 ns below the figure after global
# routing (tkn_cnu: +0.115 ns there, -0.130 ns at the end, on a flop's hold
# buffer into an edge-sign macro; tkn_rrs at full size ended at -0.062 ns),
# so their repair keeps a wider margin.
ifneq ($(filter tkn_cnu tkn_lsd tkn_rrs,$(TKN_BLOCK)),)
export HOLD_SLACK_MARGIN ?= 0.4
endif
export HOLD_SLACK_MARGIN ?= 0.2
export TNS_END_PERCENT = 100

# Fill with filler cells only. The decap cells break the Metal1 width rule
# M1.b in the kit's DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

endif
