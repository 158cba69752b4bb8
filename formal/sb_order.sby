# Drain order of the store buffer: overlapping stores and sync stores of a
# thread perform in program order (nh_sb alone, harness nh_fv_sb). Unbounded
# proof by k-induction, strengthened by the harness invariants, which are
# proved with it.

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -D CHECK_SB_ORDER -f rtl/nh_smt.f nh_fv_sb.sv --top nh_fv_sb
prep -top nh_fv_sb

[files]
rtl ../rtl
nh_fv_sb.sv
