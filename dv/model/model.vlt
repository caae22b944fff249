// Lint settings of the reference model self-test (dv/model/model.f). Only Verilator reads them;
// other tools skip this file's body.
`ifdef VERILATOR
`verilator_config
// The model takes from the shared package only the configuration struct and the port structs;
// the package's other constants and functions are the design's and are unused here by intent.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
`endif
