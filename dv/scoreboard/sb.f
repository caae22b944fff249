// tb_esk_scoreboard: the scoreboard's self-test, without the design. Paths are relative to the
// repository root. Times are in picoseconds.
-f rtl/pkg/pkg.f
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
+incdir+dv/scoreboard
+incdir+dv/coverage
+incdir+dv/env
dv/model/esk_model_pkg.sv
dv/agents/axi/esk_axi_if.sv
dv/agents/wires/esk_wires_if.sv
dv/agents/csr/esk_csr_if.sv
dv/agents/lines/esk_lines_if.sv
dv/agents/probe/esk_probe_if.sv
dv/agents/reset/esk_rst_if.sv
dv/env/esk_dv_pkg.sv
dv/scoreboard/tb_esk_scoreboard.sv
