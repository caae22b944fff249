// MSI notifier. Paths are relative to the repository root.
// Needs rtl/pkg/pkg.f and the common cells esk_fifo, esk_first_set and esk_rr_arb.
rtl/msi_notifier/esk_msi_notifier_addr_dec.sv
rtl/msi_notifier/esk_msi_notifier_scan.sv
rtl/msi_notifier/esk_msi_notifier_tags.sv
rtl/msi_notifier/esk_msi_notifier_form.sv
rtl/msi_notifier/esk_msi_notifier_ext.sv
rtl/msi_notifier/esk_msi_notifier_defer.sv
rtl/msi_notifier/esk_msi_notifier_mask.sv
rtl/msi_notifier/esk_msi_notifier_gm.sv
rtl/msi_notifier/esk_msi_notifier_queue.sv
rtl/msi_notifier/esk_msi_notifier_launch.sv
rtl/msi_notifier/esk_msi_notifier_issue.sv
rtl/msi_notifier/esk_msi_notifier.sv
