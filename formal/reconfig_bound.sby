[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL  nh_pkg.sv nh_reconfig.sv nh_fv_reconfig.sv --top nh_fv_reconfig
prep -top nh_fv_reconfig

[files]
../rtl/nh_pkg.sv
../rtl/nh_reconfig.sv
nh_fv_reconfig.sv
