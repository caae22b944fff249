// tb_esk_top_identity: the top-identity engine, its common cells and its unit testbench.
// Paths are relative to the repository root.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
-f rtl/pkg/pkg.f
rtl/common/esk_first_set.sv
rtl/common/esk_rr_arb.sv
-f rtl/top_identity/top_identity.f
--timescale 1ns/1ps
dv/unit/top_identity/tb.vlt
dv/unit/top_identity/tb_esk_top_identity.sv
