`verilator_config
// The package holds constants for every unit and the testbench, so each
// elaborated unit leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*lbo_pkg.sv"
