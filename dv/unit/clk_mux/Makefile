# =============================================================================
# Makefile : kz_clk_mux unit testbench build and run
# =============================================================================

ROOT  := $(abspath ../../..)
BUILD ?= /tmp/kz_build/clk_mux
OBJ   := $(BUILD)/obj
SIM   := $(OBJ)/Vkz_clk_mux_tb
LOG   := $(BUILD)/kz_clk_mux_tb.log

SOURCES := $(ROOT)/rtl/common/kz_clk_mux.sv \
           $(CURDIR)/kz_clk_mux_tb.sv

VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_clk_mux_tb -Mdir $(OBJ)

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

test: $(SIM)
	@$(SIM) +verilator+quiet > $(LOG) 2>&1; rc=$$?; cat $(LOG); \
	if [ $$rc -ne 0 ] || ! grep -q '^clk_mux: 1 passed, 0 failed' $(LOG); then \
	  grep -q '^clk_mux: ' $(LOG) || echo 'clk_mux: 0 passed, 1 failed'; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
