# Physical register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model), in SMT2.
#
# Bounded proof: BMC to depth 16 from reset, about seven cycles of renaming,
# commits and flushes after the 8-cycle reset build. Two laps of a thread's
# 11-register SMT2 list are 22 pops of one class, at most four per group.
# Cover traces put a thread's first pop in cycle 12 and its next group's pops
# in cycle 15, so the 22nd pop comes in cycle 27 at the earliest (a cover
# search found none up to step 27) and two laps need a depth of 28. BMC to
# that depth does not fit the CI budget: the cover search spent over five
# minutes on step 28 alone, against about 250 s of CPU for the whole run at depth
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
