# =============================================================================
# netlist.tcl : Liberty-modelled flat netlist for Verilator
# =============================================================================

yosys -import

foreach name {KZ_LIBERTY KZ_NETLIST KZ_OUTPUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "gls: $name is not set"
    exit 1
  }
}

# -----------------------------------------------------------------------------
# Cells and netlist
# -----------------------------------------------------------------------------
# Cells without a function (fill, decap, antenna diodes) come in as empty
# modules. Every other cell is built from its Liberty function, so the model
# matches the cells the layout timed.
read_liberty -ignore_miss_func $::env(KZ_LIBERTY)
read_verilog $::env(KZ_NETLIST)
hierarchy -check -top kz_top_pnr

# -----------------------------------------------------------------------------
# Flatten and rename
# -----------------------------------------------------------------------------
# Synthesis marks the units it kept, and flatten would keep them again.
setattr -mod -unset keep_hierarchy
flatten
opt_clean

# The testbench instantiates kz_top with its cluster parameter and full
# ports, so the netlist of kz_top_pnr is renamed and sits behind a kz_top
# shell. The Yosys rename is called by name, because Tcl has a rename command
# of its own.
yosys rename kz_top_pnr kz_top_netlist
write_verilog -noattr $::env(KZ_OUTPUT)
