// Lint settings of the wired-source gateway unit testbench (dv/unit/gateway/tb.f), read by the
// simulator's lint only.
`verilator_config
// The shared package holds every unit's constants; the gateway and its testbench use few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
// Index arguments are 32-bit integers; with 32 sources only their low five bits select a source.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/gateway/tb_esk_gateway.sv" -match "*'k'*"
// The testbench's delays come from the planned times of each scenario and may be zero when the
// planned time is the current one; that is intended.
lint_off -rule ZERODLY -file "*dv/unit/gateway/tb_esk_gateway.sv"
