# =============================================================================
# Makefile : kz_sched_plan and kz_sched unit testbench build and run
# =============================================================================

ROOT  := $(abspath ../../..)
BUILD ?= /tmp/kz_build/sched
OBJ   := $(BUILD)/obj
LOG   := $(BUILD)/kz_sched_tb.log
SIM   := $(OBJ)/Vkz_sched_tb

SOURCES := $(CURDIR)/kz_sched_tb.vlt                 \
           $(ROOT)/rtl/pkg/kz_pkg.sv                 \
           $(ROOT)/dv/formal/kz_plan_clusters_pkg.sv \
           $(ROOT)/rtl/common/kz_ram_1r1w.sv         \
           $(ROOT)/rtl/sched/kz_sched_plan.sv        \
           $(ROOT)/rtl/sched/kz_sched_status.sv      \
           $(ROOT)/rtl/sched/kz_sched.sv             \
           $(ROOT)/rtl/seq/kz_seq_rom.sv             \
           $(ROOT)/rtl/seq/kz_seq_fetch.sv           \
           $(ROOT)/rtl/seq/kz_seq.sv                 \
           $(ROOT)/dv/formal/kz_sched_props.sv       \
           $(ROOT)/dv/formal/kz_seq_props.sv         \
           $(CURDIR)/kz_sched_run_check.sv           \
           $(CURDIR)/kz_sched_tb.sv

# The model is compiled without optimization. The bench runs in seconds
# either way, and the build, which every mutant row on the bench repeats in
# part, takes a third to three fifths less CPU time. The runtime stays at -O1.
VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_sched_tb \
          -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
          -Mdir $(OBJ)

MAKEFLAGS += --no-print-directory

.PHONY: all test build clean

all: test

build: $(SIM)

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(SIM): $(SOURCES)
	mkdir -p $(BUILD)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(SOURCES))

# The summary line is printed last so it closes the output
test: $(SIM)
	@$(SIM) +verilator+quiet > $(LOG) 2>&1; rc=$$?; \
	grep -v '^sched: ' $(LOG); \
	if [ $$rc -eq 0 ] && grep -q '^sched: [0-9]* passed, 0 failed$$' $(LOG); then \
	  grep '^sched: ' $(LOG); \
	else \
	  grep '^sched: FAIL' $(LOG) | head -20; \
	  grep '^sched: [0-9]* passed' $(LOG) || echo 'sched: 0 passed, 1 failed'; \
	  exit 1; \
	fi

clean:
	rm -rf $(BUILD)
