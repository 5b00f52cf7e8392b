`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use beside the asynchronous reset of the same flops
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"

// The package holds the constants of every unit and testbench, and no
// single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/ym_pkg.sv"

// The configuration port's ready is the synchronized reset itself, so the
// reset net takes that port's name in the top level
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'pready_o'"
