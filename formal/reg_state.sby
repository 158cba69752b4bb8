# Physical register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model), in SMT2.
#
# Bounded proof: BMC to depth 16 from reset, about seven cycles of renaming,
# commits and flushes after the 8-cycle reset build. Two laps of a thread's
# 11-register SMT2 list are 22 pops of one class. A thread pops at most four
# registers of a class per four cycles (R1, R2, D, then commit frees its four
# ROB model entries for the next R1), so the 22nd pop lands in cycle 30 at the
# earliest and two laps need a depth of 31. BMC to that depth does not fit the
# CI budget: a cover search for 22 pops on this harness spent over a minute
# per step from step 27 on, against 190 s of CPU for the whole run at depth
# 16. k-induction fails its step from states in which the free lists, the
# rename maps and checkpoints and the ROB model disagree, and the invariants
# that tie them together have not been written.

[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
rtl ../rtl
nh_fv_regs.sv
