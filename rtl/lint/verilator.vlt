`verilator_config

// Package constants also serve the testbench and units that do not use them all
lint_off -rule UNUSEDPARAM -file "*rtl/gi_pkg.sv"

// The last stage of the reset synchronizer is a flop that drives every asynchronous reset. The
// assertions disable on that reset and the correction arbiter gates its grants with it, which
// the linter counts as synchronous uses of the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/common/gi_rst_sync.sv"
