# Register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model), in SMT2.
#
# Bounded proof: BMC to depth 16 from reset, about seven cycles of renaming,
# commits and flushes after the 8-cycle reset build. A release reaches the
# push stage at step 16, one step past this depth, so only the Verilator run
# and make formal-deep check a register there.
#
# With bitwuzla the check that each free register is in its list (free_ok)
# fits in this run. Yices needed over 20 minutes for step 15 with it.
# The strengthening invariants are asserted only with -D NH_FV_REG_INVARIANTS,
# because no induction with them has closed and they slow the BMC down.

[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 -D SYNTHESIS -D FORMAL -f rtl/nh_smt.f nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
rtl ../rtl
nh_fv_regs.sv
