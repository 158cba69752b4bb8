[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -D CHECK_STORE_CONSERVATION nh_pkg.sv nh_sb.sv nh_fv_sb.sv --top nh_fv_sb
prep -top nh_fv_sb

[files]
../rtl/nh_pkg.sv
../rtl/nh_sb.sv
nh_fv_sb.sv
