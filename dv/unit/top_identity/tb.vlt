// Lint settings of the top-identity unit testbench (dv/unit/top_identity/tb.f). Only Verilator
// reads them.
`verilator_config
// The testbench's integer locals (file, row, bank and hart numbers) and its random noise words
// are wider than a configuration needs; the unused high bits depend on the configuration.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/top_identity/tb_esk_top_identity.sv"
// The testbench's clock-edge process updates its own model and monitor state with blocking
// assignments in program order; every input of the engine is driven with a nonblocking one.
lint_off -rule BLKSEQ -file "*dv/unit/top_identity/tb_esk_top_identity.sv"
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
