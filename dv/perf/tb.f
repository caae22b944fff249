// tb_aia_perf: the design and the performance testbench. Paths are relative to the repository
// root. Times are in picoseconds.
-f rtl/esk_aia.f
--timescale 1ps/1ps
dv/perf/tb_aia_perf.vlt
+incdir+dv/perf
dv/agents/axi/esk_axi_if.sv
dv/agents/csr/esk_csr_if.sv
dv/agents/lines/esk_lines_if.sv
dv/perf/esk_perf_pkg.sv
dv/perf/tb_aia_perf.sv
