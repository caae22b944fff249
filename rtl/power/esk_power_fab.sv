`default_nettype none
// esk_power_fab: fabric half of the power and quiesce controller: the quiesce decision, the
// port hold, the gateway resume, the fabric busy level and the power status register.
// Function: on the synchronized quiesce request (pq_req_s_i) holds both slave ports (PHold) and
// decides once: deny when a held port reports a waiting request, accept when every unit has been
// idle for QuiesceSettle consecutive cycles with the gateway's fabric detector held, deny (Busy)
// after QuiesceTimeout cycles. The accept or deny level stays until the exit: when the request
// falls it pulses the gateway resume once (the detector held), raises resumed, and on the
// gateway's done lowers every level and the hold in one edge.
// Latency: a decision at the earliest QuiesceSettle cycles after the request arrived; every
// output is a flop. The power status takes a synchronized always-on value only after it was the
// same in two consecutive cycles.
// Handshakes: four-phase with the always-on half (pq_req against accept/deny and resumed); one
// gw_resume_o pulse per request, answered by one gw_resume_done_i pulse. rst_flag_o (set by the
// fabric reset) against rst_flag_ack_s_i: until the acknowledge has come and gone, PIdle takes no
// request, so a pq_req left high from before the reset never starts a decision, and the ports
// stay held (from the reset on), so none takes a request while the channel may be stopped.
module esk_power_fab #(
    parameter  esk_pkg::esk_cfg_t Cfg            = esk_pkg::EskCfgTensorArray,
    parameter  int unsigned       QuiesceSettle  = 8,
    parameter  int unsigned       QuiesceTimeout = 1024,
    // Derived, do not override.
    localparam int unsigned       NumClusters    = Cfg.NumClusters
) (
    // Fabric clock (ungated) and reset
    input  logic                                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Always-on half: quiesce request (synchronized); the answer levels and busy (flops)
    input  logic                                   pq_req_s_i,
    // Always-on half: the reset flag of a fabric reset (a flop) and its acknowledge (synchronized)
    output logic                                   rst_flag_o,
    input  logic                                   rst_flag_ack_s_i,
    output logic                                   acc_o,
    output logic                                   deny_imsic_o,
    output logic                                   deny_aplic_o,
    output logic                                   deny_busy_o,
    output logic                                   resumed_o,
    output logic                                   busy_o,
    // Unit idle levels
    input  logic                                   ingress_idle_i,
    input  logic                                   aplic_idle_i,
    input  logic                                   notifier_idle_i,
    input  logic                                   router_idle_i,
    input  logic                                   msi_master_idle_i,
    input  logic                                   bank_idle_i,
    input  logic                                   top_idle_i,
    input  logic                                   idc_idle_i,
    input  logic                 [NumClusters-1:0] cluster_idle_i,
    // Every cluster quiesce handshake at rest and no clctrl write in flight (esk_power_cluster)
    input  logic                                   cluster_rest_i,
    // Reset release pending: the reset flag, or its acknowledge not yet seen low
    output logic                                   rst_release_pending_o,
    // Slave-port register slices: hold (a flop); a new AW or AR waits at the held port
    output logic                                   hold_o,
    input  logic                                   imsic_req_pending_i,
    input  logic                                   aplic_req_pending_i,
    // Gateway, fabric slice: resume pulse (a flop); held and waiting; done pulse
    output logic                                   gw_resume_o,
    input  logic                                   gw_wait_resume_i,
    input  logic                                   gw_resume_done_i,
    // Power status: synchronized always-on state, denied flag and cause; light-idle gates
    input  esk_pkg::esk_qstate_e                   aon_qstate_s_i,
    input  logic                                   aon_denied_s_i,
    input  esk_pkg::esk_qdeny_e                    aon_cause_s_i,
    input  logic                                   gates_closed_i,
    // pwrstatus fields (flops)
    output esk_pkg::esk_qstate_e                   pwr_qstate_o,
    output logic                                   pwr_light_idle_o,
    output logic                                   pwr_denied_o,
    output esk_pkg::esk_qdeny_e                    pwr_deny_cause_o
);

  localparam int unsigned SettleW = $clog2(QuiesceSettle + 1);
  localparam int unsigned TimeoutW = $clog2(QuiesceTimeout);
  // Cycles after the fabric reset until pq_req_s shows a value sampled after it (the stages of its
  // synchronizer in esk_power; before that it shows the synchronizer's reset value).
  localparam int unsigned SyncWaitCycles = 2;
  localparam int unsigned SyncWaitW = $clog2(SyncWaitCycles + 1);

  typedef enum logic [2:0] {
    PIdle     = 3'd0,  // no request: ports free, every level low
    PHold     = 3'd1,  // ports held, deciding
    PDecided  = 3'd2,  // accept or deny level high, waiting for the request to fall
    PResume   = 3'd3,  // request fell: waiting for the gateway's detector to hold, then resume
    PWaitDone = 3'd4   // resume pulsed, waiting for the gateway's done
  } fab_state_e;

  // Power status as it crosses: state, denied flag, cause
  typedef struct packed {
    esk_pkg::esk_qstate_e qstate;
    logic                 denied;
    esk_pkg::esk_qdeny_e  cause;
  } pwr_status_t;

  fab_state_e                  state_d;
  fab_state_e                  state_q;
  logic                        hold_d;
  logic                        hold_q;
  logic                        acc_d;
  logic                        acc_q;
  logic                        deny_imsic_d;
  logic                        deny_imsic_q;
  logic                        deny_aplic_d;
  logic                        deny_aplic_q;
  logic                        deny_busy_d;
  logic                        deny_busy_q;
  logic                        resumed_d;
  logic                        resumed_q;
  logic                        resume_d;
  logic                        resume_q;
  logic                        busy_q;
  logic                        rst_flag_d;
  logic                        rst_flag_q;
  logic                        rst_release_pending;
  // Cycles since the fabric reset, up to SyncWaitCycles.
  logic        [SyncWaitW-1:0] sync_wait_d;
  logic        [SyncWaitW-1:0] sync_wait_q;
  logic                        sync_settled;
  logic        [  SettleW-1:0] settle_cnt_d;
  logic        [  SettleW-1:0] settle_cnt_q;
  logic        [ TimeoutW-1:0] timeout_cnt_d;
  logic        [ TimeoutW-1:0] timeout_cnt_q;
  pwr_status_t                 status_s;
  pwr_status_t                 status_prev_q;
  pwr_status_t                 status_d;
  pwr_status_t                 status_q;
  logic                        light_idle_q;

  // ---------------------------------------------------------------------------------------------
  // Idle, settle and timeout
  // ---------------------------------------------------------------------------------------------
  logic                        all_idle;
  logic                        settle_ok;
  logic                        settle_done;
  logic                        timeout;

  always_comb begin : p_idle
    all_idle = ingress_idle_i && aplic_idle_i && notifier_idle_i && router_idle_i &&
               msi_master_idle_i && bank_idle_i && top_idle_i && idc_idle_i && (&cluster_idle_i) &&
               cluster_rest_i;
    settle_ok = all_idle && gw_wait_resume_i;
    settle_done = settle_ok && (settle_cnt_q == SettleW'(QuiesceSettle - 1));
    timeout = timeout_cnt_q == TimeoutW'(QuiesceTimeout - 1);
  end

  always_comb begin : p_cnt_next
    settle_cnt_d  = '0;
    timeout_cnt_d = '0;
    if (state_q == PHold) begin
      if (settle_ok && !settle_done) settle_cnt_d = settle_cnt_q + SettleW'(1);
      if (!timeout) timeout_cnt_d = timeout_cnt_q + TimeoutW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Quiesce state machine and its levels
  // ---------------------------------------------------------------------------------------------
  // Release from a fabric reset: the reset flag stays high until the always-on half acknowledges
  // it, and no request is taken until that acknowledge has fallen again.
  always_comb begin : p_rst_flag_next
    rst_flag_d          = rst_flag_q && !rst_flag_ack_s_i;
    rst_release_pending = rst_flag_q || rst_flag_ack_s_i;
    sync_settled        = sync_wait_q == SyncWaitW'(SyncWaitCycles);
    sync_wait_d         = sync_settled ? sync_wait_q : sync_wait_q + SyncWaitW'(1);
  end

  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      PIdle:     if (pq_req_s_i && !rst_release_pending) state_d = PHold;
      PHold: begin
        if (!pq_req_s_i) state_d = PResume;
        else if (imsic_req_pending_i || aplic_req_pending_i || settle_done || timeout) begin
          state_d = PDecided;
        end
      end
      PDecided:  if (!pq_req_s_i) state_d = PResume;
      PResume:   if (gw_wait_resume_i) state_d = PWaitDone;
      PWaitDone: if (gw_resume_done_i) state_d = PIdle;
      default:   state_d = PIdle;
    endcase
  end

  // Exactly one answer level rises per request (the first match), at the decision.
  always_comb begin : p_levels_next
    acc_d        = acc_q;
    deny_imsic_d = deny_imsic_q;
    deny_aplic_d = deny_aplic_q;
    deny_busy_d  = deny_busy_q;
    resumed_d    = resumed_q;
    if ((state_q == PHold) && (state_d == PDecided)) begin
      if (imsic_req_pending_i) deny_imsic_d = 1'b1;
      else if (aplic_req_pending_i) deny_aplic_d = 1'b1;
      else if (settle_done) acc_d = 1'b1;
      else deny_busy_d = 1'b1;
    end
    if ((state_q == PResume) && (state_d == PWaitDone)) resumed_d = 1'b1;
    if ((state_q == PWaitDone) && (state_d == PIdle)) begin
      acc_d        = 1'b0;
      deny_imsic_d = 1'b0;
      deny_aplic_d = 1'b0;
      deny_busy_d  = 1'b0;
      resumed_d    = 1'b0;
    end
    // In reset and until pq_req_s is known the ports are held; while the reset release is pending they stay
    // held while the always-on half keeps a quiesce request (it does so only in Q_STOPPED).
    hold_d   = (state_d != PIdle) || ((rst_flag_d || rst_flag_ack_s_i) && (!sync_settled || pq_req_s_i));
    resume_d = (state_q == PResume) && (state_d == PWaitDone);
  end

  // ---------------------------------------------------------------------------------------------
  // Power status: a synchronized value is taken only when it was the same in two consecutive
  // cycles, so a value whose bits arrived one cycle apart is never taken.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_status_next
    status_s.qstate = aon_qstate_s_i;
    status_s.denied = aon_denied_s_i;
    status_s.cause  = aon_cause_s_i;
    status_d        = (status_s == status_prev_q) ? status_s : status_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      state_q       <= PIdle;
      hold_q        <= 1'b1;
      acc_q         <= 1'b0;
      deny_imsic_q  <= 1'b0;
      deny_aplic_q  <= 1'b0;
      deny_busy_q   <= 1'b0;
      resumed_q     <= 1'b0;
      resume_q      <= 1'b0;
      busy_q        <= 1'b0;
      rst_flag_q    <= 1'b1;
      sync_wait_q   <= '0;
      settle_cnt_q  <= '0;
      timeout_cnt_q <= '0;
      status_prev_q <= '{qstate: esk_pkg::QRun, denied: 1'b0, cause: esk_pkg::QDenyNone};
      status_q      <= '{qstate: esk_pkg::QRun, denied: 1'b0, cause: esk_pkg::QDenyNone};
      light_idle_q  <= 1'b0;
    end else begin
      state_q       <= state_d;
      hold_q        <= hold_d;
      acc_q         <= acc_d;
      deny_imsic_q  <= deny_imsic_d;
      deny_aplic_q  <= deny_aplic_d;
      deny_busy_q   <= deny_busy_d;
      resumed_q     <= resumed_d;
      resume_q      <= resume_d;
      busy_q        <= !all_idle;
      rst_flag_q    <= rst_flag_d;
      sync_wait_q   <= sync_wait_d;
      settle_cnt_q  <= settle_cnt_d;
      timeout_cnt_q <= timeout_cnt_d;
      status_prev_q <= status_s;
      status_q      <= status_d;
      light_idle_q  <= gates_closed_i;
    end
  end

  assign acc_o                 = acc_q;
  assign deny_imsic_o          = deny_imsic_q;
  assign deny_aplic_o          = deny_aplic_q;
  assign deny_busy_o           = deny_busy_q;
  assign resumed_o             = resumed_q;
  assign busy_o                = busy_q;
  assign rst_flag_o            = rst_flag_q;
  assign rst_release_pending_o = rst_release_pending;
  assign hold_o                = hold_q;
  assign gw_resume_o           = resume_q;
  assign pwr_qstate_o          = status_q.qstate;
  assign pwr_denied_o          = status_q.denied;
  assign pwr_deny_cause_o      = status_q.cause;
  assign pwr_light_idle_o      = light_idle_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_power_fab %m: illegal configuration: %s", CfgError);
    end
    if (QuiesceSettle < 2) $fatal(1, "esk_power_fab %m: QuiesceSettle must be at least 2");
    if (QuiesceTimeout <= QuiesceSettle || (QuiesceTimeout & (QuiesceTimeout - 1)) != 0) begin
      $fatal(1, "esk_power_fab %m: QuiesceTimeout must be a power of two above QuiesceSettle");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // At most one answer level; each rises only at the decision and falls only at the done.
  a_one_answer :
  assert property ($onehot0({acc_q, deny_imsic_q, deny_aplic_q, deny_busy_q}));
  a_answer_rise :
  assert property ($rose(
      {acc_q, deny_imsic_q, deny_aplic_q, deny_busy_q} != '0
  ) |-> $past(
      state_q == PHold && pq_req_s_i
  ));
  a_answer_fall :
  assert property ($fell(
      {acc_q, deny_imsic_q, deny_aplic_q, deny_busy_q} != '0
  ) |-> $past(
      state_q == PWaitDone && gw_resume_done_i
  ));
  // The accept only after the settle window with every unit idle and the gateway held.
  a_accept_idle :
  assert property ($rose(acc_q) |-> $past(all_idle && gw_wait_resume_i));
  // One resume pulse per request, only while the gateway's detector waits for it.
  a_resume_pulse :
  assert property (gw_resume_o |-> gw_wait_resume_i ##1 !gw_resume_o);
  a_resume_once :
  assert property (gw_resume_o |-> state_q == PWaitDone && resumed_q);
  // The reset flag only in PIdle (the reset's state); no request taken while the release is
  // pending.
  a_rst_flag_idle :
  assert property (rst_flag_q |-> state_q == PIdle);
  a_no_take_rst_pending :
  assert property (state_q == PIdle && rst_release_pending |=> state_q == PIdle);
  // The hold covers every state but PIdle, and the release from a fabric reset.
  a_hold_state :
  assert property ((state_q != PIdle) |-> hold_o);
  a_hold_rst_pending :
  assert property (rst_release_pending && pq_req_s_i |=> hold_o);
  a_hold_only :
  assert property (hold_o |-> (state_q != PIdle) || $past(rst_release_pending));
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {
        acc_o,
        deny_imsic_o,
        deny_aplic_o,
        deny_busy_o,
        resumed_o,
        busy_o,
        rst_flag_o,
        rst_release_pending_o,
        hold_o,
        gw_resume_o,
        pwr_qstate_o,
        pwr_light_idle_o,
        pwr_denied_o,
        pwr_deny_cause_o
      }
  ));
`endif

endmodule
`default_nettype wire
