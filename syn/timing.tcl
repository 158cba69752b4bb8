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

set wns [nh_worst_slack [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]]
set tns [expr {[sta::total_negative_slack_cmd max] * 1e12}]
set reg_paths [find_timing_paths -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -path_delay max -group_path_count 1 -sort_by_slack]
set r2r [nh_worst_slack $reg_paths]

puts "nh_figure cells $cells"
puts "nh_figure area [format %.1f $area]"
puts "nh_figure flops $flops"
puts "nh_figure macros $macros"
puts "nh_figure wns [format %.1f $wns]"
puts "nh_figure tns [format %.1f $tns]"
puts "nh_figure reg2reg_wns [format %.1f $r2r]"

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_delay max -digits 1
