// Waivers of `make lint` (the -Wall lint run).
//
// Every waiver in this file names the rule, the file and, where possible, the signal it applies
// to, and carries a comment that gives the reason. A waiver is never added to silence a warning
// that points at a real defect: fix the RTL instead.
`verilator_config

// esk_pkg defines the whole register map and every encoding of the specification, shared by
// the RTL, the reference model and the tests; constants that only the model, the tests or a
// unit not yet built read are unused in the design alone.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
