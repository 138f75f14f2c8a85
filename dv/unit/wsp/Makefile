# =============================================================================
# Makefile : kz_wsp unit testbench build and run
# =============================================================================

ROOT  := $(abspath ../../..)
BUILD ?= /tmp/kz_build/wsp
OBJ   := $(BUILD)/obj
SIM   := $(OBJ)/Vkz_wsp_tb

SOURCES := $(ROOT)/rtl/pkg/kz_pkg.sv              \
           $(ROOT)/rtl/common/kz_sync.sv          \
           $(ROOT)/rtl/common/kz_rst_sync.sv      \
           $(ROOT)/rtl/common/kz_crossing_rst_sync.sv \
           $(ROOT)/rtl/common/kz_clk_mux.sv       \
           $(ROOT)/rtl/common/kz_handshake.sv     \
           $(wildcard $(ROOT)/rtl/wsp/*.sv)       \
           $(ROOT)/dv/formal/kz_handshake_props.sv \
           $(CURDIR)/kz_wsp_tb.sv

VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_wsp_tb -Mdir $(OBJ)

# Half periods of clk_i in ns: 80 MHz, the 2x limit and just above it
RATIOS := 6.25 12.5 11.9

MAKEFLAGS += --no-print-directory

.PHONY: all test build clean

all: test

build: $(SIM)

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(SIM): $(SOURCES)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(SOURCES)) \
	  > $(BUILD)/build.log 2>&1 || (tail -40 $(BUILD)/build.log; false)

# One run per clock ratio, then one closing summary line
test: $(SIM)
	@passed=0; failed=0; \
	for half in $(RATIOS); do \
	  if $(SIM) +clk_half=$$half +verilator+quiet > $(BUILD)/run_$$half.log 2>&1 && \
	     grep -q '^wsp: 1 passed, 0 failed' $(BUILD)/run_$$half.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); tail -20 $(BUILD)/run_$$half.log; \
	  fi; \
	done; \
	echo "wsp: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
