`verilator_config

// Assertions are disabled by rst_n, which counts as a synchronous use of the
// asynchronous reset. No RTL samples rst_n in a clocked process.
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'rst_n'*"

// The package holds the constants of every unit and both builds, and a single
// build leaves some of them unused (the same-clock configurations are for tests).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gx_pkg.sv"

// Package helpers take the whole configuration struct or VC number and read only
// the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gx_pkg.sv" -match "*Bits of function variable are not used*"

// A reset synchronizer's output is an asynchronous reset downstream and is also
// sampled by the assertions of the logic it resets, in their disable clause.
lint_off -rule SYNCASYNCNET -file "*rtl/common/gx_sync.sv" -match "*Signal flopped as both synchronous and async: '*stage_q'*"

// The converters' assertions sample the raw port resets in their disable clause.
// No RTL samples them in a clocked process.
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*_rst_n'*"
