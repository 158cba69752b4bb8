# Resizer limits of the repair steps

# The resizer stops at 20 % added buffers by default, which the small units
# reach in hold repair, so we lift the cap.
#
# The flow documents MAX_REPAIR_TIMING_ITER but never passes it on, so we
# hand it to the setup repair here. A unit whose whole output bus fails (the
# SB store port) otherwise keeps trading one bit's slack for another's for
# hours. Hold repair runs after it without the cap.
if {[info procs nh_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper nh_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    set limits [list -max_buffer_percent 100]
    if {![info exists ::env(MAX_REPAIR_TIMING_ITER)] || "-hold" in $args} {
      nh_flow_repair_timing_helper {*}$limits {*}$args
      return
    }
    set setup_limits [concat $limits -max_iterations $::env(MAX_REPAIR_TIMING_ITER)]
    if {"-setup" in $args} {
      nh_flow_repair_timing_helper {*}$setup_limits {*}$args
      return
    }
    nh_flow_repair_timing_helper {*}$setup_limits -setup {*}$args
    nh_flow_repair_timing_helper {*}$limits -hold {*}$args
  }
}
