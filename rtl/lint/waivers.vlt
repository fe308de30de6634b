`verilator_config

// The package serves both builds and every unit, so any one top leaves some
// of its constants and some bits of helper-function arguments unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/lse_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lse_pkg.sv"

// The synchronizer's second stage drives the fabric's asynchronous reset while
// its first stage is sampled by the second, which is the intended structure.
lint_off -rule SYNCASYNCNET -file "*rtl/common/lse_reset_sync.sv"
