`default_nettype none
// esk_cdc_req_rsp_src: requester half of the asynchronous request/response crossing.
//
// Function: accepts a request while idle, holds its payload in async_req_data_o and flips
// async_req_toggle_o (two-phase handshake). The response toggle from esk_cdc_req_rsp_dst is
// synchronized with esk_sync; a change presents async_rsp_data_i as the response. Accepting the
// response makes the half idle again. One transaction is outstanding at a time.
// Latency: the request toggle leaves the request's capture edge; the response is valid after
// SyncStages rising edges of src_clk_i following the destination edge that flipped the response
// toggle (one more if the first synchronizer flop resolves late).
// Handshakes: request when src_req_valid_i && src_req_ready_o, src_req_ready_o = src_idle_o.
// Response when src_rsp_valid_o && src_rsp_ready_i; src_rsp_valid_o and src_rsp_o hold until
// then. The requester keeps src_req_valid_i and src_req_i stable until accepted.
// Asynchronous signals: async_req_toggle_o and async_req_data_o (launched from src_clk_i flops),
// async_rsp_toggle_i (synchronized here) and async_rsp_data_i (not synchronized: stable from
// before its toggle flips until the next request; needs a datapath-only max delay).
// Reset: both halves are reset together (see esk_cdc_req_rsp); the checks below catch a toggle
// that changes outside the protocol, as a one-sided reset in flight produces.
module esk_cdc_req_rsp_src #(
    parameter type         req_t      = logic,
    parameter type         rsp_t      = logic,
    parameter int unsigned SyncStages = 2
) (
    input  logic src_clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic src_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Request from the requester
    input  req_t src_req_i,
    input  logic src_req_valid_i,
    output logic src_req_ready_o,
    // Response to the requester
    output rsp_t src_rsp_o,
    output logic src_rsp_valid_o,
    input  logic src_rsp_ready_i,
    // No transaction outstanding
    output logic src_idle_o,
    // Asynchronous interface to esk_cdc_req_rsp_dst
    output logic async_req_toggle_o,
    output req_t async_req_data_o,
    input  logic async_rsp_toggle_i,
    input  rsp_t async_rsp_data_i
);

  // Request toggle: flips once per accepted request.
  logic req_toggle_d;
  logic req_toggle_q;
  // Response toggle value of the last response accepted by the requester.
  logic rsp_seen_d;
  logic rsp_seen_q;
  // Held request payload (datapath, no reset).
  req_t req_data_q;
  logic rsp_toggle_sync;
  logic req_accept;
  logic rsp_accept;

  esk_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) i_sync_rsp_toggle (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (async_rsp_toggle_i),
      .q_o   (rsp_toggle_sync)
  );

  assign src_idle_o      = req_toggle_q == rsp_seen_q;
  assign src_req_ready_o = src_idle_o;
  assign req_accept      = src_req_valid_i & src_req_ready_o;
  assign src_rsp_valid_o = rsp_toggle_sync != rsp_seen_q;
  assign rsp_accept      = src_rsp_valid_o & src_rsp_ready_i;
  assign src_rsp_o       = async_rsp_data_i;

  always_comb begin : p_req_toggle_next
    req_toggle_d = req_toggle_q;
    if (req_accept) begin
      req_toggle_d = ~req_toggle_q;
    end
  end

  always_comb begin : p_rsp_seen_next
    rsp_seen_d = rsp_seen_q;
    if (rsp_accept) begin
      rsp_seen_d = rsp_toggle_sync;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : p_ctrl_regs
    if (!src_rst_ni) begin
      req_toggle_q <= 1'b0;
      rsp_seen_q   <= 1'b0;
    end else begin
      req_toggle_q <= req_toggle_d;
      rsp_seen_q   <= rsp_seen_d;
    end
  end

  // The payload register changes only on acceptance, while no transaction is outstanding.
  always_ff @(posedge src_clk_i) begin : p_req_data
    if (req_accept) begin
      req_data_q <= src_req_i;
    end
  end

  assign async_req_toggle_o = req_toggle_q;
  assign async_req_data_o   = req_data_q;

  initial begin : p_param_check
    if (SyncStages < 2) begin
      $fatal(1, "esk_cdc_req_rsp_src %m: SyncStages must be at least 2");
    end
  end

  // verilog_format: off
`ifndef SYNTHESIS
  default clocking cb_assert @(posedge src_clk_i);
  endclocking

  default disable iff (!src_rst_ni);

  a_req_valid_held :
  assert property (src_req_valid_i && !src_req_ready_o |=> src_req_valid_i);
  a_req_data_held :
  assert property (src_req_valid_i && !src_req_ready_o |=> $stable(src_req_i));
  a_rsp_valid_held :
  assert property (src_rsp_valid_o && !src_rsp_ready_i |=> src_rsp_valid_o);
  a_rsp_data_held :
  assert property (src_rsp_valid_o && !src_rsp_ready_i |=> $stable(src_rsp_o));
  // A response comes only for an outstanding request.
  a_rsp_only_when_outstanding :
  assert property (src_rsp_valid_o |-> !src_idle_o);
  // The synchronized response toggle changes only while a request is outstanding and its
  // response has not arrived yet.
  a_rsp_toggle_protocol :
  assert property (rsp_toggle_sync != $past(rsp_toggle_sync)
                   |-> $past(!src_idle_o && !src_rsp_valid_o));
  a_known_after_reset :
  assert property (!$isunknown({src_req_ready_o, src_rsp_valid_o, src_idle_o,
                                 async_req_toggle_o}));
`endif
// verilog_format: on

endmodule
`default_nettype wire
