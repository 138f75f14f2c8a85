# =============================================================================
# elab.ys : elaboration check of the shipped build
# =============================================================================

# -----------------------------------------------------------------------------
# Read and flatten
# -----------------------------------------------------------------------------
read_slang -f rtl/kz_top.f --top kz_top
hierarchy -check -top kz_top
proc
flatten
opt_clean

# -----------------------------------------------------------------------------
# Structural checks
# -----------------------------------------------------------------------------
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

# read_slang ties a net without a driver to x instead of leaving it open, so
# check cannot see it. The Makefile writes the netlist into its build folder
# and rejects any wire connected to an x constant.
