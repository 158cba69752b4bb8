rtl/nh_pkg.sv
rtl/nh_regs.sv
rtl/nh_reconfig.sv
rtl/nh_rename.sv
rtl/nh_freelist.sv
rtl/nh_rob.sv
rtl/nh_recover.sv
rtl/nh_sched.sv
rtl/nh_replay.sv
rtl/nh_lq.sv
rtl/nh_sq.sv
rtl/nh_sb.sv
rtl/nh_smt.sv
