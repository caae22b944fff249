// Waivers of `make lint` (the -Wall lint run).
//
// Every waiver in this file names the rule, the file and, where possible, the signal it applies
// to, and carries a comment that gives the reason. A waiver is never added to silence a warning
// that points at a real defect: fix the RTL instead. There are no waivers yet.
`verilator_config
