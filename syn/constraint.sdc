# 360 MHz, one clock; ASAP7 time unit is the picosecond
set clk_name clk_i
set clk_period 2778
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks $clk_name]

# The inputs are launched by flops of the neighbouring units, which hang on
# the same clock tree as this unit's own. We time them against a virtual
# clock, clk_io, so that after clock-tree synthesis syn/pnr_repair.tcl can
# give it a source latency equal to the earliest clock arrival it measures at
# any register of the unit (and syn/pnr_figures.tcl lowers it again if the
# routed tree is faster). Before that the latency is zero and the inputs are
# timed exactly as against clk_i. Both input delays refer to clk_io, so the
# hold check sees the 50 ps after the earliest launch edge, and the setup check
# counts the 1000 ps from a launch edge that is no earlier than the ideal one.
# A source latency is used because the later stages propagate every clock and
# so drop any ideal network latency.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty 50 [get_clocks clk_io]

# The reset is asynchronous and its release is synchronised outside the block
set_false_path -from [get_ports rst_ni]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock clk_io $data_inputs
set_input_delay -min $input_min -clock clk_io $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# A part laid out on its own may carry a port-to-port budget from the joined
# block (see syn/through_sdc.py)
if {[info exists ::env(NH_THROUGH_SDC)] && $::env(NH_THROUGH_SDC) ne ""} {
  source $::env(NH_THROUGH_SDC)
}
