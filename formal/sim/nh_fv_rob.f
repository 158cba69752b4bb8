rtl/nh_pkg.sv
rtl/nh_ram_1r1w.sv
rtl/nh_rob_commit.sv
rtl/nh_rob.sv
formal/nh_fv_rob.sv
formal/sim/nh_fv_rob_tb.sv
