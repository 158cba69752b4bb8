# Post-synthesis figures of one run, read by syn/report.py and syn/budget.py
source $::env(SCRIPTS_DIR)/load.tcl

# The constraints are read as they are now, not as the synthesis step copied
# them, so that a unit is timed with the budget file of the last make budget
# even when its netlist is older. A stale budget is counted, not fatal.
set nh_budget_stale {}
file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/nh_timing.sdc

# The joined block is read from its netlist with the hierarchy kept
# (OPENROAD_HIERARCHICAL), so that the pins of its units and parts have names
if {[info exists ::env(NH_JOINED_UNITS)]} {
  load_design 1_2_yosys.v nh_timing.sdc
} else {
  load_design 1_synth.odb nh_timing.sdc
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

proc nh_worst_slack {paths} {
  if {[llength $paths] == 0} {
    error "no timed path"
  }
  return [get_property [lindex $paths 0] slack]
}

# Worst slack of one group of paths, or none if the group has no path, as
# in a part without registers
proc nh_group_slack {from to delay} {
  if {($from ne "all" && [llength $from] == 0) || [llength $to] == 0} {
    return none
  }
  set ends [list -to $to]
  if {$from ne "all"} {
    lappend ends -from $from
  }
  set paths [find_timing_paths {*}$ends -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

set wns [nh_worst_slack [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]]
set tns [expr {[sta::total_negative_slack_cmd max] * 1e12}]

# Paths by start and end
# The reset has groups of its own: recovery and removal at the asynchronous
# reset pins, and its paths to outputs (pready_o and pslverr_o of nh_regs).
# Before placement the reset net has no buffers, no wire and an ideal port
# driver, so its checks see the port delays and the flop's arcs only. Removal
# is a hold check, which no run judges before the clock tree.
set reset [get_ports rst_ni]
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set reg_clocks [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
set async_pins [all_registers -async_pins]
set groups [dict create \
  reg2reg_wns [list $reg_clocks $reg_data max] \
  in2reg_wns [list [concat $data_inputs $reset] $reg_data max] \
  reg2out_wns [list $reg_clocks [all_outputs] max] \
  in2out_wns [list $data_inputs [all_outputs] max] \
  recovery_wns [list all $async_pins max] \
  removal_wns [list all $async_pins min] \
  rst2out_wns [list $reset [all_outputs] max]]

puts "nh_figure cells $cells"
puts "nh_figure area [format %.1f $area]"
puts "nh_figure flops $flops"
puts "nh_figure macros $macros"
puts "nh_figure async_pins [llength $async_pins]"
puts "nh_figure wns [format %.1f $wns]"
puts "nh_figure tns [format %.1f $tns]"
set group_slacks [dict create]
dict for {group ends} $groups {
  dict set group_slacks $group [nh_group_slack {*}$ends]
  puts "nh_figure $group [dict get $group_slacks $group]"
}
set budget_file none
if {[info exists ::env(NH_BUDGET_SDC)] && $::env(NH_BUDGET_SDC) ne ""} {
  set budget_file $::env(NH_BUDGET_SDC)
}
puts "nh_figure budget [expr {$budget_file ne "none"}]"
puts "nh_figure budget_stale [llength $nh_budget_stale]"
puts "nh_budget_file $budget_file"
foreach name $nh_budget_stale {
  puts "nh_budget_stale $name"
}

# Leaf pins that load a net, down through the instances it enters, leaving
# out those under one instance. Before placement a net has no wire delay, so
# every load sees the arrival of its driver. Timing properties are read only
# on leaf pins, because a hierarchical pin has no vertex in the timing graph.
proc nh_leaf_loads {net skip} {
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    set name [get_full_name $pin]
    if {[get_property $pin direction] ne "input"
        || ($skip ne "" && [string first $skip/ $name] == 0)} {
      continue
    }
    if {[get_property $pin is_hierarchical]} {
      lappend loads {*}[nh_leaf_loads [get_nets [nh_escape $name]] $skip]
    } else {
      lappend loads $pin
    }
  }
  return $loads
}

# An untimed pin reads as an infinite arrival or slack, which we leave out
proc nh_timed_values {values} {
  set timed {}
  foreach value $values {
    if {[string is double -strict $value] && abs($value) < 1e30} {
      lappend timed $value
    }
  }
  return $timed
}

# Arrivals and required times are kept apart for the rising and falling
# edge, as lists of two lists, because a path can change edge on its way
# through a unit
proc nh_arrivals {pins} {
  set arrivals {{} {}}
  foreach pin $pins {
    foreach edge {rise fall} index {0 1} {
      lset arrivals $index [concat [lindex $arrivals $index] \
        [nh_timed_values [list [get_property $pin arrival_max_$edge]]]]
    }
  }
  return $arrivals
}

proc nh_requireds {pins} {
  set requireds {{} {}}
  foreach pin $pins {
    foreach edge {rise fall} index {0 1} {
      set timed [nh_timed_values [list [get_property $pin arrival_max_$edge] \
        [get_property $pin slack_max_$edge]]]
      if {[llength $timed] == 2} {
        lset requireds $index [concat [lindex $requireds $index] [expr [join $timed +]]]
      }
    }
  }
  return $requireds
}

proc nh_merge {lists args} {
  foreach more $args {
    foreach index {0 1} {
      lset lists $index [concat [lindex $lists $index] [lindex $more $index]]
    }
  }
  return $lists
}

# A name such as gen_exec[0].u_exec has its brackets escaped, or the lookup
# would read them as a bus index
proc nh_escape {name} {
  regexp {^(.*?)(\[[0-9]+\])?$} $name -> stem index
  return "[string map {[ \\[ ] \\]} $stem]$index"
}

proc nh_leaf_driver {net} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {![get_property $pin is_hierarchical]} {
      return $pin
    }
    return [nh_leaf_driver [get_nets [nh_escape [get_full_name $pin]]]]
  }
  return ""
}

# A top-level output port has a slack but no arrival of its own, so its
# required time is its slack on the arrival of the leaf pin that drives it
proc nh_port_requireds {net driver} {
  set requireds {{} {}}
  if {$driver eq ""} {
    return $requireds
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] ne "output"} {
      continue
    }
    foreach edge {rise fall} index {0 1} {
      set timed [nh_timed_values [list [get_property $driver arrival_max_$edge] \
        [get_property $port slack_max_$edge]]]
      if {[llength $timed] == 2} {
        lset requireds $index [concat [lindex $requireds $index] [expr [join $timed +]]]
      }
    }
  }
  return $requireds
}

proc nh_boundary_pins {cell direction} {
  set pins {}
  foreach pin [get_pins -of_objects $cell] {
    set port [file tail [get_full_name $pin]]
    if {[get_property $pin direction] eq $direction && [lsearch {clk_i rst_ni} $port] < 0} {
      lappend pins $pin
    }
  }
  return $pins
}

# Port-to-port paths of each unit in the joined block
# The joined block is linked with its hierarchy, so a unit's boundary is the
# pins of its instance, less the clock and reset.
if {[info exists ::env(NH_JOINED_UNITS)]} {
  foreach unit $::env(NH_JOINED_UNITS) {
    set instance "u_[string range $unit 3 end]"
    set cell [get_cells -quiet $instance]
    if {[llength $cell] != 1} {
      error "no instance $instance for $unit"
    }
    set inputs [nh_boundary_pins $cell input]
    set outputs [nh_boundary_pins $cell output]
    if {[llength $inputs] == 0 || [llength $outputs] == 0} {
      error "no boundary pins found for $instance"
    }
    set paths [find_timing_paths -through $inputs -through $outputs -path_delay max \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "nh_through $unit none"
      continue
    }
    set path [lindex $paths 0]
    puts "nh_through $unit [format %.1f [get_property $path slack]]\
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
    report_checks -through $inputs -through $outputs -path_delay max -digits 1
  }
}

# Boundary figures of the units and parts
# For every bit of every port of a unit or part we print, from its pin in the
# joined block, the latest arrival a and the earliest required time r, the
# slew on the net and the pin capacitance of the loads on its far side, the
# first three for the rising and then the falling edge. syn/budget.py sets
# the two sides of the boundary from them. At an input pin the far side is
# the loads inside the instance, and at an output pin the loads outside it,
# up through the parent's ports for a part. The last field says whether the
# far side is a top-level port rather than another unit, which holds only for
# a unit's pins.
proc nh_parent_outputs {instance} {
  set outputs [dict create]
  set parent [file dirname $instance]
  if {$parent eq "."} {
    return $outputs
  }
  foreach pin [nh_boundary_pins [get_cells [nh_escape $parent]] output] {
    set inner [get_nets -quiet [nh_escape [get_full_name $pin]]]
    if {[llength $inner] == 1} {
      dict set outputs [get_full_name $inner] $pin
    }
  }
  return $outputs
}

# Leaf loads beyond an output pin, and the nets on which it reaches a
# top-level output port
proc nh_far_ends {net skip parents} {
  set loads [nh_leaf_loads $net $skip]
  set port_nets {}
  if {[llength [get_ports -quiet -of_objects $net]] > 0} {
    lappend port_nets $net
  }
  set name [get_full_name $net]
  if {[dict exists $parents $name]} {
    set pin [dict get $parents $name]
    set parent [get_full_name [get_cells -of_objects $pin]]
    lassign [nh_far_ends [get_nets -of_objects $pin] $parent [nh_parent_outputs $parent]] \
      more_loads more_nets
    lappend loads {*}$more_loads
    lappend port_nets {*}$more_nets
  }
  return [list $loads $port_nets]
}

proc nh_far_side {net} {
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin direction] eq "input"} {
      return unit
    }
  }
  if {[llength [get_ports -quiet -of_objects $net]] > 0} {
    return port
  }
  return unit
}

proc nh_slews {pins} {
  set slews {{} {}}
  foreach pin $pins {
    foreach edge {rise fall} index {0 1} {
      lset slews $index [concat [lindex $slews $index] \
        [nh_timed_values [list [get_property $pin slew_max_$edge]]]]
    }
  }
  return $slews
}

# Input capacitance of leaf pins, from the cell's Liberty pin
set nh_pin_caps [dict create]
proc nh_capacitance {pins} {
  set total 0.0
  foreach pin $pins {
    set cell [get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] name]
    set key $cell/[file tail [get_full_name $pin]]
    if {![dict exists $::nh_pin_caps $key]} {
      set lib_pin [lindex [get_lib_pins -quiet */$key] 0]
      dict set ::nh_pin_caps $key [expr {$lib_pin eq "" ? 0.0 : [get_property $lib_pin capacitance]}]
    }
    set total [expr {$total + [dict get $::nh_pin_caps $key]}]
  }
  return $total
}

proc nh_pin_figures {pin parents top} {
  set name [get_full_name $pin]
  set instance [file dirname $name]
  set inner [get_nets -quiet [nh_escape $name]]
  set outer [get_nets -quiet -of_objects $pin]
  set far unit
  set arrivals {{} {}}
  set requireds {{} {}}
  set slews {{} {}}
  set loads {}
  if {[get_property $pin direction] eq "input"} {
    if {[llength $inner] == 1} {
      set loads [nh_leaf_loads $inner ""]
      set arrivals [nh_arrivals $loads]
      set requireds [nh_requireds $loads]
      set slews [nh_slews $loads]
    }
    if {$top && [llength $outer] == 1} {
      foreach port [get_ports -quiet -of_objects $outer] {
        if {[get_property $port direction] eq "input"} {
          set far port
        }
      }
    }
  } else {
    set driver ""
    if {[llength $inner] == 1} {
      set driver [nh_leaf_driver $inner]
    }
    if {$driver ne ""} {
      set arrivals [nh_arrivals [list $driver]]
      set slews [nh_slews [list $driver]]
    }
    if {[llength $outer] == 1} {
      lassign [nh_far_ends $outer $instance $parents] loads port_nets
      set arrivals [nh_merge $arrivals [nh_arrivals $loads]]
      set requireds [nh_requireds $loads]
      foreach net $port_nets {
        set requireds [nh_merge $requireds [nh_port_requireds $net $driver]]
      }
      if {$top} {
        set far [nh_far_side $outer]
      }
    }
  }
  set figures {}
  foreach values [concat $arrivals $requireds $slews] bound {max max min min max max} {
    lappend figures [expr {[llength $values]
      ? [format %.1f [tcl::mathfunc::$bound {*}$values]] : "none"}]
  }
  lappend figures [format %.2f [nh_capacitance $loads]] $far
  return $figures
}

proc nh_print_boundary {run cell} {
  set instance [get_full_name $cell]
  set parents [nh_parent_outputs $instance]
  set top [expr {[file dirname $instance] eq "."}]
  foreach direction {input output} {
    foreach pin [nh_boundary_pins $cell $direction] {
      puts "nh_boundary $run $direction [file tail [get_full_name $pin]]\
        [nh_pin_figures $pin $parents $top]"
    }
  }
}

if {[info exists ::env(NH_JOINED_UNITS)]} {
  puts "nh_budget_clock [format %.1f [get_property [get_clocks clk_i] period]]\
    [format %.1f $clk_uncertainty] [format %.1f $io_latency]"
  foreach unit $::env(NH_JOINED_UNITS) {
    set cell [get_cells "u_[string range $unit 3 end]"]
    puts "nh_boundary_run $unit [get_full_name $cell]"
    nh_print_boundary $unit $cell
  }
}

# A part is given as run:instance or run:instance:keep. The instance may be
# a pattern that matches several instances of one module (the scheduler's
# booking), whose figures syn/budget.py then merges. A part with keep is the
# instance with every child instance but keep cut out, whose pins become the
# part's ports (see syn/core.tcl), named <child>__<pin> with their direction
# turned round.
if {[info exists ::env(NH_JOINED_PARTS)]} {
  foreach part $::env(NH_JOINED_PARTS) {
    lassign [split $part :] run pattern keep
    set cells [get_cells -quiet [nh_escape $pattern]]
    if {[llength $cells] == 0} {
      error "no instance $pattern for $run"
    }
    foreach cell $cells {
      if {![get_property $cell is_hierarchical]} {
        error "[get_full_name $cell] for $run is not an instance of a module"
      }
      set instance [get_full_name $cell]
      puts "nh_boundary_run $run $instance"
      nh_print_boundary $run $cell
      if {$keep eq ""} {
        continue
      }

      # Nets of the instance that are its own ports, so that a wire from
      # one of its ports to a cut child's pin, which the cut makes a path
      # between two ports of the part, can be named
      set port_nets [dict create]
      foreach direction {input output} {
        foreach pin [nh_boundary_pins $cell $direction] {
          set inner [get_nets -quiet [nh_escape [get_full_name $pin]]]
          if {[llength $inner] == 1} {
            dict lappend port_nets [get_full_name $inner] \
              [list $direction [file tail [get_full_name $pin]]]
          }
        }
      }
      set child_ports [dict create]
      foreach child [get_cells $instance/*] {
        set child_name [string range [get_full_name $child] [string length $instance/] end]
        # The pattern also matches the instances further down
        if {![get_property $child is_hierarchical] || $child_name eq $keep
            || [string first / $child_name] >= 0} {
          continue
        }
        regsub -all {[^A-Za-z0-9_]+} $child_name _ prefix
        set parents [nh_parent_outputs [get_full_name $child]]
        foreach direction {input output} turned {output input} {
          foreach pin [nh_boundary_pins $child $direction] {
            set port ${prefix}__[file tail [get_full_name $pin]]
            puts "nh_boundary $run $turned $port [nh_pin_figures $pin $parents 0]"
            set outer [get_nets -quiet -of_objects $pin]
            if {[llength $outer] == 1} {
              dict lappend child_ports [get_full_name $outer] [list $turned $port]
            }
          }
        }
      }

      # Two ports of the part on one net of the instance
      dict for {net ends} $child_ports {
        set inputs {}
        set outputs {}
        foreach end $ends {
          lassign $end direction port
          lappend [expr {$direction eq "input" ? "inputs" : "outputs"}] $port
        }
        # The instance's own input drives the child, or the child drives
        # the instance's own output
        if {[dict exists $port_nets $net]} {
          foreach end [dict get $port_nets $net] {
            lassign $end direction port
            lappend [expr {$direction eq "input" ? "inputs" : "outputs"}] $port
          }
        }
        foreach from $inputs {
          foreach to $outputs {
            puts "nh_feed $run $from $to"
          }
        }
      }
    }
  }
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -fields {fanout} -digits 1
dict for {group ends} $groups {
  lassign $ends from to delay
  if {[dict get $group_slacks $group] eq "none"} {
    continue
  }
  if {$from eq "all"} {
    report_checks -to $to -path_delay $delay -digits 1
  } else {
    report_checks -from $from -to $to -path_delay $delay -digits 1
  }
}
