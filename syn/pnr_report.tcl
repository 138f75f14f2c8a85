# =============================================================================
# pnr_report.tcl : routed layout figures and their verdict
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
foreach name {KZ_RESULTS KZ_LOGS KZ_SUMMARY KZ_SLOW_LIBERTY KZ_FAST_LIBERTY} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "pnr: $name is not set"
    exit 1
  }
}
set results $::env(KZ_RESULTS)
set logs    $::env(KZ_LOGS)

set missing {}
set figures {}
set clocks  {clk_i}

proc figure {name value} {
  lappend ::figures $name $value
}

# A slack is judged before rounding, so that -0.0004 ns is not read as 0
set negative {}

proc slack_figure {name value} {
  figure $name [format "%.3f" $value]
  if {$value < 0} {
    lappend ::negative "$name ([format %.4f $value])"
  }
}

proc read_text {path} {
  if {![file readable $path]} {
    lappend ::missing $path
    return ""
  }
  set file [open $path r]
  set text [read $file]
  close $file
  return $text
}

# -----------------------------------------------------------------------------
# Router figures
# -----------------------------------------------------------------------------
# The detailed router prints its violation count after every pass, and the
# last one is the count left in the layout.
set route_log [read_text $logs/5_2_route.log]
set drc_counts [regexp -all -inline {Number of violations = ([0-9]+)} $route_log]
if {[llength $drc_counts] > 0} {
  figure route_drc_violations [lindex $drc_counts end]
  set pass_counts {}
  foreach {match count} $drc_counts {
    lappend pass_counts $count
  }
  figure route_drc_by_pass [join $pass_counts ,]
} elseif {$route_log ne ""} {
  lappend missing "violation count in $logs/5_2_route.log"
}

# The last antenna check of the route step prints the final counts. Its
# report file drt_antennas.log stays empty when nothing is found.
set net_counts [regexp -all -inline {Found ([0-9]+) net violations} $route_log]
set pin_counts [regexp -all -inline {Found ([0-9]+) pin violations} $route_log]
if {[llength $net_counts] > 0 && [llength $pin_counts] > 0} {
  figure antenna_net_violations [lindex $net_counts end]
  figure antenna_pin_violations [lindex $pin_counts end]
} elseif {$route_log ne ""} {
  lappend missing "antenna counts in $logs/5_2_route.log"
}

# -----------------------------------------------------------------------------
# Stage times
# -----------------------------------------------------------------------------
# Every step log of the flow ends with its wall time and peak memory, which
# plan the next run.
foreach path [lsort [glob -nocomplain $logs/*.log]] {
  set text [read_text $path]
  if {[regexp {Elapsed time: (?:([0-9]+):)?([0-9]+):([0-9.]+)\[h:\]min:sec.*Peak memory: ([0-9]+)KB} \
           $text -> hours minutes seconds peak_kb]} {
    # Two-digit fields such as 08 would read as octal in expr
    set hours   [expr {$hours eq "" ? 0 : [scan $hours %d]}]
    set minutes [scan $minutes %d]
    set seconds [scan $seconds %f]
    set stage [file rootname [file tail $path]]
    set wall [expr {round(3600 * $hours + 60 * $minutes + $seconds)}]
    figure stage_${stage} [format "%d s, %d MB" $wall [expr {$peak_kb / 1024}]]
  }
}

# -----------------------------------------------------------------------------
# Routed design
# -----------------------------------------------------------------------------
foreach path [list $results/6_final.odb $results/6_final.sdc $results/6_final.spef] {
  if {![file readable $path]} {
    lappend missing $path
  }
}

if {[llength $missing] == 0} {
  if {[catch {
    define_corners slow fast
    read_liberty -corner slow $::env(KZ_SLOW_LIBERTY)
    read_liberty -corner fast $::env(KZ_FAST_LIBERTY)
    read_db $results/6_final.odb
    read_sdc $results/6_final.sdc
    read_spef $results/6_final.spef
    set_propagated_clock [all_clocks]
  } message]} {
    puts "pnr: $message"
    exit 1
  }

  # Timing per corner
  foreach corner {slow fast} {
    slack_figure setup_wns_${corner}_ns [worst_slack -corner $corner -max]
    figure setup_tns_${corner}_ns [format "%.3f" [total_negative_slack -corner $corner -max]]
    slack_figure hold_wns_${corner}_ns [worst_slack -corner $corner -min]
    figure hold_tns_${corner}_ns  [format "%.3f" [total_negative_slack -corner $corner -min]]
  }
  # Worst slack per clock, named after the capture clock of the path group. A
  # unit laid out alone may have clk_i only.
  set clocks {}
  foreach clock [all_clocks] {
    lappend clocks [get_name $clock]
  }
  if {[lsearch -exact $clocks clk_i] < 0} {
    lappend missing "clock clk_i in $results/6_final.sdc"
  }
  foreach corner {slow fast} {
    foreach clock $clocks {
      foreach {kind delay} {setup max hold min} {
        set paths [find_timing_paths -corner $corner -path_delay $delay \
                       -path_group $clock -group_path_count 1]
        if {[llength $paths] > 0} {
          slack_figure ${kind}_wns_${corner}_${clock}_ns \
              [get_property [lindex $paths 0] slack]
        }
      }
    }
  }
  figure clock_skew_setup_ns [format "%.3f" [expr {abs([worst_clock_skew -setup])}]]
  figure clock_skew_hold_ns  [format "%.3f" [expr {abs([worst_clock_skew -hold])}]]

  # Area and cells
  set block [ord::get_db_block]
  set core  [$block getCoreArea]
  set micron [expr {double([$block getDbUnitsPerMicron])}]
  figure core_width_um  [format "%.1f" [expr {[$core dx] / $micron}]]
  figure core_height_um [format "%.1f" [expr {[$core dy] / $micron}]]
  figure core_area_um2  [format "%.0f" [expr {double([$core dx]) * [$core dy] / $micron / $micron}]]
  figure utilization_pct [format "%.1f" [expr {[rsz::utilization] * 100}]]

  # Fill, decap and tap cells are physical only and not counted
  set cell_count   0
  set buffer_count 0
  set flop_count   0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set name   [$master getName]
    if {[$master isFiller] || [string match {*fill*} $name] || [string match {*decap*} $name]
        || [string match {*tap*} $name] || [string match {*antenna*} $name]} {
      continue
    }
    incr cell_count
    if {[string match {sg13g2_buf_*} $name] || [string match {sg13g2_dlygate*} $name]} {
      incr buffer_count
    }
    if {[$master isSequential]} {
      incr flop_count
    }
  }
  figure cells   $cell_count
  figure buffers $buffer_count
  figure flops   $flop_count

  sta::redirect_file_begin [file dirname $::env(KZ_SUMMARY)]/routed_paths.rpt
  foreach corner {slow fast} {
    report_checks -corner $corner -path_delay max -group_path_count 5 -digits 3
    report_checks -corner $corner -path_delay min -group_path_count 5 -digits 3
  }
  report_clock_skew -setup
  report_clock_skew -hold
  sta::redirect_file_end
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $::env(KZ_SUMMARY) w]
foreach {name value} $figures {
  puts $summary [format "%-28s %s" $name $value]
  puts [format "%-28s %s" $name $value]
}
close $summary

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
set status 0
foreach item $missing {
  puts "pnr: missing $item"
  set status 1
}

set required {route_drc_violations antenna_net_violations antenna_pin_violations
  setup_wns_slow_ns setup_wns_fast_ns hold_wns_slow_ns hold_wns_fast_ns
  setup_tns_slow_ns setup_tns_fast_ns hold_tns_slow_ns hold_tns_fast_ns
  clock_skew_setup_ns clock_skew_hold_ns core_area_um2 utilization_pct cells}
foreach corner {slow fast} {
  foreach clock $clocks {
    lappend required setup_wns_${corner}_${clock}_ns hold_wns_${corner}_${clock}_ns
  }
}
foreach name $required {
  if {![dict exists $figures $name]} {
    puts "pnr: $name is missing from the reports"
    set status 1
  }
}

foreach item $negative {
  puts "pnr: $item is negative"
  set status 1
}

foreach {name value} $figures {
  if {[string match {*violations} $name] && $value != 0} {
    puts "pnr: $name is $value"
    set status 1
  }
}

exit $status
