# 360 MHz, one clock; ASAP7 time unit is the picosecond
set clk_name clk_i
set clk_period 2778
set clk_uncertainty 50

# Block ports, and unit ports that have no budget
set input_max 1000
set output_max 1000

# Clock insertion delay taken for every register of every run, and the time
# after the edge until which a signal between units must hold (see the
# Constraints section of the sign-off document). Synthesis, whose clock is
# ideal, and the budget split take io_latency. Layout times each corner with
# the whole block's insertion delay at that corner, io_latency_wc and
# io_latency_bc, each in a mode of its own (syn/pnr_modes.tcl).
set io_latency 100
set io_latency_wc 140
set io_latency_bc 60
set hold_duty 50

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty $clk_uncertainty [get_clocks $clk_name]

# Ideal latency until the clock tree is built. The flow then propagates the
# clock, which replaces this figure with the tree's own delays.
set_clock_latency $io_latency [get_clocks $clk_name]

# Every port delay is on a virtual clock with the same latency, so that the
# two runs at a boundary between units add up to the joined check whatever
# their trees reach. A source latency is used because the later stages
# propagate every clock, which drops an ideal latency on a virtual clock.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks clk_io]
set_clock_latency -source $io_latency [get_clocks clk_io]

# The reset release is synchronised outside the block on the same clock, so
# rst_ni has the delays of every other input. Its recovery and removal checks
# at the asynchronous reset pins and its paths to outputs are timed.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $hold_duty -clock clk_io $inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min [expr {$clk_uncertainty - $hold_duty}] -clock clk_io [all_outputs]

# Boundary budgets of a unit or part, from the joined block
# (syn/budget/<run>.sdc, written by make budget): maximum input and output
# delays, and the slew and load that each port sees there. An output that
# nothing loads in the joined block and an input that a constant drives there
# are false paths, because the block never times them. A proof-size run,
# and the scheduler's booking, whose figures are merged over four instances,
# leave their paths from a data input to an output untimed, because the
# figures of the two ends need not belong to one path, and the full-size
# unit's run times them. A pair of
# ports of a part cut from nh_sched that are one wire in the joined block
# (a feed) is a false path, because the wire belongs to no unit and its
# delay in the part is an artefact of the cut. A port that the
# file names but the design lacks means the file is stale. Layout stops on
# it, while the synthesis figures (syn/timing.tcl, which sets
# nh_budget_stale) count it and fail the verdict, so that make synth can
# still reach the joined block from which the file is made again.
proc nh_budget {kind edge value names} {
  # A bit of a bus that has become a single wire is an error in get_ports
  if {[catch {get_ports -quiet $names} ports]} {
    set ports {}
  }
  if {[llength $ports] == 0 || ([llength $names] > 1 && [llength $ports] != [llength $names])} {
    if {![info exists ::nh_budget_stale]} {
      error "budget names ports that the design lacks: $names"
    }
    lappend ::nh_budget_stale {*}$names
    if {[llength $ports] == 0} {
      return
    }
  }
  set edges [expr {$edge eq "both" ? {} : "-$edge"}]
  if {$kind eq "input"} {
    set_input_delay -max {*}$edges $value -clock clk_io $ports
  } elseif {$kind eq "output"} {
    set_output_delay -max {*}$edges $value -clock clk_io $ports
  } elseif {$kind eq "slew"} {
    set_input_transition {*}$edges $value $ports
  } elseif {$kind eq "load"} {
    set_load -pin_load $value $ports
  } elseif {$kind eq "unloaded"} {
    set_false_path -to $ports
  } elseif {$kind eq "undriven"} {
    set_false_path -from $ports
  } elseif {$kind eq "feed"} {
    set start [get_ports [lindex $names 0]]
    set end [get_ports [lindex $names 1]]
    set_false_path -from $start -to $end
  } elseif {$kind eq "through"} {
    # OpenSTA reads the text of an exception's command as a list, so the
    # port list goes through a variable
    set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
    set data_inputs [delete_from_list $data_inputs [get_ports rst_ni]]
    set_false_path -from $data_inputs -to [all_outputs]
  } else {
    error "unknown budget kind $kind"
  }
}

if {[info exists ::env(NH_BUDGET_SDC)] && $::env(NH_BUDGET_SDC) ne ""} {
  source $::env(NH_BUDGET_SDC)
}
