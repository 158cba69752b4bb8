# Physical register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model), in SMT2.
#
# Bounded proof: BMC to depth 16 from reset, about seven cycles of renaming,
# commits and flushes after the 8-cycle reset build. Two laps of a thread's
# 11-register SMT2 list are 22 pops of one class, at most four per group.
# Cover traces put a thread's first pop in cycle 12 and its next group's pops
# in cycle 15, so the 22nd pop comes in cycle 27 at the earliest and two laps
# need a depth of 28. The SMT1 list of 23 registers is not in the harness.
# BMC to depth 28 does not fit the CPU budget of make formal: a cover search
# spent over five minutes on step 28 alone.
#
# The harness also holds strengthening invariants over the list pointers and
# contents, the releases in the count and push stages, the reference counts,
# the rename maps, checkpoints and snapshots, and the ROB model, which the
# Verilator run checks. With them, k-induction over one step had no answer
# after 16 CPU-minutes with yices, tried before the push stage was added, so
# they are asserted here only with -D NH_FV_REG_INVARIANTS and are not part of
# this run.

[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
rtl ../rtl
nh_fv_regs.sv
