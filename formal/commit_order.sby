# Per-thread commit order of the ROB (nh_rob alone, harness nh_fv_rob).
# Bounded proof: BMC to depth 9 from reset. abc pdr and k-induction without
# strengthening did not finish in ten minutes.

[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_rob.sv --top nh_fv_rob
prep -top nh_fv_rob

[files]
rtl ../rtl
nh_fv_rob.sv
