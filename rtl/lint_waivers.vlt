`verilator_config

// Each waiver has its reason in the comment above it.

// Assertions read the reset in disable iff at the clock, which Verilator takes
// for a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// Package constants also serve the formal build, the testbenches and the
// register header, so not every build reads each of them
lint_off -rule UNUSEDPARAM -file "*rtl/bfa_*pkg.sv"

// The node-set functions need the node count as a parameter, so they form a
// class inside the lock package, whose file is named after the package
lint_off -rule DECLFILENAME -file "*rtl/bfa_lock_pkg.sv" -match "*CLASS name: 'bfa_node_sets'*"
