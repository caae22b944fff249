// tb_esk_idc: the IDC unit, its common cells and its unit testbench.
// Paths are relative to the repository root.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
-f rtl/pkg/pkg.f
rtl/common/esk_first_set.sv
rtl/common/esk_rr_arb.sv
-f rtl/idc/idc.f
--timescale 1ns/1ps
dv/unit/idc/tb.vlt
dv/unit/idc/tb_esk_idc.sv
