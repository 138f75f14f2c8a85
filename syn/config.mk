# =============================================================================
# config.mk : ORFS design configuration for kz_top
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME     = $(KZ_TOP)
export DESIGN_NICKNAME = $(KZ_NICKNAME)
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES       = $(addprefix $(REPO_DIR)/,$(shell sed -e 's\#//.*\#\#' $(REPO_DIR)/rtl/kz_top.f | awk '/\.sv$$/ {print $$1}'))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/common
export SDC_FILE            = $(SYN_DIR)/kz_top.sdc

# -----------------------------------------------------------------------------
# Cluster
# -----------------------------------------------------------------------------
# KZ_CLUSTER=pnr selects the reduced cluster of kz_pkg for layout and
# gate-level simulation. Its top kz_top_pnr holds kz_top with KZ_PNR_CFG and
# brings out only the memory pin bits that some memory of the cluster has.
# The port names stay and the SDC matches registers from any depth, so the
# SDC applies unchanged. The nickname keeps the result folders of kz_top.
KZ_CLUSTER ?= default

ifeq ($(KZ_CLUSTER),pnr)
KZ_TOP      := kz_top_pnr
KZ_TOP_PATH := kz_top_pnr.u_top
else ifeq ($(KZ_CLUSTER),default)
KZ_TOP      := kz_top
KZ_TOP_PATH := kz_top
else
$(error KZ_CLUSTER must be default or pnr)
endif

KZ_NICKNAME := kz_top

# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------
# KZ_UNIT lays out one unit of kz_top on its own, with the parameters that
# kz_top gives it in the default cluster. The top is then the unit module and
# the nickname is its name, so every unit has result folders of its own. The
# SDC finds the unit from the top module (syn/kz_top.sdc). An empty KZ_UNIT
# keeps the whole instance.
KZ_UNIT  ?=
KZ_UNITS := kz_slot kz_diag kz_wsp kz_fuse kz_seq kz_sched kz_apb kz_bus

# The slot carries memory 3, the largest analyzer of the cluster
KZ_PARAMS_kz_slot  := CFG kz_pkg::KZ_DEFAULT_CFG[3] INDEX 3
KZ_PARAMS_kz_diag  := MEM_CFG kz_pkg::KZ_DEFAULT_CFG
KZ_PARAMS_kz_fuse  := MEM_CFG kz_pkg::KZ_DEFAULT_CFG
KZ_PARAMS_kz_sched := MEM_CFG kz_pkg::KZ_DEFAULT_CFG POWER_BUDGET kz_pkg::KZ_DEFAULT_BUDGET

ifneq ($(KZ_UNIT),)
ifeq ($(filter $(KZ_UNIT),$(KZ_UNITS)),)
$(error KZ_UNIT must be empty or one of $(KZ_UNITS))
endif
ifneq ($(KZ_CLUSTER),default)
$(error KZ_UNIT lays out units of the default cluster only)
endif
KZ_TOP      := $(KZ_UNIT)
KZ_NICKNAME := $(KZ_UNIT)

# slang takes these as -G overrides of the top parameters
export VERILOG_TOP_PARAMS = $(KZ_PARAMS_$(KZ_UNIT))
endif

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS           ?= -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# The units below stay modules of their own, so the netlist gives cells per
# unit. slang names every instance module after its path from the top.
# The analyzer sits in a generate block, because a ROM slot has none.
KZ_SLOT_UNITS := $(foreach slot,0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15, \
                   $(foreach unit,agen wbr collar, \
                     kz_$(unit)$$$(KZ_TOP_PATH).g_slot[$(slot)].u_slot.u_$(unit)) \
                   kz_bira$$$(KZ_TOP_PATH).g_slot[$(slot)].u_slot.g_bira.u_bira)
KZ_TOP_UNITS  := $(foreach unit,wsp sched apb seq bus diag fuse,kz_$(unit)$$$(KZ_TOP_PATH).u_$(unit))

# The layout netlist is synthesized flat. A kept module is optimized alone,
# so the constant inputs that the reduced memories leave at the unit ports
# would each keep a tie cell and the logic behind them.
ifeq ($(KZ_CLUSTER)$(KZ_UNIT),default)
export SYNTH_KEEP_MODULES = $(KZ_TOP_UNITS) $(KZ_SLOT_UNITS)
endif

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.05

# Timing repair stops at zero slack by default, and the routed parasitics
# then pushed some of those endpoints below zero. The repair after clock
# tree synthesis and after global routing aims at 0.1 ns instead.
export SETUP_SLACK_MARGIN = 0.1

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The core is sized from the synthesized area and placed 20 um inside the die
# to leave room for the power ring.
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 20

# A unit with many ports is sized by its pins instead (syn/kz_floorplan.tcl)
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/kz_floorplan.tcl

# Placement spreads the cells over the core instead of packing them at the
# platform density of 0.65, which left the first rows short of Metal2 tracks
# for pin access.
export PLACE_DENSITY = 0.50

# The power grid keeps the Metal1 rails out of the ring (syn/kz_pdn.tcl).
export PDN_TCL = $(SYN_DIR)/kz_pdn.tcl

# Pins go on one layer per side, Metal3 on the left and right and Metal4 on
# the top and bottom, at least three tracks apart. The pin placer otherwise
# packs them at the minimum pitch on two layers, and Metal2 pins then crowd
# the pin access of the cells in the first rows.
export IO_PLACER_H     = Metal3
export IO_PLACER_V     = Metal4
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks

# Each feedthrough output pin of the whole instance is placed beside its
# input pin (syn/kz_io_pairs.tcl).
ifeq ($(KZ_UNIT),)
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/kz_io_pairs.tcl
endif

# Timing repair at the floorplan works on wire-load estimates and takes
# longer than placement on this netlist. The synthesis buffers are removed
# instead, and repair_design buffers the placed netlist.
export REMOVE_ABC_BUFFERS = 1

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# Global routing sees Metal2 and Metal3 with less capacity than they have, so
# Metal4 and Metal5 take their share of the routes (syn/kz_fastroute.tcl).
export FASTROUTE_TCL = $(SYN_DIR)/kz_fastroute.tcl
