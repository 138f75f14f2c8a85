# =============================================================================
# Makefile : kz_slot unit testbench
# =============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit_slot

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
RTL := $(ROOT)/rtl/pkg/kz_misr_pkg.sv \
       $(ROOT)/rtl/pkg/kz_pkg.sv \
       $(ROOT)/rtl/common/kz_ram_1r1w.sv \
       $(ROOT)/rtl/slot/kz_pattern.sv \
       $(ROOT)/rtl/slot/kz_agen.sv \
       $(ROOT)/rtl/slot/kz_wbr_in_cell.sv \
       $(ROOT)/rtl/slot/kz_wbr_out_cell.sv \
       $(ROOT)/rtl/slot/kz_wbr.sv \
       $(ROOT)/rtl/slot/kz_collar.sv \
       $(ROOT)/rtl/bira/kz_bira_sub.sv \
       $(ROOT)/rtl/bira/kz_bira_find.sv \
       $(ROOT)/rtl/bira/kz_bira_lines.sv \
       $(ROOT)/rtl/bira/kz_bira_spares.sv \
       $(ROOT)/rtl/bira/kz_bira_select.sv \
       $(ROOT)/rtl/bira/kz_bira.sv \
       $(ROOT)/rtl/slot/kz_slot.sv

TB  := $(ROOT)/dv/unit/slot/kz_slot_sram.sv \
       $(ROOT)/dv/unit/slot/kz_slot_mp_sram.sv \
       $(ROOT)/dv/unit/slot/kz_slot_ports_check.sv \
       $(ROOT)/dv/unit/slot/kz_slot_rom_check.sv \
       $(ROOT)/dv/unit/slot/kz_slot_tb.sv \
       $(ROOT)/dv/formal/kz_slot_props.sv \
       $(ROOT)/dv/formal/kz_slot_ports_props.sv \
       $(ROOT)/dv/formal/kz_rom_props.sv \
       $(ROOT)/dv/formal/kz_bira_sub_props.sv \
       $(ROOT)/dv/formal/kz_bira_spares_props.sv

# The model is compiled at -Og, which takes a quarter less CPU than -O1 and
# still runs the bench in a few seconds. Every mutant row on the bench
# recompiles part of it. The runtime stays at -O1.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_slot_tb \
          -MAKEFLAGS OPT_FAST=-Og -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
          --Mdir $(BUILD)/obj

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all run clean

all: run

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(BUILD)/obj/Vkz_slot_tb: $(RTL) $(TB)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(ROOT)/rtl/lint/kz_top.vlt $(RTL) $(TB)) \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

SIM := $(BUILD)/obj/Vkz_slot_tb

run: $(BUILD)/obj/Vkz_slot_tb
	$(SIM) +verilator+seed+1

clean:
	rm -rf $(BUILD)
