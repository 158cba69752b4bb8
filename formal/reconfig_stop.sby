# Stopped threads of a reconfiguration (harness nh_fv_reconfig): during a
# change exactly the threads whose partition changes are stopped, and none
# outside a change. Unbounded proof by k-induction, strengthened by the
# harness invariants on the controller and by a model of the shadow and live
# configuration kept at the APB port, which are proved with it.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D CHECK_RECONFIG_STOP -f rtl/nh_smt.f nh_fv_reconfig.sv --top nh_fv_reconfig
prep -top nh_fv_reconfig

[files]
rtl ../rtl
nh_fv_reconfig.sv
