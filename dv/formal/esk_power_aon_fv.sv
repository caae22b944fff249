`default_nettype none
// esk_power_aon_fv: formal harness for the Q-channel device state machine in esk_power_aon.
//
// Function: instantiates esk_power_aon with every input free except for the rules of its
// environment, assumed here: reset in the first cycle; the Q-channel controller (AMBA Low Power
// Interface Specification, chapter "Q-Channel") lowers QREQn only in Q_RUN (QACCEPTn high, QDENY
// low) and raises it only after an answer (QACCEPTn low or QDENY high); the fabric half answers
// the quiesce request as its unit page's state machine does (hold within one always-on cycle of
// the request, as a fabric clock more than twice as fast does; one answer level or none;
// resume once the request fell and the gateway's detector holds, done once the gateway is frozen
// or not armed), each step within FabDelay cycles, and a fabric reset (free, at any time)
// returns it to idle with its reset flag raised until the acknowledge; the gateway records and
// holds only while armed, within FabDelay cycles of the arm. The deny inputs (requests waiting
// at the ports, a wake in progress, the next edge, the fabric's busy level) stay free.
// Properties, on the device's outputs at the always-on clock (the same rules as
// esk_pwr_checker, which the top-level tests bind at the block's Q-channel ports, and as
// esk_power_aon's own assertions, both run in Verilator): QACCEPTn falls only with QREQn low and
// QDENY low, rises only with QREQn high, and stays low while QREQn is low; QDENY rises only with
// QREQn low and QACCEPTn high, falls only with QREQn high, and stays high while QREQn is low;
// never QACCEPTn low and QDENY high; the outputs follow the state; every state the device leaves
// by itself (Q_REQUEST, Q_EXIT, Q_CONTINUE, and Q_STOPPED or Q_DENIED once QREQn is high) is left
// within StayBound cycles: every wait of the device has an exit.
// Latency and handshakes: those of esk_power_aon.
module esk_power_aon_fv #(
    parameter int unsigned FabDelay  = 3,
    parameter int unsigned StayBound = 40
) (
    input logic       clk_i,
    input logic       rst_ni,
    // Q-channel controller's request, as synchronized
    input logic       qreqn_s_i,
    // Free choices of the fabric half: the delay reached, which answer, a fabric reset
    input logic       fab_go_i,
    input logic [1:0] fab_answer_i,
    input logic       fab_reset_i,         // a fabric reset
    // Free deny inputs and activity
    input logic       axi_imsic_s_i,
    input logic       axi_aplic_s_i,
    input logic       csr_req_s_i,
    input logic       wake_busy_i,
    input logic       gw_activity_next_i,
    input logic       fab_busy_s_i,
    // Free choice of the gateway: recording once armed
    input logic       gw_go_i
);

  import esk_pkg::*;

  localparam int unsigned DelayW = $clog2(FabDelay + 2);

  // Formal only: set in the initial state, cleared after the first clock edge.
  logic first_cycle_q = 1'b1;
  always_ff @(posedge clk_i) begin : p_first_cycle
    first_cycle_q <= 1'b0;
  end
  always_comb begin : p_assume_reset
    if (first_cycle_q) begin
      m_reset_first : assume (!rst_ni);
    end
  end

  logic        qacceptn;
  logic        qdeny;
  logic        qactive;
  logic        pq_req;
  logic        rst_flag_ack;
  logic        rst_release_pending;
  logic        gw_arm;
  logic        gw_freeze;
  esk_qstate_e qstate;
  logic        denied;
  esk_qdeny_e  deny_cause;

  // ---------------------------------------------------------------------------------------------
  // Fabric half model (the power controller unit page, "Quiesce decision (fabric)"): each step
  // after a free delay of at most FabDelay cycles, which covers the synchronizers both ways.
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FIdle,     // nothing held; takes a request only after a fabric reset's handshake has ended
    FHold,     // ports held, deciding
    FDecided,  // one answer level high
    FResume,   // request fell: waits for the gateway's detector to hold
    FWaitDone  // resumed high: waits for the gateway's done (frozen, or not held)
  } fab_state_e;
  fab_state_e              fab_state_q;
  logic       [       1:0] fab_level_q;  // 0: accept, 1..3: the deny levels
  logic                    fab_decided_q;  // an answer level is up (FDecided and after)
  logic       [DelayW-1:0] fab_wait_q;
  logic                    fab_step;
  logic                    rst_flag_q;  // the fabric's reset flag from a fabric reset
  logic                    fab_acc;
  logic                    fab_deny_imsic;
  logic                    fab_deny_aplic;
  logic                    fab_deny_busy;
  logic                    fab_resumed;
  logic                    gw_held;  // the gateway's fabric detector holds

  assign fab_step = fab_go_i || (fab_wait_q == DelayW'(FabDelay));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_fab_model
    if (!rst_ni) begin
      fab_state_q   <= FIdle;
      fab_level_q   <= '0;
      fab_decided_q <= 1'b0;
      fab_wait_q    <= '0;
      rst_flag_q    <= 1'b0;
    end else if (fab_reset_i) begin
      // A fabric reset: the fabric half returns to its idle state and raises its reset flag.
      fab_state_q   <= FIdle;
      fab_decided_q <= 1'b0;
      fab_wait_q    <= '0;
      rst_flag_q    <= 1'b1;
    end else begin
      fab_wait_q <= fab_step ? '0 : fab_wait_q + DelayW'(1);
      // Fresh falls once the acknowledge has been seen.
      if (rst_flag_q && rst_flag_ack && fab_step) rst_flag_q <= 1'b0;
      unique case (fab_state_q)
        FIdle: begin
          // Taken within one always-on cycle: the fabric clock runs more than twice as fast as
          // the always-on clock (integration guide, section "Clocks"), and the fabric half takes
          // a request two or three fabric cycles after its synchronizer shows it.
          if (pq_req && !rst_flag_q && !rst_flag_ack) fab_state_q <= FHold;
        end
        FHold: begin
          if (fab_step) begin
            if (!pq_req) begin
              fab_state_q <= FResume;
            end else begin
              fab_state_q   <= FDecided;
              fab_level_q   <= fab_answer_i;
              fab_decided_q <= 1'b1;
            end
          end
        end
        FDecided: if (!pq_req && fab_step) fab_state_q <= FResume;
        FResume:  if (gw_held && fab_step) fab_state_q <= FWaitDone;
        FWaitDone: begin
          if ((gw_freeze || !gw_arm) && fab_step) begin
            fab_state_q   <= FIdle;
            fab_decided_q <= 1'b0;
          end
        end
        default:  fab_state_q <= FIdle;
      endcase
    end
  end

  always_comb begin : p_fab_levels
    fab_acc        = fab_decided_q && (fab_level_q == 2'd0);
    fab_deny_imsic = fab_decided_q && (fab_level_q == 2'd1);
    fab_deny_aplic = fab_decided_q && (fab_level_q == 2'd2);
    fab_deny_busy  = fab_decided_q && (fab_level_q == 2'd3);
    fab_resumed    = fab_state_q == FWaitDone;
  end

  // Gateway: its always-on slice records only while armed, at the latest FabDelay cycles after
  // the arm; its fabric detector holds from then until the arm falls.
  logic recording_q;
  assign gw_held = recording_q;
  logic [DelayW-1:0] gw_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_gw_model
    if (!rst_ni) begin
      recording_q <= 1'b0;
      gw_wait_q   <= '0;
    end else if (!gw_arm) begin
      recording_q <= 1'b0;
      gw_wait_q   <= '0;
    end else if (!recording_q) begin
      gw_wait_q <= gw_wait_q + DelayW'(1);
      if (gw_go_i || gw_wait_q == DelayW'(FabDelay)) recording_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Q-channel controller rules
  // ---------------------------------------------------------------------------------------------
  logic qreqn_q;
  logic qacceptn_q;
  logic qdeny_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_past
    if (!rst_ni) begin
      qreqn_q    <= 1'b1;
      qacceptn_q <= 1'b1;
      qdeny_q    <= 1'b0;
    end else begin
      qreqn_q    <= qreqn_s_i;
      qacceptn_q <= qacceptn;
      qdeny_q    <= qdeny;
    end
  end

  m_qreqn_after_reset :
  assume property (@(posedge clk_i) rst_ni || qreqn_s_i);
  m_qreqn_fall_in_run :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(qreqn_q && !qreqn_s_i) || (qacceptn && !qdeny));
  m_qreqn_rise_answered :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(!qreqn_q && qreqn_s_i) || (!qacceptn || qdeny));

  // ---------------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------------
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_past_valid
    if (!rst_ni) past_valid_q <= 1'b0;
    else past_valid_q <= 1'b1;
  end

  a_fv_accept_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && qacceptn_q && !qacceptn) || (!qreqn_q && !qdeny_q));
  a_fv_accept_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && !qacceptn_q && qacceptn) || qreqn_q);
  a_fv_accept_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && !qacceptn_q && !qreqn_q) || !qacceptn);
  a_fv_deny_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && !qdeny_q && qdeny) || (!qreqn_q && qacceptn_q));
  a_fv_deny_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && qdeny_q && !qdeny) || qreqn_q);
  a_fv_deny_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(past_valid_q && qdeny_q && !qreqn_q) || qdeny);
  a_fv_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(!qacceptn && qdeny));
  a_fv_out_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qacceptn == !((qstate == QStopped) || (qstate == QExit))) &&
      (qdeny == ((qstate == QDenied) || (qstate == QContinue))));
  a_fv_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      qstate inside {QRun, QRequest, QStopped, QExit, QDenied, QContinue});

  // Bounded stay in the states the device leaves by itself, and in Q_STOPPED and Q_DENIED once
  // QREQn has risen.
  esk_qstate_e       qstate_last_q;
  logic        [7:0] stay_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_stay
    if (!rst_ni) begin
      stay_q <= '0;
    end else if (((qstate inside {QRequest, QExit, QContinue}) ||
                  ((qstate inside {QStopped, QDenied}) && qreqn_q)) &&
                 (qstate == qstate_last_q)) begin
      if (stay_q != '1) stay_q <= stay_q + 8'd1;
    end else begin
      stay_q <= '0;
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_last
    if (!rst_ni) qstate_last_q <= QRun;
    else qstate_last_q <= qstate;
  end
  a_fv_stay_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stay_q) <= StayBound);

  // Reachability of every state and of both ways back to Q_RUN.
  c_fv_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qstate == QStopped);
  c_fv_denied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qstate == QDenied);
  c_fv_exit_to_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qstate_last_q == QExit && qstate == QRun);
  c_fv_continue_to_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qstate_last_q == QContinue && qstate == QRun);
  c_fv_reset_in_stopped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qstate == QStopped && rst_release_pending);

  esk_power_aon i_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .qreqn_s_i            (qreqn_s_i),
      .qacceptn_o           (qacceptn),
      .qdeny_o              (qdeny),
      .qactive_o            (qactive),
      .fab_acc_s_i          (fab_acc),
      .fab_deny_imsic_s_i   (fab_deny_imsic),
      .fab_deny_aplic_s_i   (fab_deny_aplic),
      .fab_deny_busy_s_i    (fab_deny_busy),
      .fab_resumed_s_i      (fab_resumed),
      .fab_busy_s_i         (fab_busy_s_i),
      .fab_rst_flag_s_i     (rst_flag_q),
      .rst_flag_ack_o       (rst_flag_ack),
      .rst_release_pending_o(rst_release_pending),
      .pq_req_o             (pq_req),
      .axi_imsic_s_i        (axi_imsic_s_i),
      .axi_aplic_s_i        (axi_aplic_s_i),
      .csr_req_s_i          (csr_req_s_i),
      .wake_busy_i          (wake_busy_i),
      .gw_arm_o             (gw_arm),
      .gw_freeze_o          (gw_freeze),
      .gw_activity_next_i   (gw_activity_next_i),
      .gw_recording_i       (recording_q),
      .qstate_o             (qstate),
      .denied_o             (denied),
      .deny_cause_o         (deny_cause)
  );

endmodule
`default_nettype wire
