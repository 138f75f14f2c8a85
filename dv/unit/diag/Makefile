# =============================================================================
# Makefile : kz_diag and kz_bus unit testbench
# =============================================================================

ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit_diag

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
RTL := $(ROOT)/rtl/pkg/kz_pkg.sv \
       $(ROOT)/rtl/common/kz_ram_1r1w.sv \
       $(ROOT)/rtl/bus/kz_bus.sv \
       $(ROOT)/rtl/diag/kz_diag_intake.sv \
       $(ROOT)/rtl/diag/kz_diag_queue.sv \
       $(ROOT)/rtl/diag/kz_diag_record.sv \
       $(ROOT)/rtl/diag/kz_diag.sv

TB  := $(ROOT)/dv/unit/diag/kz_diag_tb_pkg.sv \
       $(ROOT)/dv/unit/diag/kz_diag_tb.sv \
       $(ROOT)/dv/formal/kz_diag_props.sv \
       $(ROOT)/dv/formal/kz_diag_queue_props.sv

# The clocked testbench models use blocking assignments on purpose, and the
# saturation test forces a counter register, which counts as a second driver.
# The bench's own assertions are disabled by its reset, which -Wall reports as
# a synchronous load of an asynchronous reset net.
VFLAGS := --binary --timing --assert -Wall -j 2 --timescale 1ns/1ps \
          -Wno-BLKSEQ -Wno-MULTIDRIVEN -Wno-SYNCASYNCNET \
          -I$(ROOT)/rtl/common --top-module kz_diag_tb \
          -CFLAGS -O1 --Mdir $(BUILD)/obj

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: all run clean

all: run

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(BUILD)/obj/Vkz_diag_tb: $(RTL) $(TB)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(ROOT)/rtl/lint/kz_top.vlt $(RTL) $(TB)) \
	  > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

SIM := $(BUILD)/obj/Vkz_diag_tb

run: $(BUILD)/obj/Vkz_diag_tb
	$(SIM) +verilator+seed+1

clean:
	rm -rf $(BUILD)
