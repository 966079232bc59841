export PLATFORM = asap7

# UNIT SELECTION
# RPK_UNIT names the module that is laid out. rpk_top is only taken through
# the synthesis step, with its hierarchy kept, for the per-unit counts.
RPK_UNIT ?= rpk_top
RPK_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

export DESIGN_NAME = $(RPK_UNIT)
export DESIGN_NICKNAME = rpk_$(patsubst rpk_%,%,$(RPK_UNIT))

# SOURCES
# The elliptic-curve engine's own units (rpk_ecc_*) and the variant ecc of a
# shared unit take its file list.
RPK_FILE_LIST = $(if $(filter rpk_ecc_%,$(RPK_UNIT))$(filter ecc,$(FLOW_VARIANT)),rpk_ecc.f,rpk.f)
export VERILOG_FILES = $(addprefix $(RPK_ROOT)/,$(filter %.sv,$(shell cat $(RPK_ROOT)/rtl/$(RPK_FILE_LIST))))
export VERILOG_DEFINES = -D RPK_ASAP7
export SDC_FILE = $(RPK_ROOT)/syn/pnr/rpk_unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Every unit below the top has interface ports, which the layout flattens
# into one pin per signal.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# VARIANTS
# The elliptic-curve engine's host and power control are the engine's
# modules with the parameters of rpk_ecc_top, laid out as the variant ecc.
# GateCount is EccNumGates of rpk_ecc_pkg.
RPK_ECC_PARAMS_rpk_host = -G Ecc=1
RPK_ECC_PARAMS_rpk_pwr = -G GateCount=6
ifeq ($(FLOW_VARIANT),ecc)
  export SYNTH_SLANG_ARGS += $(RPK_ECC_PARAMS_$(RPK_UNIT))
endif
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE :=

# The micro-program ROM of rpk_expseq (512 x 108) is the one array above the
# flow's 4,096-bit limit. Its words are constants, so it maps to gates.
export SYNTH_MEMORY_MAX_BITS = 55296

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# BLOCKS
# rpk_mont is too large to route in one piece, so its two 64x64 multipliers
# are laid out first and placed in it as macros, and the pair takes both
# multipliers as macros in turn. The elliptic-curve engine's multiplier
# unit takes the same rpk_mont block, and its register file takes its eight
# banks as blocks. A block's layout must have run first.
RPK_BLOCKS_rpk_mont = rpk_mont_mul64
RPK_BLOCKS_rpk_mont_pair = rpk_mont
RPK_BLOCKS_rpk_ecc_mul = rpk_mont
RPK_BLOCKS_rpk_ecc_rf = rpk_ecc_rf_bank
RPK_BLOCKS = $(RPK_BLOCKS_$(RPK_UNIT))
ifneq ($(RPK_BLOCKS),)
  # A block's own source is left out, so the instances bind to the cell of
  # its Liberty abstract. Blackboxing it in slang would keep its local
  # parameters on the instances, which the abstract does not have.
  export VERILOG_FILES := $(filter-out $(foreach block,$(RPK_BLOCKS),%/$(block).sv),$(VERILOG_FILES))
  export ADDITIONAL_LEFS += $(foreach block,$(RPK_BLOCKS),$(WORK_HOME)/results/asap7/$(block)/base/$(block).lef)
  export ADDITIONAL_LIBS += $(foreach block,$(RPK_BLOCKS),$(WORK_HOME)/results/asap7/$(block)/base/$(block)_WC.lib)
  export ADDITIONAL_GDS += $(foreach block,$(RPK_BLOCKS),$(WORK_HOME)/results/asap7/$(block)/base/6_final.gds)
  RPK_BLOCK_BC_LIBS = $(foreach block,$(RPK_BLOCKS),$(WORK_HOME)/results/asap7/$(block)/base/$(block)_BC.lib)
endif

# The macro placer finds no partition for the pair's two large blocks, so
# the pair's macros are placed by a script. The elliptic-curve multiplier
# unit takes the same script, and its die is sized to the two blocks side
# by side, so that no empty half of a square die is filled with tap cells.
ifneq ($(filter $(RPK_UNIT),rpk_mont_pair rpk_ecc_mul),)
  export MACRO_PLACEMENT_TCL = $(RPK_ROOT)/syn/pnr/macros_rpk_mont_pair.tcl
endif
ifeq ($(RPK_UNIT),rpk_ecc_mul)
  export DIE_AREA = 0 0 520 275
  export CORE_AREA = 2 2 518 273
  export CORE_UTILIZATION =
endif

# Most inputs of the multiplier unit run straight to a block pin, whose hold
# time stands for the block's own clock tree. Detailed routing takes up to
# 60 ps of hold slack off these paths at BC, so the unit repairs hold again
# after global routing, with its parasitics. A 60 ps margin in clock tree
# synthesis instead runs into the resizer's buffer limit.
ifeq ($(RPK_UNIT),rpk_ecc_mul)
  export SKIP_INCREMENTAL_REPAIR = 0
endif

# Every word of a register-file bank feeds seven read multiplexers, so the
# bank has about three times the wire of a multiplier block per cell. At 40
# percent the router was left with 9,000 violations after two iterations,
# so the bank is placed sparser.
ifeq ($(RPK_UNIT),rpk_ecc_rf_bank)
  export CORE_UTILIZATION = 30
  export PLACE_DENSITY = 0.45
endif

# The register file's eight banks are placed by a script in a grid of two
# rows. The utilization counts the banks, so 70 percent should leave
# channels of 15 to 20 um around them for the bank select and bypass logic,
# by an estimate from the bank's cell area.
ifeq ($(RPK_UNIT),rpk_ecc_rf)
  export MACRO_PLACEMENT_TCL = $(RPK_ROOT)/syn/pnr/macros_rpk_ecc_rf.tcl
  export CORE_UTILIZATION = 70
  export CORE_ASPECT_RATIO = 0.5
endif

# The scratchpad is nearly all SRAM. At 40 percent utilization the placer
# spread its 16 macros over a 175 um die, and their clock pins were reached
# 200 ps after the flops' at BC, so its core is sized to the macro columns
# of its placement script.
ifeq ($(RPK_UNIT),rpk_spad)
  export MACRO_PLACEMENT_TCL = $(RPK_ROOT)/syn/pnr/macros_rpk_spad.tcl
  export DIE_AREA = 0 0 124 204
  export CORE_AREA = 2 2 122 202
  export CORE_UTILIZATION =
endif

# POWER GRID
# Each level routes below the layer on which its parent's straps run, so the
# straps pass over it: rpk_mont_mul64 routes up to M5 under the platform's
# block grid (ring and pins on M4 and M5), rpk_mont up to M6 with pins on its
# M6 straps, and the pair adds M7 straps over both rpk_mont blocks. A parent
# takes pdn_parent.tcl, which connects its blocks from their pin layer to the
# layer above, and gives fakeram and fakeregfile their own M4 to M5 grid.
RPK_BLOCK_LAYER_rpk_mont = M5
RPK_BLOCK_LAYER_rpk_mont_pair = M6
RPK_BLOCK_LAYER_rpk_ecc_mul = M6
RPK_BLOCK_LAYER_rpk_ecc_rf = M5
ifneq ($(filter $(RPK_UNIT),rpk_mont_mul64 rpk_ecc_rf_bank),)
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
else ifneq ($(RPK_BLOCKS),)
  export PDN_TCL = $(RPK_ROOT)/syn/pnr/pdn_parent.tcl
  export RPK_BLOCK_LAYER = $(RPK_BLOCK_LAYER_$(RPK_UNIT))
endif
ifneq ($(filter $(RPK_UNIT),rpk_mont rpk_ecc_rf),)
  export MAX_ROUTING_LAYER = M6
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out %_WC.lib,$(ADDITIONAL_LIBS)) \
                      $(RPK_BLOCK_BC_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold is repaired to 20 ps, so that the small changes from detailed routing
# keep it positive.
export HOLD_SLACK_MARGIN = 20

# Setup and hold at each corner, which the stock report merges.
export POST_FINAL_REPORT_TCL = $(RPK_ROOT)/syn/pnr/corner_report.tcl

# A far-missed clock can stop detailed routing in the incremental repair.
export SKIP_INCREMENTAL_REPAIR ?= 1
