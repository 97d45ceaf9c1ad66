`verilator_config

// The package holds the constants of every build, and each build reads only
// some of them.
lint_off -rule UNUSEDPARAM -file "*/pd_pkg.sv"
