# 360 MHz, one clock; ASAP7 time unit is the picosecond
set clk_name clk_i
set clk_period 2778
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks $clk_name]

# The inputs come from flops of the neighbouring units on the same clock tree,
# so for hold their launch edge is taken as no earlier than the earliest clock
# arrival at any register of this unit. The minimum input delay is timed
# against a virtual clock whose source latency syn/pnr_repair.tcl sets to that
# arrival after clock-tree synthesis, and syn/pnr_figures.tcl lowers it if the
# routed tree is faster. A source latency is used because the later stages
# propagate every clock, which drops an ideal network latency.
#
# The maximum input delay stays on the ideal clk_i, as before. The sending
# unit's output check already charges its launch flop's insertion delay, so
# charging it again here would count it twice across the boundary.
create_clock -name clk_io -period $clk_period
set_clock_uncertainty 50 [get_clocks clk_io]

# The reset is asynchronous and its release is synchronised outside the block
set_false_path -from [get_ports rst_ni]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock $clk_name $data_inputs
set_input_delay -min $input_min -clock clk_io -add_delay $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# A part laid out on its own may carry a port-to-port budget from the joined
# block (see syn/through_sdc.py)
if {[info exists ::env(NH_THROUGH_SDC)] && $::env(NH_THROUGH_SDC) ne ""} {
  source $::env(NH_THROUGH_SDC)
}
