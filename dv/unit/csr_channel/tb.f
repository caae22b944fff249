// Unit testbench of the hart CSR channel: the shared package, the common cells, the channel and
// its testbench. Paths are relative to the repository root. The configuration comes from
// +define+ESK_DEFAULT_CFG; +define+TB_HART_XLEN=<32|64> overrides its HartXlen.
// Coverage counts the design only (dv/coverage/coverage.vlt).
dv/coverage/coverage.vlt
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csr_channel/csr_channel.f
--timescale 1ns/1ps
dv/unit/csr_channel/tb.vlt
dv/coverage/fsm/esk_fsm_cov_csr_quiesce.sv
dv/coverage/fsm/esk_fsm_cov_csr_engine.sv
dv/unit/csr_channel/tb_esk_csr_channel.sv
