// Lint settings of the top-level testbench (dv/tb/tb.f). Only Verilator reads them.
`verilator_config
// The class files: the lint pass does not follow uses of class members through handles and
// virtual interfaces, nor into covergroups (whose generated members it also reports), and the
// tests keep outputs of the environment's methods that the scoreboard has already compared.
lint_off -rule UNUSEDSIGNAL -file "*dv/*.svh"
// The agents' interfaces: the classes drive and read their signals through virtual interfaces,
// which the lint pass does not follow.
lint_off -rule UNUSEDSIGNAL -file "*dv/agents/*_if.sv"
lint_off -rule UNDRIVEN -file "*dv/agents/*_if.sv"
// The testbench top: clock phases, periods and reset times are random or set by plusargs;
// none of them is zero.
lint_off -rule ZERODLY -file "*dv/tb/tb_aia_top.sv"
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
// The reset driver and the environment's reset_block: reset times are random or given by the
// test, and each delay is at least 1 ps.
lint_off -rule ZERODLY -file "*dv/agents/reset/esk_rst_driver.svh"
lint_off -rule ZERODLY -file "*dv/env/esk_env.svh"
