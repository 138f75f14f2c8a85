# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
foreach name {KZ_DB KZ_LIBERTY KZ_SDC KZ_REPORTS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "sta: $name is not set"
    exit 1
  }
}
set reports $::env(KZ_REPORTS)
file mkdir $reports
set start_time [clock seconds]

proc step {name} {
  puts [format "timing: %-28s %5d s" $name [expr {[clock seconds] - $::start_time}]]
}

# The SDC lists its unmatched lookups here instead of stopping, so that the
# summary below can name them
set sdc_list_unmatched 1

if {[catch {
  read_liberty $::env(KZ_LIBERTY)
  read_db $::env(KZ_DB)
  read_sdc $::env(KZ_SDC)
} message]} {
  puts "sta: $message"
  exit 1
}

# Reset nets are unbuffered before placement, so recovery and removal are not
# checked here and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Pins of a path in forward order from the launching clock pin or input port,
# so that clock network pins in front of it are not counted
proc data_pins {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  set start 0
  for {set index 0} {$index < [llength $pins]} {incr index} {
    if {[get_property [lindex $pins $index] is_register_clock]} {
      set start $index
    }
  }
  return [lrange $pins $start end]
}

# Gates between launch and capture, buffers included
proc logic_levels {pins} {
  set levels 0
  foreach pin [lrange $pins 2 end] {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return $levels
}

# Register or port name without the pin and the synthesis suffix
proc owner {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]+$} $name {} name
  regsub {\$.*$} $name {} name
  return $name
}

proc slack_ns {path_end} {
  return [expr {[$path_end slack] * 1e9}]
}

# A search frees the path ends of the one before, so every value is taken
# from a path end before the next search starts.
proc worst_between {from to} {
  set path_ends [find_timing_paths -path_delay max -from $from -to $to \
                     -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    return "none"
  }
  return [format "%.3f" [slack_ns [lindex $path_ends 0]]]
}

# -----------------------------------------------------------------------------
# Netlist as synthesized
# -----------------------------------------------------------------------------
step "netlist read"
set cell_count   [llength [get_cells *]]
set buffer_count [llength [get_cells -filter "ref_name =~ sg13g2_buf_*" *]]
set flop_count   [llength [all_registers -cells -edge_triggered]]
set latch_count  [llength [all_registers -cells -level_sensitive]]
set raw_wns      [sta::worst_slack_cmd max]

sta::redirect_file_begin $reports/check_setup.rpt
check_setup -verbose
sta::redirect_file_end

# -----------------------------------------------------------------------------
# Fanout buffering
# -----------------------------------------------------------------------------
# ABC leaves register outputs with over a thousand loads unbuffered, which
# costs tens of ns at the slow corner. The layout flow buffers them after
# placement, so the same gain buffering is applied here without wires, and the
# slack below is the one the RTL is judged by.
step "figures as synthesized"
repair_design -pre_placement
set repaired_cell_count [llength [get_cells *]]

# -----------------------------------------------------------------------------
# Setup timing
# -----------------------------------------------------------------------------
step "fanout buffering"
set setup_wns [sta::worst_slack_cmd max]
set setup_tns [sta::total_negative_slack_cmd max]

set table [open $reports/failing_paths.txt w]
puts $table [format "%-9s  %-6s  %-50s  %s" slack_ns levels startpoint endpoint]
set failing_count 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 \
                      -endpoint_path_count 1 -slack_max 0.0] {
  set pins [data_pins $path_end]
  puts $table [format "%-9.3f  %-6d  %-50s  %s" [slack_ns $path_end] \
                   [logic_levels $pins] [owner [lindex $pins 0]] [owner [lindex $pins end]]]
  incr failing_count
}
close $table

step "failing paths"
set clk_wns [worst_between [all_registers -clock clk_i] [all_registers -clock clk_i]]
set wrck_wns [worst_between [get_clocks wrck_i] [get_clocks wrck_i]]
set feedthrough_wns [worst_between [all_inputs -no_clocks] [all_outputs]]
# The WBR clocks derived from wrck_i belong to the WRCK side
set clk_side  {}
set wrck_side {}
foreach clock [all_clocks] {
  if {[string match "*wrck*" [get_name $clock]]} {
    lappend wrck_side $clock
  } else {
    lappend clk_side $clock
  }
}

set clk_to_wrck_wns [worst_between $clk_side $wrck_side]
set wrck_to_clk_wns [worst_between $wrck_side $clk_side]

step "worst slack per group"
# Worst path into the registers of each unit, slots taken together. A unit
# kept as a module of its own ends its path at the first slash.
set units {}
foreach cell [all_registers -cells -edge_triggered] {
  set name  [get_full_name $cell]
  set slash [string first "/" $name]
  if {$slash >= 0} {
    set unit [string range $name 0 [expr {$slash - 1}]]
  } else {
    set unit [lindex [split $name "."] 0]
  }
  regsub -all {\[[0-9]+\]} $unit {} unit
  regsub {\.u_slot} $unit {} unit
  dict lappend units $unit $cell
}
set table [open $reports/unit_slack.txt w]
puts $table [format "%-24s  %-6s  %-9s  %-6s  %s" unit flops slack_ns levels startpoint]
foreach unit [lsort [dict keys $units]] {
  set cells [dict get $units $unit]
  set path_ends [find_timing_paths -path_delay max -to $cells \
                     -group_path_count 1 -endpoint_path_count 1]
  if {[llength $path_ends] == 0} {
    puts $table [format "%-24s  %-6d  %-9s" $unit [llength $cells] none]
    continue
  }
  set pins [data_pins [lindex $path_ends 0]]
  puts $table [format "%-24s  %-6d  %-9.3f  %-6d  %s" $unit [llength $cells] \
                   [slack_ns [lindex $path_ends 0]] [logic_levels $pins] \
                   [owner [lindex $pins 0]]]
}
close $table

step "worst slack per unit"
# Every path between the two sides must carry an exception of the SDC,
# because the clock relation between asynchronous clocks means nothing
set crossing_count 0
set uncovered {}
foreach {source target} [list $clk_side $wrck_side $wrck_side $clk_side] {
  foreach path_end [find_timing_paths -path_delay max -from $source \
                        -to $target -group_path_count 100000 \
                        -endpoint_path_count 1] {
    incr crossing_count
    if {![$path_end is_path_delay]} {
      set pins [data_pins $path_end]
      lappend uncovered "[owner [lindex $pins 0]] -> [owner [lindex $pins end]]"
    }
  }
}

step "crossing check"

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
sta::redirect_file_begin $reports/setup_paths.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout slew cap} -digits 3
report_checks -path_delay max -from [all_registers -clock clk_i] \
    -to [all_registers -clock clk_i] -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout slew cap} -digits 3
sta::redirect_file_end

sta::redirect_file_begin $reports/crossings.rpt
report_checks -path_delay max -from $clk_side -to $wrck_side \
    -group_path_count 10 -digits 3
report_checks -path_delay max -from $wrck_side -to $clk_side \
    -group_path_count 10 -digits 3
report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
    -group_path_count 4 -digits 3
sta::redirect_file_end

step "reports"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $reports/summary.txt w]
puts $summary [format "%-28s %s"   corner [file rootname [file tail $::env(KZ_LIBERTY)]]]
puts $summary [format "%-28s %d"   cells                      $cell_count]
puts $summary [format "%-28s %d"   buffers                    $buffer_count]
puts $summary [format "%-28s %d"   flops                      $flop_count]
puts $summary [format "%-28s %d"   latches                    $latch_count]
puts $summary [format "%-28s %.3f" setup_wns_unbuffered_ns    [expr {$raw_wns * 1e9}]]
puts $summary [format "%-28s %d"   cells_after_buffering      $repaired_cell_count]
puts $summary [format "%-28s %.3f" setup_wns_ns               [expr {$setup_wns * 1e9}]]
puts $summary [format "%-28s %.3f" setup_tns_ns               [expr {$setup_tns * 1e9}]]
puts $summary [format "%-28s %s"   setup_wns_clk_i_ns         $clk_wns]
puts $summary [format "%-28s %s"   setup_wns_wrck_i_ns        $wrck_wns]
puts $summary [format "%-28s %s"   setup_wns_feedthrough_ns   $feedthrough_wns]
puts $summary [format "%-28s %s"   setup_wns_clk_to_wrck_ns   $clk_to_wrck_wns]
puts $summary [format "%-28s %s"   setup_wns_wrck_to_clk_ns   $wrck_to_clk_wns]
puts $summary [format "%-28s %d"   failing_endpoints          $failing_count]
puts $summary [format "%-28s %d"   crossing_endpoints         $crossing_count]
puts $summary [format "%-28s %d"   crossings_without_exception [llength $uncovered]]
puts $summary [format "%-28s %d"   sdc_unmatched              [llength $sdc_unmatched]]
close $summary

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
set status 0
foreach label $sdc_unmatched {
  puts "sta: SDC constraint \"$label\" matches nothing"
  set status 2
}
foreach crossing $uncovered {
  puts "sta: crossing without exception: $crossing"
  set status 2
}
exit $status
