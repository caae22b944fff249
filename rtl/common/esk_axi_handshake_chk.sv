`default_nettype none
// esk_axi_handshake_chk: AXI4 channel handshake checker; concurrent assertions only, no logic.
//
// Function: on each selected channel, a valid that is high while ready is low stays high, and the
// channel payload stays unchanged, at the next rising edge of clk_i: the handshake rule of "AMBA
// AXI and ACE Protocol Specification". CheckManager selects the channels the manager drives (AW,
// W, AR), CheckSubordinate those the subordinate drives (B, R). A unit checks the channels it
// drives and, where its logic relies on the rule, those the other side drives. ReadChannels = 0
// leaves AR and R out, for a write-only manager whose read channels are tied off.
// Latency: none; every port is an input. Instantiate it inside `ifndef SYNTHESIS`.
// Handshakes: observes axi_req_i and axi_rsp_i; no check while rst_ni is low.
module esk_axi_handshake_chk #(
    parameter type axi_req_t        = esk_pkg::axi_req_t,
    parameter type axi_rsp_t        = esk_pkg::axi_rsp_t,
    parameter bit  CheckManager     = 1'b1,
    parameter bit  CheckSubordinate = 1'b1,
    parameter bit  ReadChannels     = 1'b1
) (
    input logic     clk_i,
    // Read only by the assertions' disable iff.
    input logic     rst_ni,
    // AXI4 interface under check. The channels that the parameters leave out are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_req_t axi_req_i,
    input axi_rsp_t axi_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  initial begin : p_param_check
    if (!CheckManager && !CheckSubordinate) begin
      $fatal(1, "esk_axi_handshake_chk %m: neither side's channels are selected");
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Channels driven by the manager.
  if (CheckManager) begin : gen_manager
    a_aw_stable :
    assert property (axi_req_i.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_i.aw_valid && $stable(
        axi_req_i.aw
    ));
    a_w_stable :
    assert property (axi_req_i.w_valid && !axi_rsp_i.w_ready |=> axi_req_i.w_valid && $stable(
        axi_req_i.w
    ));
    if (ReadChannels) begin : gen_read
      a_ar_stable :
      assert property (axi_req_i.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_i.ar_valid && $stable(
          axi_req_i.ar
      ));
    end
  end

  // Channels driven by the subordinate.
  if (CheckSubordinate) begin : gen_subordinate
    a_b_stable :
    assert property (axi_rsp_i.b_valid && !axi_req_i.b_ready |=> axi_rsp_i.b_valid && $stable(
        axi_rsp_i.b
    ));
    if (ReadChannels) begin : gen_read
      a_r_stable :
      assert property (axi_rsp_i.r_valid && !axi_req_i.r_ready |=> axi_rsp_i.r_valid && $stable(
          axi_rsp_i.r
      ));
    end
  end

endmodule
`default_nettype wire
