`default_nettype none
// esk_cdc_req_rsp_dst: responder half of the asynchronous request/response crossing.
//
// Function: synchronizes the request toggle from esk_cdc_req_rsp_src with esk_sync; a change
// presents async_req_data_i as a request. After the request is accepted, the response is taken
// on the response handshake into a held register (async_rsp_data_o) and the response toggle
// flips (two-phase handshake).
// Latency: the request is valid after SyncStages rising edges of dst_clk_i following the source
// edge that captured it (one more if the first synchronizer flop resolves late). The response
// toggle leaves the response's capture edge.
// Handshakes: request when dst_req_valid_o && dst_req_ready_i; dst_req_valid_o and dst_req_o
// hold until then. dst_req_o (the source's held register) holds from dst_req_valid_o until the
// source has taken the response: flops may load it from the request handshake until the response
// handshake, never after dst_rsp_ready_o fell without one. Response when dst_rsp_valid_i &&
// dst_rsp_ready_o;
// dst_rsp_ready_o is high from the request handshake until the response handshake. The
// responder keeps dst_rsp_valid_i and dst_rsp_i stable until accepted.
// Asynchronous signals: async_req_toggle_i (synchronized here), async_req_data_i (not
// synchronized: stable from its toggle edge until the response returns; needs a datapath-only
// max delay), async_rsp_toggle_o and async_rsp_data_o (launched from dst_clk_i flops).
// Reset: both halves are reset together (see esk_cdc_req_rsp).
module esk_cdc_req_rsp_dst #(
    parameter type         req_t      = logic,
    parameter type         rsp_t      = logic,
    parameter int unsigned SyncStages = 2
) (
    input  logic dst_clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic dst_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Request to the responder
    output req_t dst_req_o,
    output logic dst_req_valid_o,
    input  logic dst_req_ready_i,
    // Response from the responder
    input  rsp_t dst_rsp_i,
    input  logic dst_rsp_valid_i,
    output logic dst_rsp_ready_o,
    // No request pending and no response owed
    output logic dst_idle_o,
    // Asynchronous interface to esk_cdc_req_rsp_src
    input  logic async_req_toggle_i,
    input  req_t async_req_data_i,
    output logic async_rsp_toggle_o,
    output rsp_t async_rsp_data_o
);

  // Request toggle value of the last request accepted by the responder.
  logic req_seen_d;
  logic req_seen_q;
  // Response toggle: flips once per accepted response.
  logic rsp_toggle_d;
  logic rsp_toggle_q;
  // Held response payload (datapath, no reset).
  rsp_t rsp_data_q;
  logic req_toggle_sync;
  logic req_accept;
  logic rsp_accept;

  esk_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) i_sync_req_toggle (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (async_req_toggle_i),
      .q_o   (req_toggle_sync)
  );

  assign dst_req_valid_o = req_toggle_sync != req_seen_q;
  assign dst_req_o       = async_req_data_i;
  assign req_accept      = dst_req_valid_o & dst_req_ready_i;
  assign dst_rsp_ready_o = req_seen_q != rsp_toggle_q;
  assign rsp_accept      = dst_rsp_valid_i & dst_rsp_ready_o;
  assign dst_idle_o      = ~dst_req_valid_o & ~dst_rsp_ready_o;

  always_comb begin : p_req_seen_next
    req_seen_d = req_seen_q;
    if (req_accept) begin
      req_seen_d = req_toggle_sync;
    end
  end

  always_comb begin : p_rsp_toggle_next
    rsp_toggle_d = rsp_toggle_q;
    if (rsp_accept) begin
      rsp_toggle_d = ~rsp_toggle_q;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : p_ctrl_regs
    if (!dst_rst_ni) begin
      req_seen_q   <= 1'b0;
      rsp_toggle_q <= 1'b0;
    end else begin
      req_seen_q   <= req_seen_d;
      rsp_toggle_q <= rsp_toggle_d;
    end
  end

  // The payload register changes only on the response handshake; the source reads it only
  // after the toggle that follows.
  always_ff @(posedge dst_clk_i) begin : p_rsp_data
    if (rsp_accept) begin
      rsp_data_q <= dst_rsp_i;
    end
  end

  assign async_rsp_toggle_o = rsp_toggle_q;
  assign async_rsp_data_o   = rsp_data_q;

  initial begin : p_param_check
    if (SyncStages < 2) begin
      $fatal(1, "esk_cdc_req_rsp_dst %m: SyncStages must be at least 2");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  default clocking cb_assert @(posedge dst_clk_i);
  endclocking

  default disable iff (!dst_rst_ni);

  a_req_valid_held :
  assert property (dst_req_valid_o && !dst_req_ready_i |=> dst_req_valid_o);
  a_req_data_held :
  assert property (dst_req_valid_o && !dst_req_ready_i |=> $stable(dst_req_o));
  a_rsp_valid_held :
  assert property (dst_rsp_valid_i && !dst_rsp_ready_o |=> dst_rsp_valid_i);
  a_rsp_data_held :
  assert property (dst_rsp_valid_i && !dst_rsp_ready_o |=> $stable(dst_rsp_i));
  // One transaction at a time: no new request while a response is owed.
  a_one_outstanding :
  assert property (!(dst_req_valid_o && dst_rsp_ready_o));
  // The synchronized request toggle changes only while the destination is idle.
  a_req_toggle_protocol :
  assert property (req_toggle_sync != $past(req_toggle_sync) |-> $past(dst_idle_o));
  a_known_after_reset :
  assert property (!$isunknown({dst_req_valid_o, dst_rsp_ready_o, dst_idle_o,
                                 async_rsp_toggle_o}));
`endif
// verilog_format: on

endmodule
`default_nettype wire
