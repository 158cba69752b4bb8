# The reg_state BMC to depth 28, outside make formal. Two laps of a thread's
# 11-register SMT2 list are 22 pops of one class, and the 22nd pop comes in
# cycle 27 at the earliest, so this depth covers two laps after the reset
# build.
#
# Bitwuzla is the fastest engine here by far: it clears step 15 in about
# 30 s where yices needed 24 minutes. Steps past 16 still take several times
# longer each than the one before, so no run has reached depth 28.

[options]
mode bmc
depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
rtl ../rtl
nh_fv_regs.sv
