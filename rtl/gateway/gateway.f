// Wired-source gateway: the two slices, then the top module. Paths are relative to the
// repository root. Needs rtl/pkg/pkg.f and the common cell esk_sync.
rtl/gateway/esk_gateway_fab.sv
rtl/gateway/esk_gateway_aon.sv
rtl/gateway/esk_gateway.sv
