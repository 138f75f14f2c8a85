# =============================================================================
# Makefile : kz_rst_sync unit testbench build and run
# =============================================================================

ROOT  := $(abspath ../../..)
BUILD ?= /tmp/kz_build/rst_sync
OBJ   := $(BUILD)/obj

# The bench runs on Icarus, because a two-state simulator cannot show an
# output that reads X. dv/run_tests.sh builds IMAGE by this name.
IMAGE := $(OBJ)/Vkz_rst_sync_tb

# Icarus writes no coverage data, and the coverage report wants data from
# every unit entry. A coverage build (dv/cov/unit.mk) therefore runs the same
# bench on a Verilator model as well. SIM names that model, so that unit.mk
# can point it at a data file of its own.
MODEL := $(OBJ)/verilator/Vkz_rst_sync_tb
SIM   := $(MODEL)

SOURCES := $(ROOT)/rtl/common/kz_rst_sync.sv \
           $(CURDIR)/kz_rst_sync_tb.sv

IFLAGS := -g2012 -Wall -I$(ROOT)/rtl/common -s kz_rst_sync_tb

VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps -j 2 \
          -I$(ROOT)/rtl/common --top-module kz_rst_sync_tb -Mdir $(OBJ)/verilator

# unit.mk is read after this file, so its flags are seen only in recipes and
# in second expansions
COVERAGE_FLAGS = $(filter --coverage%,$(VFLAGS))

MAKEFLAGS += --no-print-directory

.PHONY: all test build clean

all: test

build: $(IMAGE)

.SECONDEXPANSION:

# Icarus takes its default time unit from a command file only
$(IMAGE): $(SOURCES) $$(if $$(COVERAGE_FLAGS),$(MODEL))
	mkdir -p $(OBJ)
	printf '+timescale+1ns/1ps\n' > $(OBJ)/timescale.cf
	iverilog $(IFLAGS) -c $(OBJ)/timescale.cf -o $@ $(SOURCES) > $(BUILD)/build.log 2>&1 || \
	  (cat $(BUILD)/build.log; false)

# Verilator runs from the root on relative names, so that a copy of the tree
# under build/mutants writes the same C++ and compiles from the cache.
$(MODEL): $(SOURCES)
	mkdir -p $(OBJ)
	cd $(ROOT) && verilator $(subst $(ROOT)/,,$(VFLAGS) $(SOURCES)) \
	  > $(BUILD)/build_verilator.log 2>&1 || (tail -40 $(BUILD)/build_verilator.log; false)

# One run on Icarus, one more on the model in a coverage build, then one
# closing summary line
test: $(IMAGE)
	@passed=0; failed=0; \
	if vvp -n $(IMAGE) > $(BUILD)/run_icarus.log 2>&1 && \
	   grep -q '^rst_sync: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/run_icarus.log; then \
	  passed=$$((passed + 1)); \
	else \
	  failed=$$((failed + 1)); tail -20 $(BUILD)/run_icarus.log; \
	fi; \
	grep -h '^rst_sync: ' $(BUILD)/run_icarus.log | sed 's/^rst_sync:/icarus:/'; \
	if test -n "$(COVERAGE_FLAGS)"; then \
	  if $(SIM) +verilator+quiet > $(BUILD)/run_verilator.log 2>&1 && \
	     grep -q '^rst_sync: [1-9][0-9]* passed, 0 failed$$' $(BUILD)/run_verilator.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); tail -20 $(BUILD)/run_verilator.log; \
	  fi; \
	  grep -h '^rst_sync: ' $(BUILD)/run_verilator.log | sed 's/^rst_sync:/verilator:/'; \
	fi; \
	echo "rst_sync: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

clean:
	rm -rf $(BUILD)
