# Routed figures of one layout run, read by syn/pnr_report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The flow extracts the routed nets with OpenRCX at the finish step. Without
# that file we have no routed timing, so the run must fail here.
read_spef $::env(RESULTS_DIR)/6_final.spef

# Clock latency
# The port delays are on clk_io, whose source latency at each corner is that
# corner's figure of syn/constraint.sdc, set in the corner's own mode by
# syn/pnr_modes.tcl. The earliest and latest clock arrival at any register
# over both corners show how near the tree came to them.
if {![info exists ::nh_io_latency]} {
  error "the design was loaded without the corner modes of syn/pnr_modes.tcl"
}
set io_latency_figures {}
foreach corner $::env(CORNERS) {
  sta::set_cmd_scene $corner
  # The mode's constraints as OpenSTA holds them
  set sdc_name $::env(OBJECTS_DIR)/nh_pnr_[string tolower $corner].sdc
  write_sdc -no_timestamp $sdc_name
  set sdc_text [read [set sdc_file [open $sdc_name]]]
  close $sdc_file
  if {![regexp {set_clock_latency -source (\S+) \[get_clocks \{clk_io\}\]} $sdc_text -> latency]} {
    error "the mode of $corner sets no source latency on clk_io"
  }
  if {abs($latency - [dict get $::nh_io_latency $corner]) > 0.01} {
    error "clk_io has source latency $latency at $corner, not [dict get $::nh_io_latency $corner]"
  }
  lappend io_latency_figures [string tolower $corner] $latency
}
sta::set_cmd_scene [lindex $::env(CORNERS) 0]

# The registers take the rising edge, and the falling edge reads half a
# period later
proc nh_register_clock {bound} {
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_${bound}_rise]
    if {[string is double -strict $arrival] && abs($arrival) < 1e30} {
      lappend arrivals $arrival
    }
  }
  if {[llength $arrivals] == 0} {
    return none
  }
  return [format %.1f [tcl::mathfunc::$bound {*}$arrivals]]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Cells and area
# Fillers, tap cells and decaps have only supply pins and are left out.
proc nh_has_signal_pin {master} {
  foreach mterm [$master getMTerms] {
    if {[lsearch {POWER GROUND} [$mterm getSigType]] < 0} {
      return 1
    }
  }
  return 0
}

set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![nh_has_signal_pin $master]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# Unrouted nets
# Every signal net with two or more terminals must carry routed wire.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}

# Worst slack per corner
proc nh_worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no timed $delay path at corner $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# Worst slack of the paths to some pins, or none if there is no such path
proc nh_group_slack {corner delay ends} {
  if {[llength [lindex $ends end]] == 0} {
    return none
  }
  set paths [find_timing_paths {*}$ends -path_delay $delay -corner $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [get_property [lindex $paths 0] slack]
}

proc nh_show {slack} {
  if {$slack eq "none"} {
    return none
  }
  return [format %.1f $slack]
}

# The reset has figures of its own: recovery and removal at every
# asynchronous reset pin, and the paths from rst_ni to outputs at both
# corners (pready_o and pslverr_o of nh_regs)
set async_pins [all_registers -async_pins]
set reset_ends [list -from [get_ports rst_ni] -to [all_outputs]]

puts "nh_figure cells $cells"
puts "nh_figure macros $macros"
puts "nh_figure area [format %.1f $area]"
puts "nh_figure utilization [format %.1f [expr {100.0 * $area / $core_area}]]"
puts "nh_figure async_pins [llength $async_pins]"
set reset_slacks [dict create max {} min {}]
foreach corner $::env(CORNERS) {
  set name [string tolower $corner]
  puts "nh_figure setup_$name [format %.1f [nh_worst_slack $corner max]]"
  puts "nh_figure hold_$name [format %.1f [nh_worst_slack $corner min]]"
  puts "nh_figure recovery_$name [nh_show [nh_group_slack $corner max [list -to $async_pins]]]"
  puts "nh_figure removal_$name [nh_show [nh_group_slack $corner min [list -to $async_pins]]]"
  foreach delay {max min} {
    set slack [nh_group_slack $corner $delay $reset_ends]
    if {$slack ne "none"} {
      dict lappend reset_slacks $delay $slack
    }
  }
}
foreach delay {max min} field {rst2out_setup rst2out_hold} {
  set slacks [dict get $reset_slacks $delay]
  if {[llength $slacks] == 0} {
    puts "nh_figure $field none"
  } else {
    puts "nh_figure $field [format %.1f [tcl::mathfunc::min {*}$slacks]]"
  }
}
puts "nh_figure unrouted $unrouted"
puts "nh_figure earliest_clock [nh_register_clock min]"
puts "nh_figure latest_clock [nh_register_clock max]"
foreach {name latency} $io_latency_figures {
  puts "nh_figure io_latency_$name [format %.1f $latency]"
}

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -digits 1
  report_checks -path_delay min -corner $corner -digits 1
  if {[llength $async_pins] > 0} {
    report_checks -to $async_pins -path_delay max -corner $corner -digits 1
    report_checks -to $async_pins -path_delay min -corner $corner -digits 1
  }
}
