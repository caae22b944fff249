`default_nettype none
// esk_pwr_checker: port-level checker of the block's Q-channel, wake pairs and quiesce, bound
// to esk_aia_top by the testbench (bind), beside the design's own assertions.
//
// Function: concurrent assertions written from the power controller unit page and "AMBA Low
// Power Interface Specification", chapter "Q-Channel":
//   * QACCEPTn falls only while QREQn is low and QDENY is low; it rises only while QREQn is high;
//     once low it stays low until QREQn is high;
//   * QDENY rises only while QREQn is low and QACCEPTn is high; it falls only while QREQn is
//     high; once high it stays high until QREQn is high;
//   * QACCEPTn low and QDENY high never together; the device's outputs known after reset;
//   * the controller (the testbench) raises QREQn only after an answer;
//   * once QREQn is high, an answer is withdrawn within ExitBound cycles (every wait has an
//     exit; proved for the always-on state machine alone by dv/formal/esk_power_aon.sby);
//   * no AW or AR handshake at either slave port while the Q-channel is in Q_STOPPED (the
//     quiesce: no new request after the accept), checked at the fabric clock while it runs;
//   * per cluster, the wake four-phase order: the request rises only while the acknowledge is
//     low and falls only while it is high; the acknowledge rises only while the request is
//     high and falls only while it is low.
// Timing: the Q-channel and wake rules are sampled at the always-on clock. The device's outputs
// are always-on flops, so a change seen at an edge was made at the edge before: the condition
// of a rise or fall is the inputs' value sampled there ($past). The handshake rule is sampled
// at the fabric clock while it runs.
module esk_pwr_checker #(
    parameter int unsigned NumClusters = 1,
    // Always-on cycles from QREQn high with an answer (QACCEPTn low or QDENY high) to the answer
    // withdrawn: the QREQn synchronizer (3), the step out of Q_STOPPED or Q_DENIED (1) and the
    // power controller unit page's bound on Q_EXIT and Q_CONTINUE (QuiesceTimeout + 64, 1088).
    parameter int unsigned ExitBound   = 1092
) (
    input logic                   clk_aon_i,
    input logic                   rst_aon_ni,
    input logic                   clk_fabric_i,
    input logic                   rst_fabric_ni,
    // Q-channel
    input logic                   qreqn_i,
    input logic                   qacceptn_i,
    input logic                   qdeny_i,
    input logic                   qactive_i,
    // Wake pairs
    input logic [NumClusters-1:0] wake_req_i,
    input logic [NumClusters-1:0] wake_ack_i,
    // Slave-port request handshakes (AW or AR valid and ready), fabric clock
    input logic                   imsic_req_hs_i,
    input logic                   aplic_req_hs_i
);

  default clocking @(posedge clk_aon_i);
  endclocking
  default disable iff (!rst_aon_ni); a_accept_fall :
  assert property ($fell(qacceptn_i) |-> $past(!qreqn_i && !qdeny_i))
  else $error("QACCEPTn fell without QREQn low and QDENY low");

  a_accept_rise :
  assert property ($rose(qacceptn_i) |-> $past(qreqn_i))
  else $error("QACCEPTn rose while QREQn is low");

  a_accept_hold :
  assert property (!qacceptn_i && !qreqn_i |=> !qacceptn_i)
  else $error("QACCEPTn rose before QREQn rose");

  a_deny_rise :
  assert property ($rose(qdeny_i) |-> $past(!qreqn_i && qacceptn_i))
  else $error("QDENY rose without QREQn low and QACCEPTn high");

  a_deny_fall :
  assert property ($fell(qdeny_i) |-> $past(qreqn_i))
  else $error("QDENY fell while QREQn is low");

  a_deny_hold :
  assert property (qdeny_i && !qreqn_i |=> qdeny_i)
  else $error("QDENY fell before QREQn rose");

  a_not_both :
  assert property (!(!qacceptn_i && qdeny_i))
  else $error("QACCEPTn low and QDENY high together");

  a_known :
  assert property (!$isunknown({qacceptn_i, qdeny_i, qactive_i, wake_req_i}))
  else $error("a Q-channel or wake output is unknown after reset");

  // The controller's rule: no withdrawal of a request before its answer.
  a_ctrl_no_withdraw :
  assert property ($rose(qreqn_i) |-> !qacceptn_i || qdeny_i)
  else $error("the controller raised QREQn before an answer");

  // Cycles with QREQn high and the answer not yet withdrawn.
  int unsigned chk_exit_cycles;
  always_ff @(posedge clk_aon_i or negedge rst_aon_ni) begin : p_chk_exit
    if (!rst_aon_ni) begin
      chk_exit_cycles <= 0;
    end else if (qreqn_i && (!qacceptn_i || qdeny_i)) begin
      chk_exit_cycles <= chk_exit_cycles + 1;
    end else begin
      chk_exit_cycles <= 0;
    end
  end

  a_exit_bounded :
  assert property (chk_exit_cycles <= ExitBound)
  else $error("QREQn high for %0d cycles and the answer not withdrawn", chk_exit_cycles);

  for (genvar c = 0; c < NumClusters; c++) begin : gen_wake
    a_wake_req_rise :
    assert property ($rose(wake_req_i[c]) |-> $past(!wake_ack_i[c]))
    else $error("cluster %0d: wake request rose while the acknowledge is high", c);

    a_wake_req_fall :
    assert property ($fell(wake_req_i[c]) |-> $past(wake_ack_i[c]))
    else $error("cluster %0d: wake request fell before the acknowledge rose", c);

    a_wake_ack_rise :
    assert property ($rose(wake_ack_i[c]) |-> wake_req_i[c])
    else $error("cluster %0d: the acknowledge rose without a request", c);

    a_wake_ack_fall :
    assert property ($fell(wake_ack_i[c]) |-> !wake_req_i[c])
    else $error("cluster %0d: the acknowledge fell before the request fell", c);
  end

  // No new AW or AR is taken while the channel is in Q_STOPPED (QREQn and QACCEPTn low).
  a_no_req_stopped :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni || !rst_aon_ni)
      !qreqn_i && !qacceptn_i |-> !imsic_req_hs_i && !aplic_req_hs_i)
  else $error("an AW or AR handshake at a slave port in Q_STOPPED");

endmodule

`default_nettype wire
