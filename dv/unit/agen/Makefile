# =============================================================================
# Makefile : kz_agen unit testbench
# =============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit_agen

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
RTL := $(ROOT)/rtl/pkg/kz_misr_pkg.sv \
       $(ROOT)/rtl/pkg/kz_pkg.sv \
       $(ROOT)/rtl/slot/kz_pattern.sv \
       $(ROOT)/rtl/slot/kz_agen.sv

TB  := $(ROOT)/dv/unit/agen/kz_agen_check.sv \
       $(ROOT)/dv/unit/agen/kz_agen_tb.sv

VFLAGS := --binary --timing --assert -Wall -Wno-fatal -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_agen_tb \
          -CFLAGS -O1 --Mdir $(BUILD)/obj

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all run clean

all: run

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(BUILD)/obj/Vkz_agen_tb: $(RTL) $(TB)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(ROOT)/rtl/lint/kz_top.vlt $(RTL) $(TB)) \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

SIM := $(BUILD)/obj/Vkz_agen_tb

run: $(BUILD)/obj/Vkz_agen_tb
	$(SIM) +verilator+seed+1

clean:
	rm -rf $(BUILD)
