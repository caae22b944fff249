// Lint settings of the performance testbench (dv/perf/tb.f). Only Verilator reads them.
`verilator_config
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
// The class files: the lint pass does not follow uses of class members through handles, and
// the testbench reads the results of the last access from the module.
lint_off -rule UNUSEDSIGNAL -file "*dv/perf/*.svh"
// The agents' interfaces: the classes drive and read their signals through virtual interfaces,
// which the lint pass does not follow.
lint_off -rule UNUSEDSIGNAL -file "*dv/agents/*_if.sv"
lint_off -rule UNDRIVEN -file "*dv/agents/*_if.sv"
// The testbench top: clock phases, periods, reset times and the input edge's offset are random
// or set by plusargs; each delay has a nonzero lower bound.
lint_off -rule ZERODLY -file "*dv/perf/tb_aia_perf.sv"
// The stall scenario: the input edge's offset in the fabric cycle is random, from 1 ps.
lint_off -rule ZERODLY -file "*dv/perf/tb_aia_perf_ext_stall.svh"
