// Lint settings of the file-bank unit testbench (dv/unit/file_bank/tb.f). Only Verilator reads
// them.
`verilator_config
// The testbench's operation record carries the fields of every kind of operation (set, CSR,
// rescan) and its helpers take it whole, each reading the fields of its kind; loop and index
// variables are 32-bit integers of which small configurations use the low bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/file_bank/tb_esk_file_bank.sv"
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
