# =============================================================================
# kz_io_pairs.tcl : feedthrough pins placed side by side
# =============================================================================

# Each functional feedthrough (system request to memory request, memory read
# data to system read data) must fit its max-delay budget. The pin placer
# left pairs far apart on the die edge, and one pair of run F missed setup
# through the long wire and a hold delay cell on its input. Each output bit is
# grouped with the one input bit of the opposite side that reaches it, so
# the two pins sit next to each other.
set pair_outputs {sys_rdata_o sys_port_rdata_o mem_req_o mem_port_req_o}
set pair_inputs  {mem_rdata_i mem_port_rdata_i sys_req_i sys_port_req_i}

proc port_bus {name} {
  return [regsub {\[.*$} $name {}]
}

set block [ord::get_db_block]

# Input bits of the feedthrough buses
set input_bits [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getIoType] eq "INPUT" && [port_bus $name] in $pair_inputs} {
    dict set input_bits $name 1
  }
}

# Pairs
set pair_count 0
set shared_count 0
set used_inputs [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getIoType] ne "OUTPUT" || [port_bus $name] ni $pair_outputs} {
    continue
  }
  set sources {}
  foreach pin [get_fanin -to [get_ports $name] -flat -startpoints_only] {
    set source [get_full_name $pin]
    if {[dict exists $input_bits $source]} {
      lappend sources $source
    }
  }
  if {[llength $sources] != 1} {
    continue
  }
  set source [lindex $sources 0]
  if {[dict exists $used_inputs $source]} {
    incr shared_count
    continue
  }
  dict set used_inputs $source 1
  set_io_pin_constraint -group -order -pin_names [list $source $name]
  incr pair_count
}

puts "io pairs: $pair_count feedthrough pin pairs grouped, $shared_count outputs share an input"
if {$pair_count == 0} {
  error "io pairs: no feedthrough pin pair found"
}
