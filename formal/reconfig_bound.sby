# Reconfiguration bound of nh_reconfig (harness nh_fv_reconfig). Bounded
# proof: BMC to depth 263 from reset, which covers the reset build and a change
# committed in the first few cycles after it. A violation needs 257 busy
# cycles, so shorter traces show nothing. PDR did not finish within the time
# budget.

[options]
mode bmc
depth 263

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_reconfig.sv --top nh_fv_reconfig
prep -top nh_fv_reconfig

[files]
rtl ../rtl
nh_fv_reconfig.sv
