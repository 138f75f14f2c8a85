# =============================================================================
# config.mk : ORFS design configuration for kz_top
# =============================================================================

SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME     = kz_top
export DESIGN_NICKNAME = kz_top
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES       = $(addprefix $(REPO_DIR)/,$(shell sed -e 's\#//.*\#\#' $(REPO_DIR)/rtl/kz_top.f | awk '/\.sv$$/ {print $$1}'))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/common
export SDC_FILE            = $(SYN_DIR)/kz_top.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS           ?= -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
