rtl/nh_pkg.sv
rtl/nh_reconfig.sv
formal/nh_fv_reconfig.sv
formal/sim/nh_fv_reconfig_tb.sv
