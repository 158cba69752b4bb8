# Yosys elaboration check: no latch, loop, undriven or multiply driven net
set top [lindex $argv 0]
set flist [lindex $argv 1]
set extra [lrange $argv 2 end]
yosys read_slang -D SYNTHESIS -f $flist {*}$extra --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
