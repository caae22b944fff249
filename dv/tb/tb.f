// tb_aia_top: the design, the reference model and the top-level verification environment.
// Paths are relative to the repository root. Times are in picoseconds.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
-f rtl/esk_aia.f
--timescale 1ps/1ps
dv/tb/tb.vlt
+incdir+dv/model
+incdir+dv/agents
+incdir+dv/agents/axi
+incdir+dv/agents/wires
+incdir+dv/agents/csr
+incdir+dv/agents/lines
+incdir+dv/agents/probe
+incdir+dv/agents/reset
+incdir+dv/agents/clock
+incdir+dv/agents/qchannel
+incdir+dv/agents/wake
+incdir+dv/scoreboard
+incdir+dv/coverage
+incdir+dv/env
+incdir+dv/tests
dv/model/esk_model_pkg.sv
dv/agents/axi/esk_axi_if.sv
dv/agents/wires/esk_wires_if.sv
dv/agents/csr/esk_csr_if.sv
dv/agents/lines/esk_lines_if.sv
dv/agents/probe/esk_probe_if.sv
dv/agents/reset/esk_rst_if.sv
dv/agents/clock/esk_clk_if.sv
dv/agents/qchannel/esk_qch_if.sv
dv/agents/wake/esk_wake_if.sv
dv/agents/probe/esk_pwr_if.sv
dv/assertions/esk_pwr_checker.sv
dv/assertions/esk_clk_gate_checker.sv
dv/env/esk_dv_pkg.sv
dv/tests/esk_dv_test_pkg.sv
dv/tb/tb_aia_top.sv
-f dv/coverage/fsm/fsm.f
// The bare-metal driver and its DPI-C bridge (the test driver); compiled as C++ by Verilator.
sw/esk_aia_drv.c
dv/sw/esk_drv_dpi.c
