# =============================================================================
# unit.mk : coverage flags for the unit testbench builds
# =============================================================================

# Read after a unit Makefile (make -f Makefile -f unit.mk), so it appends to
# the VFLAGS that the unit Makefile has set.
VFLAGS += --coverage-line --coverage-user $(ROOT)/dv/cov/kz_cov.vlt

# The mutant rows on a unit bench rebuild this build from the compiler cache.
# The DFG optimizer numbers its temporaries across the whole model, so a fault
# would rename them in the class header and every file would miss the cache.
VFLAGS += -fno-dfg

# Coverage puts every point of a bench into one configure function, which
# gcc at -O1 took half an hour over on the slot bench, and every fault then
# missed the cache, because the files were compiled in groups. The files are
# compiled one by one, and the slow code, which runs once at start-up, is
# compiled without optimization, as in the top-level testbench.
VFLAGS := $(subst -CFLAGS -O1,-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1,$(VFLAGS))
VFLAGS += --output-groups 0 --output-split-cfuncs 5000

# The runtime objects (verilated.o, verilated_timing.o, verilated_cov.o and
# the rest) are compiled at -O1 in every bench, so that a run from an empty
# compiler cache compiles them once and every other bench takes them from it.
VFLAGS += -MAKEFLAGS OPT_GLOBAL=-O1

ifeq ($(COVERAGE_TOGGLE),1)
VFLAGS += --coverage-toggle
endif

# Every bench runs its binary through SIM, which may run several times, once
# per clock ratio. Each run writes a data file of its own into the build
# folder. Without SIM the binary would write coverage.dat into the source
# folder, so such a bench is stopped here.
ifndef SIM
$(error unit.mk: the bench Makefile sets no SIM)
endif
$(shell mkdir -p $(BUILD)/coverage)
SIM := $(SIM) +verilator+coverage+file+$$(mktemp --suffix=.dat $(BUILD)/coverage/run_XXXXXX)
