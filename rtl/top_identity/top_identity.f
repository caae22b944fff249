// Top-identity engine, in compile order. Paths are relative to the repository root.
// Needs the shared package (rtl/pkg/pkg.f) and the common cells esk_first_set and esk_rr_arb.
rtl/top_identity/esk_top_identity_file.sv
rtl/top_identity/esk_top_identity_rescan.sv
rtl/top_identity/esk_top_identity.sv
