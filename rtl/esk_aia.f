// Esker-AIA: the whole design, in compile order. Paths are relative to the repository root.
// Shared definitions, then the common cells, then the units in build order, then the top level.
-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/msi_ingress/msi_ingress.f
-f rtl/file_bank/file_bank.f
-f rtl/top_identity/top_identity.f
-f rtl/csr_channel/csr_channel.f
-f rtl/gateway/gateway.f
-f rtl/aplic/aplic.f
-f rtl/msi_notifier/msi_notifier.f
-f rtl/delivery_router/delivery_router.f
-f rtl/axi_master/axi_master.f
-f rtl/power/power.f
-f rtl/csp/csp.f
-f rtl/idc/idc.f
-f rtl/top/top.f
