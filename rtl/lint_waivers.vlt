`verilator_config

// Assertions name rst_ni in disable iff, which Verilator counts as a
// synchronous use beside the asynchronous reset of the same flops
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"

// The package holds the constants of every unit and testbench, and no
// single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/ym_pkg.sv"

// The synchronized reset also drives the ready outputs of the link and
// configuration ports, which counts as a synchronous use of the reset net
lint_off -rule SYNCASYNCNET -file "*" -match "*u_reset_sync.sync_q'"

// The jet slot functions read only the collection caps of the size struct
lint_off -rule UNUSEDSIGNAL -file "*/ym_pkg.sv" -match "*function variable*'cfg'*"

