# One-step induction of reg_state with the strengthening invariants, outside
# make formal. The base case passes, but no induction step has closed yet.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FORMAL -D NH_FV_REG_INVARIANTS -f rtl/nh_smt.f nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
rtl ../rtl
nh_fv_regs.sv
