// Lint settings of the MSI notifier unit testbench (dv/unit/msi_notifier/tb.f). Only Verilator
// reads them.
`verilator_config
// The testbench's source, domain and tag arguments are 32-bit integers of which small
// configurations use the low bits, its target argument is read by fields (bit 11 is read-only
// zero), and its handshake stall counters are updated through a function's inout argument,
// which Verilator does not count as a read.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/msi_notifier/tb_esk_msi_notifier.sv"
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
