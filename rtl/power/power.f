// Power and quiesce controller: the five slices, then the top module. Paths are relative to the
// repository root. Needs rtl/pkg/pkg.f and the common cells esk_sync and esk_clk_gate.
rtl/power/esk_power_aon.sv
rtl/power/esk_power_sleep.sv
rtl/power/esk_power_wake.sv
rtl/power/esk_power_fab.sv
rtl/power/esk_power_cluster.sv
rtl/power/esk_power.sv
