// Unit testbench of the MSI notifier: the shared package, the common cells found by module name
// in rtl/common/, the notifier and its testbench. Paths are relative to the repository root. The
// configuration comes from +define+ESK_DEFAULT_CFG.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
dv/unit/msi_notifier/tb.vlt
-f rtl/pkg/pkg.f
-y rtl/common
-f rtl/msi_notifier/msi_notifier.f
--timescale 1ns/1ps
dv/unit/msi_notifier/tb_esk_msi_notifier.sv
