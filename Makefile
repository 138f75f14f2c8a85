# =============================================================================
# Makefile : lint, elaboration, tests, mutants, proofs and synthesis
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP      := kz_top
FILELIST := rtl/kz_top.f
WAIVERS  := rtl/lint/kz_top.vlt
BUILD    := build

.PHONY: lint rom-table-check format format-check format-tool elab test coverage coverage-report coverage-toggle \
        mutants formal formal-words synth pnr pnr-units gls bira-rates \
        filelist-check clean

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: filelist-check format-check rom-table-check
	verilator --lint-only -Wall --quiet $(WAIVERS) -f $(FILELIST) --top-module $(TOP)
	slang -Werror --quiet -f $(FILELIST) --top $(TOP)
	verilator --lint-only -Wall --quiet $(WAIVERS) -f $(FILELIST) --top-module kz_top_pnr
	slang -Werror --quiet -f $(FILELIST) --top kz_top_pnr
	@echo "lint: clean"

# The generated table of expected ROM signatures must match its images.
rom-table-check:
	python3 rtl/pkg/kz_rom_signature.py --package | diff - rtl/pkg/kz_rom_pkg.sv || \
	  { echo "lint: rtl/pkg/kz_rom_pkg.sv differs from kz_rom_signature.py --package"; exit 1; }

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
# Source format
# -----------------------------------------------------------------------------
VERIBLE_FORMAT := verible-verilog-format
FORMAT_FLAGS   := rtl/lint/verible.flags
FORMAT_FILES    = $(shell find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \) | LC_ALL=C sort)
FORMAT          = $(VERIBLE_FORMAT) --flagfile=$(FORMAT_FLAGS) --failsafe_success=false --inplace

# Verible exits 0 on a file it cannot parse unless failsafe_success is off.
# The second pass of make format checks that the result is stable.
format: format-tool
	@$(FORMAT) $(FORMAT_FILES)
	@$(FORMAT) --verify $(FORMAT_FILES) || \
	  { echo "format: a second pass would change the files above"; exit 1; }
	@echo "format: $(words $(FORMAT_FILES)) files formatted with $(FORMAT_FLAGS)"

format-check: format-tool
	@$(FORMAT) --verify $(FORMAT_FILES) || \
	  { echo "format: the files above differ from $(FORMAT_FLAGS), run make format"; exit 1; }
	@echo "format: $(words $(FORMAT_FILES)) files match $(FORMAT_FLAGS)"

format-tool:
	@command -v $(VERIBLE_FORMAT) >/dev/null || \
	  { echo "format: $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@test -s $(FORMAT_FLAGS) || { echo "format: $(FORMAT_FLAGS) is missing"; exit 1; }
	@test -n "$(FORMAT_FILES)" || { echo "format: no .sv or .svh file under rtl or dv"; exit 1; }

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab: filelist-check
	@mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/$(TOP).il
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys -p "write_rtlil $(BUILD)/elab/$(TOP).il"
	@test -s $(BUILD)/elab/$(TOP).il || { echo "elab: no netlist written"; exit 1; }
	@if grep -nE "^  connect .*[0-9]+'[01xz]*x" $(BUILD)/elab/$(TOP).il; then \
	  echo "elab: nets above are undriven or tied to x"; exit 1; \
	fi
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	BUILD=$(BUILD) COVERAGE=1 dv/run_tests.sh

# -----------------------------------------------------------------------------
# Analyzer repair rates at the geometry of memory 3
# -----------------------------------------------------------------------------
.PHONY: bira-rates

bira-rates:
	$(MAKE) -C dv/unit/bira rates BUILD=$(abspath $(BUILD))/bira_rates

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# make test leaves the line and user coverage of every entry in
# $(BUILD)/coverage, and coverage-report merges and gates what it finds there.
# The table is printed even when a test fails, and either failure fails the
# target.
coverage:
	@status=0; \
	$(MAKE) --no-print-directory test BUILD=$(BUILD) || status=$$?; \
	python3 dv/cov/report.py $(BUILD) || status=1; \
	exit $$status

coverage-report:
	python3 dv/cov/report.py $(BUILD)

# Toggle coverage in a build of its own, reported and not gated. The
# instrumented top-level testbench takes well over half an hour to build.
coverage-toggle:
	@status=0; \
	BUILD=$(BUILD)/toggle COVERAGE=1 COVERAGE_TOGGLE=1 dv/run_tests.sh || status=$$?; \
	python3 dv/cov/report.py --toggle $(BUILD)/toggle || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	python3 dv/mutants/run.py --build $(BUILD) $(IDS)

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------
formal:
	python3 dv/formal/run.py --build $(BUILD)

# The word checks of the wrapper reset proof, outside CI for their run time
formal-words:
	python3 dv/formal/run.py --build $(BUILD) --slow

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# -----------------------------------------------------------------------------
SYNTH_BUILD   = $(abspath $(BUILD))/synth
SYNTH_RESULTS = $(SYNTH_BUILD)/results/ihp-sg13g2/$(TOP)/base
SLOW_LIBERTY  = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib
FAST_LIBERTY  = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
NUM_CORES    ?= 2

# The flow leaves thousands of files behind, so it runs in a folder outside
# the repository and starts from an empty one every time.
synth: filelist-check
	@test -n "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@case "$(SYNTH_BUILD)/" in "$(CURDIR)/"*) \
	  echo "synth: set BUILD to a folder outside the repository"; exit 1;; esac
	rm -rf $(SYNTH_BUILD)
	@mkdir -p $(SYNTH_BUILD)
	@date +%s > $(SYNTH_BUILD)/start_time
	@echo "synth: ORFS synthesis of $(TOP) in $(SYNTH_BUILD)"
	@MAKEFLAGS= make -C $(SYNTH_BUILD) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(NUM_CORES) synth \
	  > $(SYNTH_BUILD)/flow.log 2>&1 || \
	  { tail -n 30 $(SYNTH_BUILD)/flow.log; echo "synth: flow failed"; exit 1; }
	@echo "synth: timing at the slow corner"
	@status=0; \
	KZ_DB=$(SYNTH_RESULTS)/1_synth.odb KZ_LIBERTY=$(SLOW_LIBERTY) \
	KZ_SDC=$(CURDIR)/syn/kz_top.sdc KZ_REPORTS=$(SYNTH_BUILD)/timing \
	  openroad -no_splash -exit syn/sta.tcl > $(SYNTH_BUILD)/sta.log 2>&1 || status=$$?; \
	grep -E "^(sta|Error)" $(SYNTH_BUILD)/sta.log || true; \
	test -s $(SYNTH_BUILD)/timing/summary.txt || { echo "synth: no timing summary"; exit 1; }; \
	cp $(SYNTH_BUILD)/timing/summary.txt $(SYNTH_BUILD)/summary.txt; \
	printf "%-28s %d\n" run_time_s $$(( $$(date +%s) - $$(cat $(SYNTH_BUILD)/start_time) )) \
	  >> $(SYNTH_BUILD)/summary.txt; \
	cat $(SYNTH_BUILD)/summary.txt; \
	for key in cells flops setup_wns_ns; do \
	  grep -Eq "^$$key +-?[0-9]" $(SYNTH_BUILD)/summary.txt || \
	    { echo "synth: $$key is missing from the reports"; exit 1; }; \
	done; \
	python3 syn/unit_cells.py $(SYNTH_RESULTS)/1_2_yosys.v > $(SYNTH_BUILD)/units.txt || \
	  { cat $(SYNTH_BUILD)/units.txt; echo "synth: no cell count per unit"; exit 1; }; \
	cat $(SYNTH_BUILD)/units.txt; \
	test $$status -eq 0 || { echo "synth: timing script failed ($$status)"; exit 1; }; \
	awk '$$1 == "setup_wns_ns" && $$2 < 0 { exit 1 }' $(SYNTH_BUILD)/summary.txt || \
	  { echo "synth: paths fail 80 MHz, see $(SYNTH_BUILD)/timing/failing_paths.txt"; exit 1; }
	@echo "synth: clean"

# -----------------------------------------------------------------------------
# Layout of the reduced cluster or of one unit
# -----------------------------------------------------------------------------
KZ_UNIT    ?=
PNR_DESIGN  = $(if $(KZ_UNIT),$(KZ_UNIT),$(TOP))
PNR_BUILD   = $(abspath $(BUILD))/pnr$(if $(KZ_UNIT),_$(KZ_UNIT))
PNR_RESULTS = $(PNR_BUILD)/results/ihp-sg13g2/$(PNR_DESIGN)/base
PNR_SELECT  = $(if $(KZ_UNIT),KZ_UNIT=$(KZ_UNIT),KZ_CLUSTER=pnr KZ_UNIT=)
PNR_CORES  ?= $(shell nproc)

# The default cluster is too large to route here, so the layout takes
# KZ_PNR_CFG through the same config.mk and SDC and runs from synthesis to
# the final report after detailed routing. KZ_UNIT lays out one unit of the
# default cluster instead, in a folder of its own, so units can run side by
# side with PNR_CORES shared out between them.
pnr: filelist-check
	@test -n "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@case "$(PNR_BUILD)/" in "$(CURDIR)/"*) \
	  echo "pnr: set BUILD to a folder outside the repository"; exit 1;; esac
	rm -rf $(PNR_BUILD)
	@mkdir -p $(PNR_BUILD)
	@date +%s > $(PNR_BUILD)/start_time
	@echo "pnr: ORFS layout of $(PNR_DESIGN) ($(PNR_SELECT)) in $(PNR_BUILD)"
	@MAKEFLAGS= make -C $(PNR_BUILD) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk $(PNR_SELECT) NUM_CORES=$(PNR_CORES) \
	  route logs/ihp-sg13g2/$(PNR_DESIGN)/base/6_report.log \
	  results/ihp-sg13g2/$(PNR_DESIGN)/base/6_final.sdc > $(PNR_BUILD)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_BUILD)/flow.log; echo "pnr: flow failed"; exit 1; }
	@printf "%-28s %d\n" run_time_s $$(( $$(date +%s) - $$(cat $(PNR_BUILD)/start_time) )) \
	  > $(PNR_BUILD)/run_time.txt
	KZ_RESULTS=$(PNR_RESULTS) KZ_LOGS=$(PNR_BUILD)/logs/ihp-sg13g2/$(PNR_DESIGN)/base \
	KZ_SUMMARY=$(PNR_BUILD)/summary.txt \
	KZ_SLOW_LIBERTY=$(SLOW_LIBERTY) KZ_FAST_LIBERTY=$(FAST_LIBERTY) \
	  openroad -no_splash -exit syn/pnr_report.tcl
	@cat $(PNR_BUILD)/run_time.txt >> $(PNR_BUILD)/summary.txt
	@echo "pnr: clean"

# Every unit of syn/config.mk, each by make pnr. make -j4 pnr-units
# PNR_CORES=2 runs four at a time, and -k goes on past a failed unit.
PNR_UNITS ?= $(shell sed -n 's/^KZ_UNITS *:= *//p' syn/config.mk)

pnr-units: $(addprefix pnr-unit-,$(PNR_UNITS))

pnr-unit-%:
	@$(MAKE) --no-print-directory pnr KZ_UNIT=$*

# -----------------------------------------------------------------------------
# Gate-level simulation of the reduced cluster
# -----------------------------------------------------------------------------
GLS_BUILD    = $(abspath $(BUILD))/gls
GLS_NETLIST ?= $(firstword $(wildcard $(PNR_RESULTS)/6_final.v $(PNR_RESULTS)/1_2_yosys.v))
TYP_LIBERTY  = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib
CELL_MODELS  = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# Takes the routed netlist of make pnr, or its synthesized netlist while the
# layout is still running. The reset check runs in Icarus, which starts every
# flop unknown, and the tests in Verilator. Both drive the ports of kz_top,
# so a unit netlist cannot be simulated here.
gls:
	@test -z "$(KZ_UNIT)" || { echo "gls: the tests need the whole instance, not $(KZ_UNIT)"; exit 1; }
	@test -n "$(GLS_NETLIST)" || { echo "gls: no netlist, run make pnr with this BUILD first"; exit 1; }
	@test -n "$${PDK_ROOT:-}" || { echo "gls: PDK_ROOT is not set"; exit 1; }
	rm -rf $(GLS_BUILD)
	@mkdir -p $(GLS_BUILD)/reset
	@echo "gls: reset check of $(GLS_NETLIST)"
	python3 dv/gls/ports.py $(GLS_NETLIST) $(GLS_BUILD)/reset/kz_reset_ports.svh
	iverilog -g2012 -gno-specify -o $(GLS_BUILD)/reset/reset.vvp -I $(GLS_BUILD)/reset \
	  $(CELL_MODELS)/sg13g2_udp.v $(CELL_MODELS)/sg13g2_stdcell.v $(GLS_NETLIST) \
	  dv/gls/kz_reset_tb.sv > $(GLS_BUILD)/reset/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GLS_BUILD)/reset/build.log | head -n 20; echo "gls: reset check did not build"; exit 1; }
	@vvp -n $(GLS_BUILD)/reset/reset.vvp > $(GLS_BUILD)/reset/sim.log 2>&1 || true
	@grep -E "ERROR|released" $(GLS_BUILD)/reset/sim.log | head -n 20 || true
	@grep -q "TEST PASSED" $(GLS_BUILD)/reset/sim.log || { echo "gls: reset check failed"; exit 1; }
	@echo "gls: reset check passed"
	NETLIST=$(GLS_NETLIST) LIBERTY=$(TYP_LIBERTY) GLS_BUILD=$(GLS_BUILD)/tests dv/gls/run_gls.sh

clean:
	rm -rf $(BUILD)
