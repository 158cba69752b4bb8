# Physical register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model). Bounded proof:
# BMC to depth 16 from reset. The reset build of the free lists takes the
# first eight cycles, so renaming, commit and flushes are covered for about
# seven cycles. abc pdr and k-induction without strengthening did not finish
# in ten minutes.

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
