// Unit testbench of the power and quiesce controller with the wired-source gateway: the shared
// package, the common cells, the gateway, the power controller and the testbench. Paths are
// relative to the repository root. The configuration comes from +define+ESK_DEFAULT_CFG.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
--timescale 1ns/1ps
dv/unit/power/tb.vlt
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/gateway/gateway.f
-f rtl/power/power.f
dv/coverage/fsm/esk_fsm_cov_gateway_fab.sv
dv/coverage/fsm/esk_fsm_cov_gateway_aon.sv
dv/coverage/fsm/esk_fsm_cov_power_aon.sv
dv/coverage/fsm/esk_fsm_cov_power_fab.sv
dv/coverage/fsm/esk_fsm_cov_power_sleep.sv
dv/coverage/fsm/esk_fsm_cov_power_wake.sv
dv/unit/power/tb_esk_power.sv
