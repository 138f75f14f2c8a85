# =============================================================================
# Makefile : kz_bira unit testbench and repair-rate run
# =============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit_bira

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
RTL := $(ROOT)/rtl/pkg/kz_pkg.sv \
       $(ROOT)/rtl/bira/kz_bira_sub.sv \
       $(ROOT)/rtl/bira/kz_bira_find.sv \
       $(ROOT)/rtl/bira/kz_bira_lines.sv \
       $(ROOT)/rtl/bira/kz_bira_spares.sv \
       $(ROOT)/rtl/bira/kz_bira_select.sv \
       $(ROOT)/rtl/bira/kz_bira.sv

TB  := $(ROOT)/dv/tb/kz_tb_pkg.sv \
       $(ROOT)/dv/tb/kz_ref_pkg.sv \
       $(ROOT)/dv/tb/kz_ref_bira_pkg.sv \
       $(ROOT)/dv/unit/bira/kz_bira_maps_pkg.sv \
       $(ROOT)/dv/unit/bira/kz_bira_lane.sv \
       $(ROOT)/dv/unit/bira/kz_bira_tb.sv \
       $(ROOT)/dv/formal/kz_bira_sub_props.sv \
       $(ROOT)/dv/formal/kz_bira_spares_props.sv

# ROWS limits the bench to the pairs with that many spare rows, so that the
# pairs can be built and run side by side
ROWS ?= -1

# Initialization code is compiled without optimization, because the 25
# analyzers make it large and it runs once.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 --timescale 1ns/1ps \
          -I$(ROOT)/rtl/common --top-module kz_bira_tb -GROWS=$(ROWS) \
          -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
          --Mdir $(BUILD)/obj

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all run clean

all: run

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(BUILD)/obj/Vkz_bira_tb: $(RTL) $(TB)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(ROOT)/rtl/lint/kz_top.vlt $(RTL) $(TB)) \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

SIM := $(BUILD)/obj/Vkz_bira_tb

run: $(BUILD)/obj/Vkz_bira_tb
	$(SIM) +verilator+seed+1

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Repair rates at the geometry of one memory of the default cluster
# -----------------------------------------------------------------------------
# Too long for make test, so the top-level bira-rates target runs it. The run
# fails on a mismatch and on a pair below the rate target.
RATE_MEMORY ?= 3

.PHONY: rates

$(BUILD)/rates/Vkz_bira_tb: $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator $(filter-out --Mdir $(BUILD)/obj,$(VFLAGS)) -GMEMORY=$(RATE_MEMORY) \
	  --Mdir $(BUILD)/rates $(ROOT)/rtl/lint/kz_top.vlt $(RTL) $(TB) > $(BUILD)/rates_build.log 2>&1 \
	  || (cat $(BUILD)/rates_build.log; exit 1)

rates: $(BUILD)/rates/Vkz_bira_tb
	status=0; $(BUILD)/rates/Vkz_bira_tb +verilator+seed+1 > $(BUILD)/rates.log 2>&1 || status=$$?; \
	  cat $(BUILD)/rates.log; test $$status -eq 0
	@grep -q 'rate target met for all' $(BUILD)/rates.log || \
	  { echo "bira-rates: a spare pair is below the rate target"; exit 1; }
