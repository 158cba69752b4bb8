# Physical register states across rename and the free lists (nh_rename and
# nh_freelist, harness nh_fv_regs with an in-order ROB model). Bounded proof:
# BMC to depth 14 from reset. The reset build of the free lists takes the
# first nine cycles, so renaming is covered for about five cycles.

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL nh_pkg.sv nh_rename_map.sv nh_rename.sv nh_freelist_class.sv nh_freelist.sv nh_fv_regs.sv --top nh_fv_regs
prep -top nh_fv_regs

[files]
../rtl/nh_pkg.sv
../rtl/nh_rename_map.sv
../rtl/nh_rename.sv
../rtl/nh_freelist_class.sv
../rtl/nh_freelist.sv
nh_fv_regs.sv
