// Lint settings of the hart CSR channel unit testbench (dv/unit/csr_channel/tb.f), read by the
// simulator build only.
`verilator_config
// The shared package holds every unit's constants; the testbench uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/esk_pkg.sv"
// The testbench's clock-edge processes update its reference model, its behavioural file bank
// and its monitors with blocking assignments in program order; every input of the channel is
// driven with a nonblocking one.
lint_off -rule BLKSEQ -file "*dv/unit/csr_channel/tb_esk_csr_channel.sv"
// Hart, file, identity and loop numbers are 32-bit integers of which a small configuration uses
// the low bits; the random fill words are wider than the payloads they fill.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csr_channel/tb_esk_csr_channel.sv"
// Clock periods, phases and reset times come from plusargs and the seed, so the delays are not
// constants.
lint_off -rule ZERODLY -file "*dv/unit/csr_channel/tb_esk_csr_channel.sv"
