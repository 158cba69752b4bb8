# The top of the block with every unit as a black box, to be joined with the
# units' own netlists. Each unit instance is named u_ and the unit name
# without its nh_ prefix.
foreach unit $::env(NH_GLUE_UNITS) {
  set instance "u_[string range $unit 3 end]"
  set module "$unit\$$::env(DESIGN_NAME).$instance"
  yosys blackbox $module
  yosys rename $module $unit
  yosys chtype -set $unit "$::env(DESIGN_NAME)/$instance"
}
