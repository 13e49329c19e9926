`verilator_config

// The package holds the constants of every unit and both builds, and a single
// build leaves some of them unused (the same-clock configurations are for tests).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gx_pkg.sv"

// Package helpers take the whole configuration struct or VC number and read only
// the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gx_pkg.sv" -match "*Bits of function variable are not used*"

// Reset nets that clear registers are also sampled by assertions, in their
// disable clauses, which lint counts as a synchronous use. These three waivers
// hold only where assertions are compiled. The pass with SYNTHESIS defined has
// no assertions and runs without them, so it reports any reset net that logic
// samples.
`ifndef SYNTHESIS
// The mesh and common lint tops take rst_n straight to their registers
lint_off -rule SYNCASYNCNET -file "*dv/lint/gx_lint_*.sv" -match "*Signal flopped as both synchronous and async: 'rst_n'*"

// Outputs of the reset synchronizers
lint_off -rule SYNCASYNCNET -file "*rtl/common/gx_rst_sync.sv" -match "*Signal flopped as both synchronous and async: '*.out_q'*"

// The raw port resets, and the converter resets made from them
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*_rst_n'*"
`endif
