// Unit testbench of the interrupt file bank: the shared package, the common cells found by
// module name in rtl/common/, the file bank and its testbench. Paths are relative to the
// repository root. The configuration comes from +define+ESK_DEFAULT_CFG.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
dv/unit/file_bank/tb.vlt
-f rtl/pkg/pkg.f
-y rtl/common
-f rtl/file_bank/file_bank.f
dv/unit/file_bank/tb_esk_file_bank.sv
