# =============================================================================
# unit.mk : coverage flags for the unit testbench builds
# =============================================================================

# Read after a unit Makefile (make -f Makefile -f unit.mk), so it appends to
# the VFLAGS that the unit Makefile has set.
VFLAGS += --coverage-line --coverage-user $(ROOT)/dv/cov/kz_cov.vlt
ifeq ($(COVERAGE_TOGGLE),1)
VFLAGS += --coverage-toggle
endif

# A bench run through SIM may run several times, once per clock ratio, so
# every run writes a data file of its own. Benches that name their binary
# directly write coverage.dat into the folder they run in.
ifdef SIM
$(shell mkdir -p $(BUILD)/coverage)
SIM := $(SIM) +verilator+coverage+file+$$(mktemp --suffix=.dat $(BUILD)/coverage/run_XXXXXX)
endif
