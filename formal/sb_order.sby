# Drain order of the store buffer: overlapping stores and sync stores of a
# thread perform in program order (nh_sb alone, harness nh_fv_sb).
# Bounded proof: BMC to depth 8 from reset, so every trace of up to eight
# cycles. PDR and k-induction did not finish within the time budget.

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D CHECK_SB_ORDER -f rtl/nh_smt.f nh_fv_sb.sv --top nh_fv_sb
prep -top nh_fv_sb

[files]
rtl ../rtl
nh_fv_sb.sv
