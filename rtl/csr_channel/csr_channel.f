// Hart CSR channel: the engine's decode, the engine, the port arbiters, the claim port, the
// cluster quiesce sequence, the top.
// Needs rtl/pkg/pkg.f and the common cells (esk_sync, esk_rst_sync, esk_rst_req_sync,
// esk_first_set, esk_rr_arb, esk_cdc_req_rsp and its halves) before it. Paths are relative to
// the repository root.
rtl/csr_channel/esk_csr_decode.sv
rtl/csr_channel/esk_csr_engine.sv
rtl/csr_channel/esk_csr_arb_port.sv
rtl/csr_channel/esk_csr_claim_port.sv
rtl/csr_channel/esk_csr_quiesce.sv
rtl/csr_channel/esk_csr_channel.sv
