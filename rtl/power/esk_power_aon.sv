`default_nettype none
// esk_power_aon: always-on half of the power and quiesce controller: the Q-channel device state
// machine (AMBA Low Power Interface, Q-Channel), QACTIVE, the deny decision and its cause, the
// quiesce request to the fabric half, the gateway's arm and freeze and the exit sequence.
// Function: Q_RUN to Q_REQUEST on QREQn low; engages (arm and pq_req in one edge) once the arm
// has been low ArmGap cycles; Q_DENIED on a deny term, Q_STOPPED when the fabric's accept has
// been seen two cycles with the gateway recording and nothing racing in; on QREQn high the exit
// sequence (pq_req low once the arm is ArmMinAge cycles old, freeze on the fabric's resumed,
// freeze and arm low when resumed falls) runs before Q_RUN.
// Latency: qactive_o is one flop on the OR of its terms; a wired edge in deep idle raises it at
// A3 (A1, A2 the gateway's synchronizer). qacceptn_o and qdeny_o are flops loaded from the next
// state, one cycle after the synchronized QREQn or the deciding input.
// Handshakes: every input except gw_activity_next_i and gw_recording_i comes through esk_sync
// in esk_power. pq_req_o, acc and resumed form a four-phase request/acknowledge with the fabric
// half; every fabric level is low before a new request engages. A fabric reset sets the fabric's
// reset flag (four-phase with rst_flag_ack_o): while its release is pending, an engaged request
// is abandoned
// outside Q_STOPPED (arm, freeze and pq_req fall at once), Q_REQUEST denies with cause Busy and
// nothing engages; in Q_STOPPED the engagement stays and the fabric half decides it again.
module esk_power_aon #(
    parameter int unsigned ArmGap        = 4,    // always-on cycles the arm stays low before rising
    parameter int unsigned ArmMinAge     = 3,    // always-on cycles the arm is high before the exit
    // Simulation check only: the longest stay in Q_REQUEST, Q_EXIT or Q_CONTINUE
    parameter int unsigned ResponseBound = 1088
) (
    // Always-on clock and reset
    input  logic                 clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Q-channel: synchronized QREQn; answers and activity, each a flop
    input  logic                 qreqn_s_i,
    output logic                 qacceptn_o,
    output logic                 qdeny_o,
    output logic                 qactive_o,
    // Fabric half, synchronized: accept, the three deny levels, resumed, busy
    input  logic                 fab_acc_s_i,
    input  logic                 fab_deny_imsic_s_i,
    input  logic                 fab_deny_aplic_s_i,
    input  logic                 fab_deny_busy_s_i,
    input  logic                 fab_resumed_s_i,
    input  logic                 fab_busy_s_i,
    // Fabric half, synchronized: the reset flag of a fabric reset; its acknowledge (a flop)
    input  logic                 fab_rst_flag_s_i,
    output logic                 rst_flag_ack_o,
    // The fabric half's reset release is pending (for the cluster sleep state machines)
    output logic                 rst_release_pending_o,
    // Fabric half: quiesce request (a flop)
    output logic                 pq_req_o,
    // Requests waiting, synchronized: either AXI slave port, any hart CSR port
    input  logic                 axi_imsic_s_i,
    input  logic                 axi_aplic_s_i,
    input  logic                 csr_req_s_i,
    // Wake state machines: a wake is in progress or about to start
    input  logic                 wake_busy_i,
    // Gateway, always-on slice: arm and freeze (flops); next activity, recording
    output logic                 gw_arm_o,
    output logic                 gw_freeze_o,
    input  logic                 gw_activity_next_i,
    input  logic                 gw_recording_i,
    // Power status for pwrstatus (flops, read by the fabric through esk_sync)
    output esk_pkg::esk_qstate_e qstate_o,
    output logic                 denied_o,
    output esk_pkg::esk_qdeny_e  deny_cause_o
);

  import esk_pkg::*;

  localparam int unsigned GapW = $clog2(ArmGap + 1);
  localparam int unsigned AgeW = $clog2(ArmMinAge + 1);

  esk_qstate_e            state_d;
  esk_qstate_e            state_q;
  logic                   qacceptn_d;
  logic                   qacceptn_q;
  logic                   qdeny_d;
  logic                   qdeny_q;
  logic                   qactive_d;
  logic                   qactive_q;
  logic                   arm_d;
  logic                   arm_q;
  logic                   pq_req_d;
  logic                   pq_req_q;
  logic                   freeze_d;
  logic                   freeze_q;
  logic        [GapW-1:0] gap_cnt_d;
  logic        [GapW-1:0] gap_cnt_q;
  logic        [AgeW-1:0] age_cnt_d;
  logic        [AgeW-1:0] age_cnt_q;
  logic                   acc_seen_q;
  logic                   reset_ack_q;
  logic                   denied_d;
  logic                   denied_q;
  esk_qdeny_e             cause_d;
  esk_qdeny_e             cause_q;

  // ---------------------------------------------------------------------------------------------
  // Deny terms and accept condition (Q_REQUEST). The first match names the cause.
  // ---------------------------------------------------------------------------------------------
  esk_qdeny_e             deny_cause;
  logic                   deny_now;
  logic                   accept_ok;
  // The fabric half's reset release is pending: its levels say nothing about this request.
  logic                   rst_release_pending;

  always_comb begin : p_deny
    rst_release_pending = fab_rst_flag_s_i || reset_ack_q;
    if (rst_release_pending) deny_cause = QDenyBusy;
    else if (fab_deny_imsic_s_i) deny_cause = QDenyAxiImsic;
    else if (fab_deny_aplic_s_i) deny_cause = QDenyAxiAplic;
    else if (fab_deny_busy_s_i) deny_cause = QDenyBusy;
    else if (gw_activity_next_i) deny_cause = QDenyEdge;
    else if (axi_imsic_s_i) deny_cause = QDenyAxiImsic;
    else if (axi_aplic_s_i) deny_cause = QDenyAxiAplic;
    else if (csr_req_s_i) deny_cause = QDenyCsr;
    else if (wake_busy_i) deny_cause = QDenyWake;
    else if (acc_seen_q && fab_busy_s_i) deny_cause = QDenyLate;
    else deny_cause = QDenyNone;
    deny_now  = deny_cause != QDenyNone;
    // Two cycles of the accept level: a fabric level that changed before the accept has arrived.
    accept_ok = fab_acc_s_i && acc_seen_q && gw_recording_i && !fab_busy_s_i && !deny_now;
  end

  // ---------------------------------------------------------------------------------------------
  // Engagement and exit sequence
  // ---------------------------------------------------------------------------------------------
  logic gap_done;  // the arm has been low ArmGap cycles
  logic age_done;  // the arm has been high ArmMinAge cycles
  logic exit_phase;  // Q_EXIT, Q_DENIED or Q_CONTINUE
  logic fab_levels_low;
  logic seq_done;

  always_comb begin : p_seq_next
    gap_done = gap_cnt_q == GapW'(ArmGap);
    age_done = age_cnt_q == AgeW'(ArmMinAge);
    exit_phase = (state_q == QExit) || (state_q == QDenied) || (state_q == QContinue);
    fab_levels_low = !(fab_acc_s_i || fab_deny_imsic_s_i || fab_deny_aplic_s_i ||
                       fab_deny_busy_s_i || fab_resumed_s_i);
    seq_done = !arm_q && fab_levels_low;
    arm_d = arm_q;
    pq_req_d = pq_req_q;
    freeze_d = freeze_q;
    if ((state_q == QRequest) && !arm_q && gap_done && fab_levels_low && !deny_now) begin
      arm_d    = 1'b1;
      pq_req_d = 1'b1;
    end
    if (exit_phase && arm_q) begin
      if (pq_req_q && age_done) pq_req_d = 1'b0;
      if (!pq_req_q && fab_resumed_s_i && !freeze_q) freeze_d = 1'b1;
      if (freeze_q && !fab_resumed_s_i) begin
        freeze_d = 1'b0;
        arm_d    = 1'b0;
      end
    end
    // A fabric reset: the fabric half and the gateway's fabric slice have lost the engagement.
    // Outside Q_STOPPED it is abandoned at once (the gateway's always-on slice drops its counts).
    // In Q_STOPPED it stays: the fabric half, held from its reset on, takes the quiesce request
    // again after the reset release, the gateway's fabric slice holds again on the arm, and the exit
    // then runs the normal resume, so the ports take nothing while the channel is stopped.
    if (rst_release_pending && (state_q != QStopped)) begin
      arm_d    = 1'b0;
      pq_req_d = 1'b0;
      freeze_d = 1'b0;
    end
  end

  always_comb begin : p_cnt_next
    gap_cnt_d = gap_cnt_q;
    age_cnt_d = age_cnt_q;
    if (arm_q) begin
      gap_cnt_d = '0;
      if (!age_done) age_cnt_d = age_cnt_q + AgeW'(1);
    end else begin
      age_cnt_d = '0;
      if (!gap_done) gap_cnt_d = gap_cnt_q + GapW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Q-channel state machine
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      QRun:      if (!qreqn_s_i) state_d = QRequest;
      QRequest: begin
        if (deny_now) state_d = QDenied;
        else if (accept_ok) state_d = QStopped;
      end
      QStopped:  if (qreqn_s_i) state_d = QExit;
      QExit:     if (seq_done) state_d = QRun;
      QDenied:   if (qreqn_s_i) state_d = QContinue;
      QContinue: if (seq_done) state_d = QRun;
      default:   state_d = QRun;
    endcase
  end

  always_comb begin : p_out_next
    qacceptn_d = !((state_d == QStopped) || (state_d == QExit));
    qdeny_d = (state_d == QDenied) || (state_d == QContinue);
    qactive_d  = gw_activity_next_i || axi_imsic_s_i || axi_aplic_s_i || csr_req_s_i ||
                 fab_busy_s_i || wake_busy_i || rst_release_pending;
  end

  always_comb begin : p_record_next
    denied_d = denied_q;
    cause_d  = cause_q;
    if ((state_q == QRequest) && (state_d == QDenied)) begin
      denied_d = 1'b1;
      cause_d  = deny_cause;
    end else if ((state_q == QRequest) && (state_d == QStopped)) begin
      denied_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      state_q     <= QRun;
      qacceptn_q  <= 1'b1;
      qdeny_q     <= 1'b0;
      qactive_q   <= 1'b0;
      arm_q       <= 1'b0;
      pq_req_q    <= 1'b0;
      freeze_q    <= 1'b0;
      gap_cnt_q   <= GapW'(ArmGap);
      age_cnt_q   <= '0;
      acc_seen_q  <= 1'b0;
      reset_ack_q <= 1'b0;
      denied_q    <= 1'b0;
      cause_q     <= QDenyNone;
    end else begin
      state_q     <= state_d;
      qacceptn_q  <= qacceptn_d;
      qdeny_q     <= qdeny_d;
      qactive_q   <= qactive_d;
      arm_q       <= arm_d;
      pq_req_q    <= pq_req_d;
      freeze_q    <= freeze_d;
      gap_cnt_q   <= gap_cnt_d;
      age_cnt_q   <= age_cnt_d;
      acc_seen_q  <= fab_acc_s_i;
      reset_ack_q <= fab_rst_flag_s_i;
      denied_q    <= denied_d;
      cause_q     <= cause_d;
    end
  end

  assign qacceptn_o            = qacceptn_q;
  assign qdeny_o               = qdeny_q;
  assign qactive_o             = qactive_q;
  assign pq_req_o              = pq_req_q;
  assign rst_flag_ack_o        = reset_ack_q;
  assign rst_release_pending_o = rst_release_pending;
  assign gw_arm_o              = arm_q;
  assign gw_freeze_o           = freeze_q;
  assign qstate_o              = state_q;
  assign denied_o              = denied_q;
  assign deny_cause_o          = cause_q;

  initial begin : p_param_check
    if (ArmGap < 4) $fatal(1, "esk_power_aon %m: ArmGap must be at least 4 (gateway rule 1)");
    if (ArmMinAge < 3) begin
      $fatal(1, "esk_power_aon %m: ArmMinAge must be at least 3 (gateway rules 2 and 4)");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Q-channel rules: QACCEPTn falls only from Q_REQUEST with QREQn low and rises only with QREQn
  // high; QDENY likewise; never QACCEPTn low and QDENY high together; outputs follow the state.
  a_accept_fall :
  assert property ($fell(qacceptn_o) |-> $past(state_q == QRequest && !qreqn_s_i));
  a_accept_rise :
  assert property ($rose(qacceptn_o) |-> $past(state_q == QExit && qreqn_s_i));
  a_deny_rise :
  assert property ($rose(qdeny_o) |-> $past(state_q == QRequest && !qreqn_s_i));
  a_deny_fall :
  assert property ($fell(qdeny_o) |-> $past(state_q == QContinue && qreqn_s_i));
  a_not_both :
  assert property (!(qdeny_o && !qacceptn_o));
  a_out_state :
  assert property (qacceptn_o == !(state_q inside {QStopped, QExit}) &&
                   qdeny_o == (state_q inside {QDenied, QContinue}));
  // The controller does not withdraw a request before it is answered.
  a_ctrl_no_withdraw :
  assert property (state_q == QRequest |-> !qreqn_s_i);
  // Q_STOPPED only with the gateway's always-on detection recording and the accept seen.
  a_stop_recording :
  assert property (state_q == QRequest && state_d == QStopped |-> gw_recording_i && fab_acc_s_i);
  // Gateway protocol: freeze only while armed; the arm rises ArmGap cycles after it fell, with
  // the quiesce request; it falls with the freeze, after the fabric's resumed fell.
  a_freeze_armed :
  assert property (gw_freeze_o |-> gw_arm_o);
  a_arm_gap :
  assert property ($rose(gw_arm_o) |-> $past(gap_cnt_q == GapW'(ArmGap)) && $rose(pq_req_o));
  a_pq_with_arm :
  assert property ($rose(pq_req_o) |-> $rose(gw_arm_o));
  a_arm_fall :
  assert property ($fell(
      gw_arm_o
  ) |-> ($fell(
      gw_freeze_o
  ) && $past(
      !fab_resumed_s_i
  )) || $past(
      rst_release_pending
  ));
  a_pq_fall_age :
  assert property ($fell(
      pq_req_o
  ) |-> $past(
      age_cnt_q == AgeW'(ArmMinAge)
  ) || $past(
      rst_release_pending
  ));
  // Fabric reset: the acknowledge follows the reset flag; nothing engages while the release is
  // pending,
  // and a new request engages only with every fabric level low.
  a_rst_flag_ack :
  assert property (rst_flag_ack_o == $past(fab_rst_flag_s_i));
  a_no_engage_rst_pending :
  assert property ($rose(gw_arm_o) |-> $past(!rst_release_pending && fab_levels_low));
  a_abandon :
  assert property (rst_release_pending && state_q != QStopped |=> !gw_arm_o && !pq_req_o && !gw_freeze_o);
  a_keep_stopped :
  assert property (state_q == QStopped && state_d == QStopped |=> $stable(
      pq_req_o
  ) && $stable(
      gw_arm_o
  ));
  // Bounded response: the states the device leaves by itself last a bounded time, also across a
  // fabric reset (with the fabric clock running in them, as the integration rules require).
  int unsigned chk_stay_cycles;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_stay
    if (!rst_ni) begin
      chk_stay_cycles <= 0;
    end else if ((state_q inside {QRequest, QExit, QContinue}) && (state_d == state_q)) begin
      chk_stay_cycles <= chk_stay_cycles + 1;
    end else begin
      chk_stay_cycles <= 0;
    end
  end
  a_response_bounded :
  assert property (chk_stay_cycles <= ResponseBound);
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {
        qacceptn_o,
        qdeny_o,
        qactive_o,
        pq_req_o,
        rst_flag_ack_o,
        rst_release_pending_o,
        gw_arm_o,
        gw_freeze_o,
        qstate_o,
        denied_o,
        deny_cause_o
      }
  ));
`endif

endmodule
`default_nettype wire
