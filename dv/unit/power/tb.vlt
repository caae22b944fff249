// Lint settings of the power controller unit testbench (dv/unit/power/tb.f), read by the
// simulator's lint only.
`verilator_config
// The shared package holds every unit's constants; the power controller and its testbench use
// few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
// The testbench's delays come from random phases that may be zero; that is intended.
lint_off -rule ZERODLY -file "*dv/unit/power/tb_esk_power.sv"
// The status, wake and clock-gate outputs are not the subject of this testbench; they are
// connected and left unread.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/power/tb_esk_power.sv"
