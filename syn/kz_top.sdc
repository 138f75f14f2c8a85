# =============================================================================
# kz_top.sdc : timing constraints of the Konstanz-MBIST block
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set clk_period  12.5
set wrck_period 50.0

# -----------------------------------------------------------------------------
# Unit
# -----------------------------------------------------------------------------
# The same constraints time the whole instance (kz_top, or the layout top
# kz_top_pnr) and each unit of kz_top laid out on its own (KZ_UNIT in
# syn/config.mk). The unit is told by the top module and is empty for the
# whole instance.
set top  [current_design]
set unit [expr {$top in {kz_top kz_top_pnr} ? "" : $top}]

# True for the whole instance and for the units listed. A lookup that
# applies must match, and one that does not is never made.
proc applies_to {units} {
  return [expr {$::unit eq "" || $::unit in $units}]
}

# -----------------------------------------------------------------------------
# Clock sources
# -----------------------------------------------------------------------------
# kz_slot takes the WBR clock from the mux of kz_wsp at wbr_clk_i. Like the
# mux output in the block it carries clk_i or wrck_i, so both clocks are
# defined on it.
set clk_sources  {clk_i}
set wrck_sources {}
if {[applies_to kz_wsp]} {
  set wrck_sources {wrck_i}
}
if {$unit eq "kz_slot"} {
  set clk_sources  {clk_i wbr_clk_i}
  set wrck_sources {wbr_clk_i}
}
set both_clocks [expr {[llength $wrck_sources] > 0}]

create_clock -name clk_i -period $clk_period [get_ports $clk_sources]
if {$both_clocks} {
  create_clock -name wrck_i -period $wrck_period -add [get_ports $wrck_sources]
}

# -----------------------------------------------------------------------------
# Object lookup
# -----------------------------------------------------------------------------
# An exception that matches nothing is dropped with a mere warning, so every
# lookup goes through these procedures and a miss is listed in
# sdc_unmatched, which fails the run at the end of this file.
set sdc_unmatched {}

proc ports_except {ports names} {
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $names [get_full_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

# Register cells or pins (kinds of all_registers) of the given clocks whose
# names match pattern. A register on both clocks is returned once.
proc matching_registers {label pattern clocks kinds} {
  set matched {}
  set seen [dict create]
  foreach clock $clocks {
    foreach kind $kinds {
      foreach object [all_registers $kind -clock [get_clocks $clock]] {
        set name [get_full_name $object]
        if {[string match $pattern $name] && ![dict exists $seen $name]} {
          dict set seen $name 1
          lappend matched $object
        }
      }
    }
  }
  if {[llength $matched] == 0} {
    puts "Error: SDC $label matches no register ($pattern on $clocks)"
    lappend ::sdc_unmatched $label
  }
  return $matched
}

proc crossing_registers {label pattern clock} {
  return [matching_registers $label $pattern [list $clock] {-cells}]
}

proc crossing_max_delay {label pattern from_clock to_clock} {
  set registers [crossing_registers $label $pattern $from_clock]
  if {[llength $registers] > 0} {
    set_max_delay $::crossing_max -from $registers -to [get_clocks $to_clock]
  }
}

# Non-clock ports of a unit whose registers are all on wrck_i, found from the
# netlist. An output with no register behind it is a feedthrough and follows
# the inputs that reach it. The candidates are taken from the registers on
# wrck_i alone and from the WRCK inputs, because a search from every register
# took half a minute on kz_slot.
proc register_name {pin} {
  return [regsub {/[^/]*$} [get_full_name $pin] {}]
}

proc wrck_unit_ports {} {
  set clk_registers [dict create]
  foreach cell [all_registers -cells -clock [get_clocks clk_i]] {
    dict set clk_registers [get_full_name $cell] 1
  }

  # Candidates
  set outputs {}
  set data_pins {}
  foreach pin [all_registers -output_pins -clock [get_clocks wrck_i]] {
    if {![dict exists $clk_registers [register_name $pin]]} {
      lappend outputs $pin
    }
  }
  foreach pin [all_registers -data_pins -clock [get_clocks wrck_i]] {
    if {![dict exists $clk_registers [register_name $pin]]} {
      lappend data_pins $pin
    }
  }
  set pins {}
  if {[llength $outputs] > 0} {
    set pins [concat $pins [get_fanout -from $outputs -flat -endpoints_only]]
  }
  if {[llength $data_pins] > 0} {
    set pins [concat $pins [get_fanin -to $data_pins -flat -startpoints_only]]
  }
  if {[llength $::wrck_inputs] > 0} {
    set pins [concat $pins [get_fanout -from [get_ports $::wrck_inputs] -flat -endpoints_only]]
  }
  set candidates [dict create]
  foreach pin $pins {
    if {[get_property $pin is_port]} {
      dict set candidates [get_full_name $pin] 1
    }
  }

  # Candidates with nothing on clk_i behind or ahead of them. The ports met
  # behind an output must be WRCK inputs, and those met ahead of an input are
  # outputs of a feedthrough, which do not count.
  set wrck_ports {}
  foreach name [dict keys $candidates] {
    set port [get_ports $name]
    if {[lsearch -exact $::wrck_inputs $name] >= 0 || [sta::is_clock_src [sta::find_pin $name]]} {
      continue
    }
    set input [expr {[get_property $port direction] eq "input"}]
    if {$input} {
      set reached [get_fanout -from $port -flat -endpoints_only]
    } else {
      set reached [get_fanin -to $port -flat -startpoints_only]
    }
    set found 0
    set wrck_only 1
    foreach pin $reached {
      if {[get_property $pin is_port]} {
        if {!$input} {
          incr found
          if {[lsearch -exact $::wrck_inputs [get_full_name $pin]] < 0} {
            set wrck_only 0
          }
        }
      } else {
        incr found
        if {[dict exists $clk_registers [register_name $pin]]} {
          set wrck_only 0
        }
      }
    }
    if {$found > 0 && $wrck_only} {
      lappend wrck_ports $name
    }
  }
  return [lsort $wrck_ports]
}

proc required_ports {label pattern} {
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    puts "Error: SDC $label matches no port ($pattern)"
    lappend ::sdc_unmatched $label
  }
  return $ports
}

# -----------------------------------------------------------------------------
# WBR clock
# -----------------------------------------------------------------------------
# The boundary cells run on the output of kz_clk_mux, which is clk_i during a
# march and while idle, wrck_i in WS_EXTEST and WS_INTEST_RING, and never both
# (the mux enables one clock only after the other has stopped). No generated
# clock is defined on the mux: clock tree synthesis of this OpenROAD stops on
# a generated clock at an internal combinational pin. Both clocks propagate
# through the mux gates instead, so every cell is timed on clk_i and on
# wrck_i, and the paths that mix the two at a cell are set apart below by the
# data and output pins of the cell registers.
# The reset pins count as inputs. Either reset clears the WRCK side of the
# mux, so the cell reset is released with the cells on clk_i or on no clock.
if {[applies_to kz_slot]} {
  set wbr_inputs  [matching_registers "WBR cell inputs"  {*u_wbr?g_*} {clk_i wrck_i} \
                       {-data_pins -async_pins}]
  set wbr_outputs [matching_registers "WBR cell outputs" {*u_wbr?g_*} {clk_i wrck_i} {-output_pins}]
}

# -----------------------------------------------------------------------------
# Clock relations
# -----------------------------------------------------------------------------
# Margin for skew and jitter until the clock trees exist
set_clock_uncertainty -setup 0.30 [all_clocks]
set_clock_uncertainty -hold  0.05 [all_clocks]

# The two domains are asynchronous. -allow_paths keeps the paths between them
# in the analysis, because a plain asynchronous group would also cancel the
# max-delay exceptions on the crossings below. Every crossing path therefore
# has an exception of its own, and hold is never checked across.
if {$both_clocks} {
  set_clock_groups -asynchronous -allow_paths -group {clk_i} -group {wrck_i}
  set_false_path -hold -from [get_clocks clk_i]  -to [get_clocks wrck_i]
  set_false_path -hold -from [get_clocks wrck_i] -to [get_clocks clk_i]
}

# -----------------------------------------------------------------------------
# Port budgets (ns)
# -----------------------------------------------------------------------------
# A unit laid out alone takes the block budget at every port, also where it
# meets another unit. The max delays are 40 % of the period, so each side of
# a path between units may use 60 % and a path through a unit from port to
# port 20 %. The two sides together may exceed the period, so the assembled
# block must be timed again.
set clk_input_max    5.0
set clk_input_min    0.5
set clk_output_max   5.0
set clk_output_min  -0.2
set wrck_input_max  20.0
set wrck_input_min   1.0
set wrck_output_max 20.0
set wrck_output_min -1.0
set feedthrough_max  2.0
set crossing_max    $clk_period

set wrck_inputs  {}
set wrck_outputs {}
if {[applies_to kz_wsp]} {
  set wrck_inputs  {selectwir_i shiftwr_i capturewr_i updatewr_i wsi_i wrstn_i}
  set wrck_outputs {wso_o}
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# In a unit with both clocks, a port whose registers are all on wrck_i is a
# WRCK port too (the chain and shift controls of kz_wsp). A clock output such
# as wbr_clk_o of kz_wsp gets no delay, because kz_slot defines its clocks at
# the other end.
set clock_outputs {}
if {$unit ne ""} {
  if {$both_clocks} {
    foreach name [wrck_unit_ports] {
      if {[lsearch -exact [concat $wrck_inputs $wrck_outputs] $name] < 0} {
        if {[get_property [get_ports $name] direction] eq "input"} {
          lappend wrck_inputs $name
        } else {
          lappend wrck_outputs $name
        }
      }
    }
  }
  foreach port [all_outputs] {
    if {[sta::is_clock [sta::find_pin [get_full_name $port]]]} {
      lappend clock_outputs [get_full_name $port]
    }
  }
}

set clk_inputs  [ports_except [all_inputs -no_clocks] $wrck_inputs]
set clk_outputs [ports_except [all_outputs] [concat $wrck_outputs $clock_outputs]]

set_input_delay  -max $clk_input_max  -clock clk_i $clk_inputs
set_input_delay  -min $clk_input_min  -clock clk_i $clk_inputs
set_output_delay -max $clk_output_max -clock clk_i $clk_outputs
set_output_delay -min $clk_output_min -clock clk_i $clk_outputs

if {[llength $wrck_inputs] > 0} {
  set_input_delay  -max $wrck_input_max  -clock wrck_i [get_ports $wrck_inputs]
  set_input_delay  -min $wrck_input_min  -clock wrck_i [get_ports $wrck_inputs]
}
if {[llength $wrck_outputs] > 0} {
  set_output_delay -max $wrck_output_max -clock wrck_i [get_ports $wrck_outputs]
  set_output_delay -min $wrck_output_min -clock wrck_i [get_ports $wrck_outputs]
}

# kz_clk_mux launches the mux state on the falling edge of clk_i, and
# kz_sched takes wbr_on_clk_i straight into a register. The path has half a
# period, so the port gets 40 % of that instead of the full budget.
if {$unit eq "kz_wsp"} {
  set_output_delay -max [expr {0.4 * $clk_period / 2}] -clock clk_i \
      [required_ports "WBR mux state" wbr_on_clk_o]
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.02 [all_outputs]

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# Both resets are asserted asynchronously and released through kz_rst_sync,
# and wrstn_i also clears the WRCK side of the crossings without a clock.
# No path from the reset pins is synchronous to either clock. The clk_i side
# of the crossings takes wrstn_i through kz_crossing_rst_sync, whose output
# is a clk_i register and is timed.
# kz_wsp is the one unit that takes rst_ni from the block. Every other unit
# takes it from kz_rst_sync in kz_top, a register on clk_i, so its reset port
# is timed like its other ports.
if {[applies_to kz_wsp]} {
  set_false_path -from [get_ports {rst_ni wrstn_i}]
}

# -----------------------------------------------------------------------------
# Functional path through the WBR
# -----------------------------------------------------------------------------
# A memory not under test is wired to the system through the WBR mux with no
# register in between, so the system logic, the mux and the memory setup share
# one clk_i cycle. The block may use feedthrough_max of it. The port delays
# count inside a port-to-port max delay, so the share is added to them.
set feedthrough_total [expr {$clk_input_max + $feedthrough_max + $clk_output_max}]

if {[applies_to kz_slot]} {
  set_max_delay $feedthrough_total \
      -from [required_ports "system request" sys_req_i*] \
      -to   [required_ports "memory request" mem_req_o*]
  set_max_delay $feedthrough_total \
      -from [required_ports "memory read data" mem_rdata_i*] \
      -to   [required_ports "system read data" sys_rdata_o*]

  # Ports 1 to 3 pass through the WBR mux in the same way
  set_max_delay $feedthrough_total \
      -from [required_ports "system port request" sys_port_req_i*] \
      -to   [required_ports "memory port request" mem_port_req_o*]
  set_max_delay $feedthrough_total \
      -from [required_ports "memory port read data" mem_port_rdata_i*] \
      -to   [required_ports "system port read data" sys_port_rdata_o*]
}

# -----------------------------------------------------------------------------
# Handshake crossings
# -----------------------------------------------------------------------------
# Every word crosses in a kz_handshake, which holds it in a source register
# from the request toggle until the acknowledge is back. The destination takes
# it no earlier than two destination periods after the toggle, so a limit of
# one clk_i period lets it settle with a cycle to spare. Synthesis renames a
# register after the port it drives, so a crossing is found by its instance
# and source clock rather than by the register name.
if {[applies_to kz_wsp]} {
  set wsp [expr {$unit eq "kz_wsp" ? "" : "*u_wsp?"}]
  crossing_max_delay "command word"    ${wsp}u_cmd?u_handshake?*      wrck_i clk_i
  crossing_max_delay "view selection"  ${wsp}u_view?u_handshake?*     wrck_i clk_i
  crossing_max_delay "status mailbox"  ${wsp}u_mailbox?u_handshake?*  clk_i  wrck_i

  # The snapshot number in the held word always equals number_q, which loads
  # in the same cycle, and synthesis may keep number_q alone for both.
  crossing_max_delay "snapshot number"  ${wsp}u_mailbox?number_q*       clk_i  wrck_i
  crossing_max_delay "record prefetch" ${wsp}u_prefetch?u_handshake?* clk_i  wrck_i
}

# -----------------------------------------------------------------------------
# Synchronizers
# -----------------------------------------------------------------------------
# The first stage of every kz_sync samples an asynchronous level and may go
# metastable by design. The second stage resolves it, so the path into the
# first stage has no timing requirement.
if {[applies_to kz_wsp]} {
  set_false_path -from [get_clocks clk_i] \
      -to [crossing_registers "clk_i to wrck_i synchronizers" {*sync*stage_q*} wrck_i]
  set_false_path -from [get_clocks wrck_i] \
      -to [crossing_registers "wrck_i to clk_i synchronizers" {*sync*stage_q*} clk_i]
}

# -----------------------------------------------------------------------------
# WBR cells between the two clocks
# -----------------------------------------------------------------------------
# A data or reset pin ends a path in a cell register and an output pin starts one, so
# these pick the paths that a cell captures on clk_i from wrck_i logic and
# the paths that a cell launches on clk_i into wrck_i logic. Both mix the two
# mux states, which never hold at once: the WSP controls and the chain output
# are gated by the mux state, so the WRCK side never meets the cells while
# they run on clk_i.
if {[applies_to kz_slot]} {
  set_false_path -from [get_clocks wrck_i] -through $wbr_inputs  -to [get_clocks clk_i]
  set_false_path -from [get_clocks clk_i]  -through $wbr_outputs -to [get_clocks wrck_i]

  # The cells run on wrck_i only in WS_EXTEST and WS_INTEST_RING with no run
  # active. Every clk_i signal that meets the cells is then a level, the system
  # pins are static, and a ring access reaches the memory through a
  # synchronized pulse after the cells have settled, so these paths get the
  # crossing limit. Within the cells the false paths above take precedence.
  set_max_delay $crossing_max -from [get_clocks clk_i]  -through $wbr_inputs  -to [get_clocks wrck_i]
  set_max_delay $crossing_max -from [get_clocks wrck_i] -through $wbr_outputs -to [get_clocks clk_i]
}

# -----------------------------------------------------------------------------
# Unmatched lookups
# -----------------------------------------------------------------------------
# A lookup that matches nothing stops the flow here, before the layout starts
# without its exception. syn/sta.tcl sets sdc_list_unmatched to name them in
# its summary instead.
if {[llength $sdc_unmatched] > 0 && ![info exists sdc_list_unmatched]} {
  error "SDC lookups match nothing: [join $sdc_unmatched {, }]"
}
