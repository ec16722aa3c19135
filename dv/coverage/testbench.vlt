// =============================================================================
// testbench.vlt : coverage off outside the RTL and the checkers
// =============================================================================

`verilator_config

coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
