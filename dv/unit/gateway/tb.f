// Unit testbench of the wired-source gateway: the shared package, the common cells, the gateway
// and its testbench. Paths are relative to the repository root. The configuration comes from
// +define+ESK_DEFAULT_CFG.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
dv/unit/gateway/tb.vlt
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/gateway/gateway.f
dv/coverage/fsm/esk_fsm_cov_gateway_fab.sv
dv/coverage/fsm/esk_fsm_cov_gateway_aon.sv
dv/unit/gateway/tb_esk_gateway.sv
