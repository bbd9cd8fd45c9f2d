`verilator_config
// Unused package members are expected: every unit imports the whole package
lint_off -rule UNUSEDPARAM -file "*/rks_pkg.sv"
