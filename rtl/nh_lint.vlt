`verilator_config
// The proof-size configuration is used only by the proof-size build
lint_off -rule UNUSEDPARAM -file "*rtl/nh_pkg.sv" -match "*NhCfgProof*"
// The reset also appears in the disable iff clause of every concurrent assertion
lint_off -rule SYNCASYNCNET
