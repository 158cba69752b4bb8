# Resizer limits for the repair steps after clock tree synthesis

# Every input port of a unit is a hold path that starts 50 ps after the ideal
# clock edge and ends at a flop behind the propagated clock tree, so a unit
# needs hold buffers on most input bits. The resizer stops at 20 % added
# buffers by default, which the small units reach before hold is met, so we
# lift the cap.
if {[info procs nh_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper nh_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    nh_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
