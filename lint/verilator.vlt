`verilator_config
// The package holds constants for every unit and the testbench, so each
// elaborated unit leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*lbo_pkg.sv"
// The wrapper acts on the error kind and bit alone. The decoder's syndrome
// output is kept for its own unit test.
lint_off -rule UNUSEDSIGNAL -file "*lbo_ram_ecc.sv" -match "*'syndrome'*"
