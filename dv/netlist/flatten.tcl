# Flat gate netlist in the logic functions of the ASAP7 liberty, for Verilator
yosys -import

set out [lindex $argv 0]
set lib_dir [lindex $argv 1]
set top [lindex $argv 2]
set netlists [lrange $argv 3 end]

# Cell functions. The clock-gate cells have no function in the liberty and are
# skipped, so a netlist that uses one fails the hierarchy check below.
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty -ignore_miss_func [glob $lib_dir/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*]
}
read_liberty -lib $lib_dir/fakeregfile_64x64.lib

foreach netlist $netlists {
  read_verilog $netlist
}
hierarchy -check -top $top

setattr -mod -unset keep_hierarchy
flatten
select -assert-none t:*_ASAP7_75t_R
opt_clean -purge
# Tcl has its own rename, so this one goes through the yosys command
yosys rename $top ${top}_gates
write_verilog -noattr $out
