rtl/nh_pkg.sv
rtl/nh_sb.sv
formal/nh_fv_sb.sv
formal/sim/nh_fv_sb_tb.sv
