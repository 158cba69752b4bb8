# Post-synthesis figures of one run, read by syn/report.py
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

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

# Before placement the reset net is one unbuffered fanout, so only data pins
# are timed; rst_ni is a false path in the constraints.
proc nh_worst_slack {paths} {
  if {[llength $paths] == 0} {
    error "no timed path"
  }
  return [get_property [lindex $paths 0] slack]
}

# Worst slack of one group of paths, or none if the group has no path
proc nh_group_slack {args} {
  set paths [find_timing_paths {*}$args -path_delay max -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

set wns [nh_worst_slack [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]]
set tns [expr {[sta::total_negative_slack_cmd max] * 1e12}]

# Paths by start and end
# A unit's inputs come from other units' flops and its outputs go to them, so
# the four groups say which part of a path the unit holds.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set reg_clocks [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
set groups [dict create \
  reg2reg_wns [list -from $reg_clocks -to $reg_data] \
  in2reg_wns [list -from $data_inputs -to $reg_data] \
  reg2out_wns [list -from $reg_clocks -to [all_outputs]] \
  in2out_wns [list -from $data_inputs -to [all_outputs]]]

puts "nh_figure cells $cells"
puts "nh_figure area [format %.1f $area]"
puts "nh_figure flops $flops"
puts "nh_figure macros $macros"
puts "nh_figure wns [format %.1f $wns]"
puts "nh_figure tns [format %.1f $tns]"
dict for {group selection} $groups {
  puts "nh_figure $group [nh_group_slack {*}$selection]"
}

# Port-to-port paths of each unit in the joined block
# In the flat netlist a unit is the set of cells named under its instance.
# The nets that join units keep their top-level names, so a unit's boundary
# pins are its cells' pins on those nets, less the register clock pins, which
# would let a path launched inside the unit pass for one that enters it.
if {[info exists ::env(NH_JOINED_UNITS)]} {
  set instances {}
  foreach unit $::env(NH_JOINED_UNITS) {
    set instance "u_[string range $unit 3 end]"
    dict set instances $instance $unit
    set unit_inputs($instance) {}
    set unit_outputs($instance) {}
  }
  foreach net [get_nets *] {
    if {[string first / [get_full_name $net]] >= 0} {
      continue
    }
    foreach pin [get_pins -quiet -of_objects $net] {
      set instance [lindex [split [get_full_name $pin] /] 0]
      if {![dict exists $instances $instance] || [get_property $pin is_register_clock]} {
        continue
      }
      if {[get_property $pin direction] eq "input"} {
        lappend unit_inputs($instance) $pin
      } else {
        lappend unit_outputs($instance) $pin
      }
    }
  }
  dict for {instance unit} $instances {
    if {[llength $unit_inputs($instance)] == 0 || [llength $unit_outputs($instance)] == 0} {
      error "no boundary pins found for $instance"
    }
    set paths [find_timing_paths -through $unit_inputs($instance) \
      -through $unit_outputs($instance) -path_delay max -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "nh_through $unit none"
      continue
    }
    set path [lindex $paths 0]
    puts "nh_through $unit [format %.1f [get_property $path slack]]\
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]"
    report_checks -through $unit_inputs($instance) -through $unit_outputs($instance) \
      -path_delay max -digits 1
  }
}

# Budget for a part's port-to-port paths
# A part laid out on its own (nh_sched_bind under u_sched/u_bind) gets its
# port-to-port paths budgeted from the joined block, as the period less the
# latest arrival at any of its inputs and the longest delay after any of its
# outputs. The delay after an output is the period less the earliest
# required time there, so it holds the capture flop's setup and the clock
# uncertainty.
# An untimed pin reads as an infinite arrival or slack, which we leave out
proc nh_timed_values {values} {
  set worst ""
  foreach value $values {
    if {[string is double -strict $value] && abs($value) < 1e30} {
      lappend worst $value
    }
  }
  return $worst
}

proc nh_add_arrival {list_name pin} {
  upvar $list_name arrivals
  lappend arrivals {*}[nh_timed_values [list \
    [get_property $pin arrival_max_rise] [get_property $pin arrival_max_fall]]]
}

proc nh_add_required {list_name pin} {
  upvar $list_name requireds
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    set slack [get_property $pin slack_max_$edge]
    if {[llength [nh_timed_values [list $arrival $slack]]] == 2} {
      lappend requireds [expr {$arrival + $slack}]
    }
  }
}

proc nh_put_part {unit instance arrivals requireds period} {
  if {[llength $arrivals] == 0 || [llength $requireds] == 0} {
    error "no timed boundary pin under $instance for $unit"
  }
  set latest [tcl::mathfunc::max {*}$arrivals]
  set after [expr {$period - [tcl::mathfunc::min {*}$requireds]}]
  puts "nh_part $unit $instance [format %.1f $latest] [format %.1f $after] [format %.1f $period]"
}

if {[info exists ::env(NH_JOINED_PARTS)]} {
  set period [get_property [get_clocks clk_i] period]
  foreach part $::env(NH_JOINED_PARTS) {
    lassign [split $part :] unit instance
    set arrivals {}
    set requireds {}

    # A whole unit's boundary pins are already known from the through paths
    if {[info exists unit_inputs($instance)]} {
      foreach pin $unit_inputs($instance) {
        nh_add_arrival arrivals $pin
      }
      foreach pin $unit_outputs($instance) {
        nh_add_required requireds $pin
      }
      nh_put_part $unit $instance $arrivals $requireds $period
      continue
    }

    set inside [dict create]
    # A part below the flow's keep size is flattened into its unit, with a
    # dot between its instance and cell names
    foreach cell [get_cells -quiet [list $instance/* $instance.*]] {
      dict set inside [get_full_name $cell] 1
    }
    if {[dict size $inside] == 0} {
      error "no cells under $instance for $unit"
    }
    dict for {cell_name present} $inside {
      foreach pin [get_pins -of_objects [get_cells $cell_name]] {
        set net [get_nets -quiet -of_objects $pin]
        if {$net eq "" || [get_property $pin is_register_clock]} {
          continue
        }
        set crossing [llength [get_ports -quiet -of_objects $net]]
        foreach other [get_pins -quiet -of_objects $net] {
          set owner [file dirname [get_full_name $other]]
          if {![dict exists $inside $owner]} {
            set crossing 1
            break
          }
        }
        if {!$crossing} {
          continue
        }
        if {[get_property $pin direction] eq "input"} {
          nh_add_arrival arrivals $pin
        } else {
          nh_add_required requireds $pin
        }
      }
    }
    nh_put_part $unit $instance $arrivals $requireds $period
  }
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -fields {fanout} -digits 1
dict for {group selection} $groups {
  report_checks {*}$selection -path_delay max -digits 1
}
