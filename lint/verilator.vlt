`verilator_config
// Every waiver names its rule and scope, with its reason on the line above.

// Assertions stop under reset through disable iff on rst_ni, which Verilator
// counts as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"

// The package holds the constants of every unit, and a build need not read
// all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rdg_pkg.sv"
