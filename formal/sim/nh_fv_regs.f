rtl/nh_pkg.sv
rtl/nh_rename_map.sv
rtl/nh_rename.sv
rtl/nh_freelist_class.sv
rtl/nh_freelist.sv
formal/nh_fv_regs.sv
formal/sim/nh_fv_regs_tb.sv
