// MSI ingress: the IMSIC aperture subordinate. Paths are relative to the repository root.
// Needs rtl/pkg/pkg.f and the common cells esk_fifo, esk_first_set and esk_rr_arb.
rtl/msi_ingress/esk_msi_ingress_addr_dec.sv
rtl/msi_ingress/esk_msi_ingress_next_addr.sv
rtl/msi_ingress/esk_msi_ingress_wbuf.sv
rtl/msi_ingress/esk_msi_ingress_rd.sv
rtl/msi_ingress/esk_msi_ingress_bank_q.sv
rtl/msi_ingress/esk_msi_ingress.sv
