// ============================================================================
// dv/lint/verilator.vlt  Verilator lint waivers
// ============================================================================
`verilator_config

// A file waiver alone covers only the first inclusion of a header, so every
// waiver also carries -match.

// ----------------------------------------------------------------------------
// Design
// ----------------------------------------------------------------------------
// The shared localparam headers are included whole into every module, so
// most of their names go unused in any one module.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The reset synchronizers in the common wrappers flop the reset that they
// then release asynchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/common/*" -match "*"

// ----------------------------------------------------------------------------
// Verification
// ----------------------------------------------------------------------------
// Checkers are bound with the full port list of their unit and look at only
// part of it, and testbenches leave some model and stimulus fields unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "*"
lint_off -rule UNUSEDPARAM -file "*dv/*" -match "*"

// Testbench classes are declared in the file of the testbench or package
// that uses them.
lint_off -rule DECLFILENAME -file "*dv/*" -match "*"
