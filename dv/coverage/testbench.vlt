// =============================================================================
// testbench.vlt : line and branch coverage of the RTL only
// =============================================================================

`verilator_config

// Checker cover points stay, only their lines and branches are left out
coverage_off -file "*dv/checkers/*"
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*verilated_std.sv"
