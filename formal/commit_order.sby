# Per-thread commit order of the ROB (nh_rob alone, harness nh_fv_rob), in
# SMT1 or SMT2 at the proof size, held from reset. Unbounded proof by
# k-induction, strengthened by the harness invariants on the ROB pointers,
# entry flags, payload RAM and commit window, which are proved with it.
# bitwuzla closes the step, where yices did not finish in ten minutes because
# of the payload RAM.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_rob.sv --top nh_fv_rob
prep -top nh_fv_rob

[files]
rtl ../rtl
nh_fv_rob.sv
