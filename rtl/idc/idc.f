// Interrupt delivery controllers, in compile order. Paths are relative to the repository root.
// Needs the shared package (rtl/pkg/pkg.f) and the common cells esk_first_set and esk_rr_arb.
rtl/idc/esk_idc_min8.sv
rtl/idc/esk_idc_snap.sv
rtl/idc/esk_idc_any.sv
rtl/idc/esk_idc_tree.sv
rtl/idc/esk_idc_dom.sv
rtl/idc/esk_idc.sv
