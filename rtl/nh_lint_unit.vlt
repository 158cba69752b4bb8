`verilator_config
// A unit linted on its own uses only part of the package
lint_off -rule UNUSEDPARAM -file "*rtl/nh_pkg.sv"
