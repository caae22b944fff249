// Control and status page. Paths are relative to the repository root. Needs rtl/pkg/pkg.f.
rtl/csp/esk_csp.sv
