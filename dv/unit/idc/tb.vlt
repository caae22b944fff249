// Lint settings of the IDC unit testbench (dv/unit/idc/tb.f). Only Verilator reads them.
`verilator_config
// The testbench's integer locals (source, domain and IDC numbers) and its random words are wider
// than a configuration needs; the unused high bits depend on the configuration.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/idc/tb_esk_idc.sv"
// The testbench's clock-edge process updates its own model and monitor state with blocking
// assignments in program order; the stimulus drives every input at the falling edge.
lint_off -rule BLKSEQ -file "*dv/unit/idc/tb_esk_idc.sv"
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
