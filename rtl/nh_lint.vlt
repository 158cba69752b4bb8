`verilator_config
// The proof-size configuration is used only by the proof-size build
lint_off -rule UNUSEDPARAM -file "*rtl/nh_pkg.sv" -match "*NhCfgProof*"
