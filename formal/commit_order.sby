# Per-thread commit order of the ROB (nh_rob alone, harness nh_fv_rob).
# Bounded proof: BMC to depth 7 from reset. PDR did not finish within the
# time budget.

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL  nh_pkg.sv nh_ram_1r1w.sv nh_rob_commit.sv nh_rob.sv nh_fv_rob.sv --top nh_fv_rob
prep -top nh_fv_rob

[files]
../rtl/nh_pkg.sv
../rtl/nh_ram_1r1w.sv
../rtl/nh_rob_commit.sv
../rtl/nh_rob.sv
nh_fv_rob.sv
