// Delivery router: notifier messages to the direct channel or the AXI master. Paths are
// relative to the repository root. Needs rtl/pkg/pkg.f and the common cells esk_fifo and
// esk_credit_cnt.
rtl/delivery_router/esk_delivery_router.sv
