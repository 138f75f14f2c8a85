# =============================================================================
# Makefile : lint, elaboration, tests and mutants
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP      := kz_top
FILELIST := rtl/kz_top.f
WAIVERS  := rtl/lint/kz_top.vlt
BUILD    := build

.PHONY: lint elab test mutants bira-rate filelist-check clean

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: filelist-check
	verilator --lint-only -Wall --quiet $(WAIVERS) -f $(FILELIST) --top-module $(TOP)
	slang -Werror --quiet -f $(FILELIST) --top $(TOP)
	@echo "lint: clean"

# Every .sv under rtl/ must be listed, and every listed file must exist.
filelist-check:
	@listed=$$(sed -e 's#//.*##' $(FILELIST) | awk '/\.sv$$/ {print $$1}' | sort); \
	found=$$(find rtl -name '*.sv' | sort); \
	missing=$$(comm -13 <(echo "$$listed") <(echo "$$found")); \
	absent=$$(comm -23 <(echo "$$listed") <(echo "$$found")); \
	for file in $$missing; do echo "filelist: $$file is not in $(FILELIST)"; done; \
	for file in $$absent; do echo "filelist: $$file is listed but does not exist"; done; \
	test -z "$$missing$$absent"

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: filelist-check
	@mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/$(TOP).il
	yosys -q -l $(BUILD)/elab/yosys.log -p 'script syn/elab.ys; write_rtlil $(BUILD)/elab/$(TOP).il'
	@test -s $(BUILD)/elab/$(TOP).il || { echo "elab: no netlist written"; exit 1; }
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab/$(TOP).il; then \
	  echo "elab: nets above are undriven or tied to x"; exit 1; \
	fi
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	BUILD=$(BUILD) dv/run_tests.sh

# The analyzer unit testbench prints the repair rate of every spare pair
bira-rate:
	$(MAKE) -C dv/unit/bira BUILD=$(abspath $(BUILD))/unit/bira

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/run.py

clean:
	rm -rf $(BUILD)
