`default_nettype none
// esk_cdc_req_rsp: asynchronous request/response crossing, one transaction outstanding.
//
// Function: esk_cdc_req_rsp_src (src_clk_i) and esk_cdc_req_rsp_dst (dst_clk_i), meeting only
// through async_*: a held request payload with a request toggle, and a held response payload
// with a response toggle (two-phase handshake). Only the toggles are synchronized.
// Latency: dst_req_valid_o rises SyncStages dst_clk_i edges after the src_clk_i edge that
// accepted the request; src_rsp_valid_o rises SyncStages src_clk_i edges after the dst_clk_i
// edge that accepted the response (each one edge more when a synchronizer resolves late).
// Handshakes: valid/ready on all four channels; src_req_ready_o = src_idle_o (one outstanding).
// Constraints: datapath-only max delay of one dst_clk_i period from async_req_data (i_src) to
// every dst_clk_i flop, and of one src_clk_i period from async_rsp_data (i_dst) to every
// src_clk_i flop; the same on each toggle into its synchronizer's first stage.
// Reset rule: both sides are reset together: src_rst_ni and dst_rst_ni are asserted from one
// source (assertion skew below SyncStages - 1 periods of either clock) and released by their
// own esk_rst_sync. An outstanding transaction is then lost on both sides and none appears
// after reset. Resetting one side alone, even when both are idle, can present a request or a
// response that was never issued; to keep a transaction, drain first (src_idle_o && dst_idle_o
// with nothing in flight) and then reset both.
module esk_cdc_req_rsp #(
    parameter type         req_t      = logic,
    parameter type         rsp_t      = logic,
    parameter int unsigned SyncStages = 2
) (
    // Requester side (src_clk_i domain)
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  req_t src_req_i,
    input  logic src_req_valid_i,
    output logic src_req_ready_o,
    output rsp_t src_rsp_o,
    output logic src_rsp_valid_o,
    input  logic src_rsp_ready_i,
    output logic src_idle_o,
    // Responder side (dst_clk_i domain)
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output req_t dst_req_o,
    output logic dst_req_valid_o,
    input  logic dst_req_ready_i,
    input  rsp_t dst_rsp_i,
    input  logic dst_rsp_valid_i,
    output logic dst_rsp_ready_o,
    output logic dst_idle_o
);

  // Asynchronous signals between the halves.
  logic async_req_toggle;
  req_t async_req_data;
  logic async_rsp_toggle;
  rsp_t async_rsp_data;

  esk_cdc_req_rsp_src #(
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .SyncStages(SyncStages)
  ) i_src (
      .src_clk_i         (src_clk_i),
      .src_rst_ni        (src_rst_ni),
      .src_req_i         (src_req_i),
      .src_req_valid_i   (src_req_valid_i),
      .src_req_ready_o   (src_req_ready_o),
      .src_rsp_o         (src_rsp_o),
      .src_rsp_valid_o   (src_rsp_valid_o),
      .src_rsp_ready_i   (src_rsp_ready_i),
      .src_idle_o        (src_idle_o),
      .async_req_toggle_o(async_req_toggle),
      .async_req_data_o  (async_req_data),
      .async_rsp_toggle_i(async_rsp_toggle),
      .async_rsp_data_i  (async_rsp_data)
  );

  esk_cdc_req_rsp_dst #(
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .SyncStages(SyncStages)
  ) i_dst (
      .dst_clk_i         (dst_clk_i),
      .dst_rst_ni        (dst_rst_ni),
      .dst_req_o         (dst_req_o),
      .dst_req_valid_o   (dst_req_valid_o),
      .dst_req_ready_i   (dst_req_ready_i),
      .dst_rsp_i         (dst_rsp_i),
      .dst_rsp_valid_i   (dst_rsp_valid_i),
      .dst_rsp_ready_o   (dst_rsp_ready_o),
      .dst_idle_o        (dst_idle_o),
      .async_req_toggle_i(async_req_toggle),
      .async_req_data_i  (async_req_data),
      .async_rsp_toggle_o(async_rsp_toggle),
      .async_rsp_data_o  (async_rsp_data)
  );

  initial begin : p_param_check
    if (SyncStages < 2) begin
      $fatal(1, "esk_cdc_req_rsp %m: SyncStages must be at least 2");
    end
  end

endmodule
`default_nettype wire
