# Store conservation in the store buffer: every enqueued store is sent to the
# cache once, intact, and none is sent that was never enqueued (nh_sb alone,
# harness nh_fv_sb). Bounded proof: BMC to depth 8 from reset. PDR and
# k-induction did not finish within the time budget.

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D CHECK_STORE_CONSERVATION -f rtl/nh_smt.f nh_fv_sb.sv --top nh_fv_sb
prep -top nh_fv_sb

[files]
rtl ../rtl
nh_fv_sb.sv
