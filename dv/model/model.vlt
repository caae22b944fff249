// Lint settings of the reference model self-test (dv/model/model.f). Only Verilator reads them;
// other tools skip this file's body.
`ifdef VERILATOR
`verilator_config
// The shared package holds every unit's constants (IDC offsets, select limits, field widths);
// the reference model uses only some of them, so the unused ones are not a defect here.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
`endif
