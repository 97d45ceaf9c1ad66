`verilator_config

// The package holds the constants of every build, and each build reads only
// some of them.
lint_off -rule UNUSEDPARAM -file "*/pd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pd_stats_pkg.sv"

// A fill literal that resets a wide table of the maximum build counts as a
// replication, and the limit is meant for replications written out by hand.
lint_off -rule WIDTHCONCAT -file "*" -match "*Replication of more that*"
