# Reconfiguration bound through nh_regs, nh_reconfig, nh_sb and nh_freelist
# (harness nh_fv_reconfig), for an NH_COMMIT at any cycle. The invariants task
# proves the harness invariants by k-induction. The bound task assumes them and
# proves the bound by k-induction, which succeeds once the depth exceeds the
# longest run of busy cycles in which the count does not restart.

[tasks]
invariants
bound

[options]
mode prove
invariants: depth 4
bound: depth 20

[engines]
smtbmc bitwuzla

[script]
invariants: read_slang -D SYNTHESIS -D FORMAL -D CHECK_RECONFIG_INVARIANTS -f rtl/nh_smt.f nh_fv_reconfig.sv --top nh_fv_reconfig
bound: read_slang -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_reconfig.sv --top nh_fv_reconfig
prep -top nh_fv_reconfig

[files]
rtl ../rtl
nh_fv_reconfig.sv
