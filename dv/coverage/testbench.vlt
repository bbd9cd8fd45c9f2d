`verilator_config
// Count lines of the RTL only. The cover groups and the cover properties of
// tb_top stay, while the testbench classes, unit benches and checkers get no
// counters, because the report reads rtl/ alone and the counters slow their
// builds and runs.
coverage_off -file "*dv/top/rks_tb_*.svh"
coverage_off -file "*dv/top/rks_tb_pkg.sv"
coverage_off -file "*dv/top/rks_tb_if.sv"
coverage_off -file "*dv/unit/*"
coverage_off -file "*formal/*"
coverage_off -file "*verilated_std.sv"
