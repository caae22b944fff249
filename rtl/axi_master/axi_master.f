// AXI MSI master: external MSIs as AXI4 single-beat writes. Paths are relative to the
// repository root. Needs rtl/pkg/pkg.f and the common cells esk_fifo and esk_first_set.
rtl/axi_master/esk_axi_master.sv
