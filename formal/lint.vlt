`verilator_config

// The package serves both builds and every unit, so any one harness leaves
// some of its constants and helper-function bits unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/lse_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/lse_pkg.sv"

// The first cycle of a proof is in reset through the initial value of start_q,
// which the prover honours.
lint_off -rule PROCASSINIT -file "*formal/common/*_formal.sv"
lint_off -rule PROCASSINIT -file "*formal/xp/lse_xp_formal.sv"
lint_off -rule PROCASSINIT -file "*formal/sva/tb_formal_sva.sv"

// One reset drives the unit's asynchronous reset and the synchronous models
// of the harness or testbench.
lint_off -rule SYNCASYNCNET -file "*formal/*"

// Each proof compiles one group of properties, so the state of the other
// groups is unused, and so are the crosspoint outputs no proof observes.
lint_off -rule UNUSEDSIGNAL -file "*formal/xp/lse_xp_formal.sv"
lint_off -rule UNUSEDSIGNAL -file "*formal/sva/formal_sva_xp.sv"

// Routing models ignore the reserved bit of the target, the testbench drains
// its link buffer without reading it, and position compares are constant at
// column or row 0.
lint_off -rule UNUSEDSIGNAL -file "*formal/sva/lse_xp_sva.sv" -match "*target*"
lint_off -rule UNUSEDSIGNAL -file "*formal/sva/tb_formal_sva.sv" -match "*link_rd_data*"
lint_off -rule UNSIGNED -file "*formal/xp/lse_xp_formal.sv"
lint_off -rule UNSIGNED -file "*formal/sva/lse_xp_sva.sv"

// The random port pick of a marked flit loops on $urandom until it finds a
// present device, which is the intended side effect.
lint_off -rule SIDEEFFECT -file "*formal/sva/formal_sva_traffic.sv"
