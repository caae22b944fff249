`default_nettype none
// esk_power: the power and quiesce controller: Q-channel device, QACTIVE, quiesce handshake,
// gateway arming and resume, light-idle clock gates, cluster sleep and the wake pairs.
// Function: holds every crossing of the unit (esk_sync) and the clock gates (esk_clk_gate) and
// connects the always-on slices (esk_power_aon, esk_power_sleep, esk_power_wake) with the
// fabric slices (esk_power_fab, esk_power_cluster). The cluster sleep state lives in the
// always-on domain, so a fabric reset does not lose it. Power states: run, light idle (a gate
// closed while its unit's clk_req is low, pwrctrl light idle enabled), deep idle (Q_STOPPED).
// Latency: a wired edge in deep idle raises qactive_o within 3 always-on cycles; an interrupt
// line of a sleeping cluster raises wake_req_o within 1 fabric + 4 always-on cycles. The gated
// clocks have no cycle of delay.
// Handshakes: Q-channel (AMBA Low Power Interface) on qreqn_i/qacceptn_o/qdeny_o/qactive_o;
// four-phase wake_req_o/wake_ack_i, cluster_quiesce_req_o/_ack_i and the clctrl write per
// cluster; the gateway hand-over. A fabric reset alone may come at any moment: the reset flag
// and its acknowledge end an engaged request, so every handshake completes.
// Constraints: the inputs marked async are false paths into their synchronizers; the
// flop-to-flop crossings between the slices need a datapath-only max delay of one receiving
// period. The power status crossing needs a fabric clock above twice the always-on clock.
module esk_power #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumClusters = Cfg.NumClusters,
    localparam int unsigned       NumHarts    = Cfg.NumHarts
) (
    // Clocks and synchronized resets; scan test enable
    input  logic                                   clk_fabric_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_fabric_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   clk_aon_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_aon_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   test_en_i,
    // Q-channel (qreqn_i asynchronous; the outputs are always-on flops)
    input  logic                                   qreqn_i,
    output logic                                   qacceptn_o,
    output logic                                   qdeny_o,
    output logic                                   qactive_o,
    // Wake pairs, always-on (wake_ack_i asynchronous)
    output logic                 [NumClusters-1:0] wake_req_o,
    input  logic                 [NumClusters-1:0] wake_ack_i,
    // Raw request valids, asynchronous to the always-on clock: bit 0 AW, bit 1 AR; per hart
    // the CSR channel's hart_req_active (a hart-clock flop: request valid while the port is
    // open, low while it is closed or the cluster is in reset)
    input  logic                 [            1:0] imsic_axi_valid_i,
    input  logic                 [            1:0] aplic_axi_valid_i,
    input  logic                 [   NumHarts-1:0] hart_req_valid_i,
    // Gateway, always-on slice: arm, freeze; next activity, recording
    output logic                                   gw_arm_o,
    output logic                                   gw_freeze_o,
    input  logic                                   gw_activity_next_i,
    input  logic                                   gw_recording_i,
    // Gateway, fabric slice: resume pulse; held and waiting for it; done pulse
    output logic                                   gw_resume_o,
    input  logic                                   gw_wait_resume_i,
    input  logic                                   gw_resume_done_i,
    // Unit idle levels, fabric
    input  logic                                   ingress_idle_i,
    input  logic                                   aplic_idle_i,
    input  logic                                   notifier_idle_i,
    input  logic                                   router_idle_i,
    input  logic                                   msi_master_idle_i,
    input  logic                                   bank_idle_i,
    input  logic                                   top_idle_i,
    input  logic                                   idc_idle_i,
    input  logic                 [NumClusters-1:0] cluster_idle_i,
    // Slave-port register slices, fabric: hold; a new AW or AR waits at the held port
    output logic                                   hold_o,
    input  logic                                   imsic_req_pending_i,
    input  logic                                   aplic_req_pending_i,
    // Light idle: clock requests (fabric, from flops of the ungated fabric clock) and the gated
    // clocks
    input  logic                                   bank_clk_req_i,
    input  logic                                   notifier_clk_req_i,
    input  logic                 [NumClusters-1:0] cluster_clk_req_i,
    output logic                                   clk_bank_o,
    output logic                                   clk_notifier_o,
    output logic                 [NumClusters-1:0] clk_cluster_o,
    // Control and status page, fabric: pwrctrl light-idle enable; clctrl write (pulse per
    // cluster, the written SLEEP) and the SLEEP read value (held in the always-on domain)
    input  logic                                   light_idle_en_i,
    input  logic                 [NumClusters-1:0] sleep_wr_i,
    input  logic                                   sleep_wdata_i,
    output logic                 [NumClusters-1:0] cl_sleep_o,
    // CSR channel, fabric: cluster quiesce handshake
    output logic                 [NumClusters-1:0] cluster_quiesce_req_o,
    input  logic                 [NumClusters-1:0] cluster_quiesce_ack_i,
    // Interrupt lines for the wake rule, fabric
    input  logic                 [   NumHarts-1:0] fab_meip_i,
    input  logic                 [   NumHarts-1:0] fab_seip_i,
    input  logic                 [   NumHarts-1:0] fab_sgeip_i,
    // Control and status page, fabric: pwrstatus and clstatus fields (flops; ASLEEP and WAKE
    // synchronized from the always-on domain)
    output esk_pkg::esk_qstate_e                   pwr_qstate_o,
    output logic                                   pwr_light_idle_o,
    output logic                                   pwr_denied_o,
    output esk_pkg::esk_qdeny_e                    pwr_deny_cause_o,
    output logic                 [NumClusters-1:0] cl_asleep_o,
    output logic                 [NumClusters-1:0] cl_wake_o,
    output logic                 [NumClusters-1:0] cl_pending_o
);

  localparam int unsigned StatusW = $bits(esk_pkg::esk_qstate_e) + 1 + $bits(esk_pkg::esk_qdeny_e);
  // Fixed constants of the quiesce decision (unit page, section "Parameters").
  localparam int unsigned QuiesceSettle = 8;
  localparam int unsigned QuiesceTimeout = 1024;
  // Always-on cycles the gateway arm stays low before it rises again, and stays high before the
  // exit may release it (esk_power_aon).
  localparam int unsigned ArmLowCycles = 4;
  localparam int unsigned ArmHighCycles = 3;
  // Simulation check only: always-on cycles of margin over the fabric's quiesce time-out for the
  // longest stay in Q_REQUEST, Q_EXIT or Q_CONTINUE.
  localparam int unsigned ResponseMargin = 64;
  // Flops of every synchronizer between the slices.
  localparam int unsigned SyncStages = 2;

  // ---------------------------------------------------------------------------------------------
  // Always-on side of the crossings
  // ---------------------------------------------------------------------------------------------
  logic                                   aon_qreqn;
  logic                 [            3:0] aon_axi;  // {APLIC AR, APLIC AW, IMSIC AR, IMSIC AW}
  logic                 [   NumHarts-1:0] aon_csr;
  logic                 [NumClusters-1:0] aon_wake_ack;
  logic                                   aon_fab_acc;
  logic                                   aon_fab_deny_imsic;
  logic                                   aon_fab_deny_aplic;
  logic                                   aon_fab_deny_busy;
  logic                                   aon_fab_resumed;
  logic                                   aon_fab_busy;
  logic                                   aon_fab_rst_flag;
  logic                                   aon_rst_flag_ack;
  logic                                   aon_rst_release_pending;
  logic                 [NumClusters-1:0] aon_set_req;
  logic                 [NumClusters-1:0] aon_clr_req;
  logic                 [NumClusters-1:0] aon_wr_ack;
  logic                 [NumClusters-1:0] aon_sleep;
  logic                 [NumClusters-1:0] aon_quiesce_req;
  logic                 [NumClusters-1:0] aon_quiesce_ack;
  logic                 [NumClusters-1:0] aon_line;
  logic                 [NumClusters-1:0] aon_asleep;
  logic                 [NumClusters-1:0] aon_wake_cond;
  logic                 [   NumHarts-1:0] aon_csr_awake;
  logic                                   aon_pq_req;
  logic                                   aon_wake_busy;
  esk_pkg::esk_qstate_e                   aon_qstate;
  logic                                   aon_denied;
  esk_pkg::esk_qdeny_e                    aon_cause;

  // Fabric side
  logic                                   fab_pq_req;
  logic                                   fab_acc;
  logic                                   fab_deny_imsic;
  logic                                   fab_deny_aplic;
  logic                                   fab_deny_busy;
  logic                                   fab_resumed;
  logic                                   fab_busy;
  logic                                   fab_rst_flag;
  logic                                   fab_rst_flag_ack;
  logic                                   fab_rst_release_pending;
  logic                 [NumClusters-1:0] fab_set_req;
  logic                 [NumClusters-1:0] fab_clr_req;
  logic                 [NumClusters-1:0] fab_wr_ack;
  logic                 [NumClusters-1:0] fab_sleep;
  logic                 [NumClusters-1:0] fab_line;
  logic                                   fab_cluster_rest;
  logic                 [    StatusW-1:0] fab_status;
  esk_pkg::esk_qstate_e                   fab_qstate;
  logic                                   fab_denied;
  esk_pkg::esk_qdeny_e                    fab_cause;
  logic                                   gates_closed;

  esk_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b1)
  ) i_sync_qreqn (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   (qreqn_i),
      .q_o   (aon_qreqn)
  );

  esk_sync #(
      .Width     (4),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_axi (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   ({aplic_axi_valid_i, imsic_axi_valid_i}),
      .q_o   (aon_axi)
  );

  esk_sync #(
      .Width     (NumHarts),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_csr (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   (hart_req_valid_i),
      .q_o   (aon_csr)
  );

  esk_sync #(
      .Width     (NumClusters),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_wake_ack (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   (wake_ack_i),
      .q_o   (aon_wake_ack)
  );

  // Fabric levels, each held for a whole handshake phase (the reset flag until its acknowledge is seen).
  esk_sync #(
      .Width     (7),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_fab (
      .clk_i(clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i({
        fab_rst_flag, fab_busy, fab_resumed, fab_deny_busy, fab_deny_aplic, fab_deny_imsic, fab_acc
      }),
      .q_o({
        aon_fab_rst_flag,
        aon_fab_busy,
        aon_fab_resumed,
        aon_fab_deny_busy,
        aon_fab_deny_aplic,
        aon_fab_deny_imsic,
        aon_fab_acc
      })
  );

  // Per cluster: the clctrl write requests (one wire per value, so each bit is used alone), the
  // CSR channel's quiesce acknowledge (a fabric flop) and the registered interrupt line OR.
  esk_sync #(
      .Width     (4 * NumClusters),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_cluster (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   ({fab_line, cluster_quiesce_ack_i, fab_clr_req, fab_set_req}),
      .q_o   ({aon_line, aon_quiesce_ack, aon_clr_req, aon_set_req})
  );

  // ---------------------------------------------------------------------------------------------
  // Fabric side of the crossings
  // ---------------------------------------------------------------------------------------------
  // Quiesce request and the acknowledge of the reset flag, two independent levels.
  esk_sync #(
      .Width     (2),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_pq_req (
      .clk_i (clk_fabric_i),
      .rst_ni(rst_fabric_ni),
      .d_i   ({aon_rst_flag_ack, aon_pq_req}),
      .q_o   ({fab_rst_flag_ack, fab_pq_req})
  );

  // Quasi-static always-on flops; esk_power_fab filters a value whose bits arrive apart.
  esk_sync #(
      .Width     (StatusW),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_status (
      .clk_i (clk_fabric_i),
      .rst_ni(rst_fabric_ni),
      .d_i   ({aon_qstate, aon_denied, aon_cause}),
      .q_o   (fab_status)
  );

  assign fab_qstate = esk_pkg::esk_qstate_e'(fab_status[StatusW-1-:$bits(esk_pkg::esk_qstate_e)]);
  assign fab_denied = fab_status[$bits(esk_pkg::esk_qdeny_e)];
  assign fab_cause  = esk_pkg::esk_qdeny_e'(fab_status[$bits(esk_pkg::esk_qdeny_e)-1:0]);

  // Per cluster, always-on flops: the clctrl write acknowledge, SLEEP, the quiesce request to
  // the CSR channel (the synchronizer's last flop is the fabric's cluster_quiesce_req_o), and
  // the status bits ASLEEP and WAKE. Each bit is used alone: SLEEP is read only once the write
  // handshake has ended (esk_power_cluster), two or more always-on cycles after it changed.
  esk_sync #(
      .Width     (5 * NumClusters),
      .Stages    (SyncStages),
      .ResetValue('0)
  ) i_sync_sleep (
      .clk_i (clk_fabric_i),
      .rst_ni(rst_fabric_ni),
      .d_i   ({wake_req_o, aon_asleep, aon_quiesce_req, aon_sleep, aon_wr_ack}),
      .q_o   ({cl_wake_o, cl_asleep_o, cluster_quiesce_req_o, fab_sleep, fab_wr_ack})
  );

  // ---------------------------------------------------------------------------------------------
  // Always-on slices
  // ---------------------------------------------------------------------------------------------
  esk_power_aon #(
      .ArmGap       (ArmLowCycles),
      .ArmMinAge    (ArmHighCycles),
      .ResponseBound(QuiesceTimeout + ResponseMargin)
  ) i_aon (
      .clk_i                (clk_aon_i),
      .rst_ni               (rst_aon_ni),
      .qreqn_s_i            (aon_qreqn),
      .qacceptn_o           (qacceptn_o),
      .qdeny_o              (qdeny_o),
      .qactive_o            (qactive_o),
      .fab_acc_s_i          (aon_fab_acc),
      .fab_deny_imsic_s_i   (aon_fab_deny_imsic),
      .fab_deny_aplic_s_i   (aon_fab_deny_aplic),
      .fab_deny_busy_s_i    (aon_fab_deny_busy),
      .fab_resumed_s_i      (aon_fab_resumed),
      .fab_busy_s_i         (aon_fab_busy),
      .fab_rst_flag_s_i     (aon_fab_rst_flag),
      .rst_flag_ack_o       (aon_rst_flag_ack),
      .rst_release_pending_o(aon_rst_release_pending),
      .pq_req_o             (aon_pq_req),
      .axi_imsic_s_i        (|aon_axi[1:0]),
      .axi_aplic_s_i        (|aon_axi[3:2]),
      .csr_req_s_i          (|aon_csr_awake),
      .wake_busy_i          (aon_wake_busy),
      .gw_arm_o             (gw_arm_o),
      .gw_freeze_o          (gw_freeze_o),
      .gw_activity_next_i   (gw_activity_next_i),
      .gw_recording_i       (gw_recording_i),
      .qstate_o             (aon_qstate),
      .denied_o             (aon_denied),
      .deny_cause_o         (aon_cause)
  );

  esk_power_sleep #(
      .NumClusters(NumClusters)
  ) i_sleep (
      .clk_i                (clk_aon_i),
      .rst_ni               (rst_aon_ni),
      .set_req_s_i          (aon_set_req),
      .clr_req_s_i          (aon_clr_req),
      .wr_ack_o             (aon_wr_ack),
      .sleep_o              (aon_sleep),
      .quiesce_req_o        (aon_quiesce_req),
      .quiesce_ack_s_i      (aon_quiesce_ack),
      .rst_release_pending_i(aon_rst_release_pending),
      .line_s_i             (aon_line),
      .asleep_o             (aon_asleep),
      .wake_cond_o          (aon_wake_cond)
  );

  // A cluster that is asleep never raises QACTIVE or the CSR deny cause with its request
  // activity, whatever its port does (the CSR channel masks it already with the port state).
  for (genvar c = 0; c < NumClusters; c++) begin : gen_csr_mask
    for (genvar j = 0; j < Cfg.HartsPerCluster; j++) begin : gen_hart
      assign aon_csr_awake[c*Cfg.HartsPerCluster+j] =
          aon_csr[c*Cfg.HartsPerCluster+j] && !aon_asleep[c];
    end
  end

  esk_power_wake #(
      .NumClusters(NumClusters)
  ) i_wake (
      .clk_i      (clk_aon_i),
      .rst_ni     (rst_aon_ni),
      .wake_cond_i(aon_wake_cond),
      .ack_s_i    (aon_wake_ack),
      .wake_req_o (wake_req_o),
      .wake_busy_o(aon_wake_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Fabric slices
  // ---------------------------------------------------------------------------------------------
  esk_power_fab #(
      .Cfg           (Cfg),
      .QuiesceSettle (QuiesceSettle),
      .QuiesceTimeout(QuiesceTimeout)
  ) i_fab (
      .clk_i                (clk_fabric_i),
      .rst_ni               (rst_fabric_ni),
      .pq_req_s_i           (fab_pq_req),
      .rst_flag_o           (fab_rst_flag),
      .rst_flag_ack_s_i     (fab_rst_flag_ack),
      .acc_o                (fab_acc),
      .deny_imsic_o         (fab_deny_imsic),
      .deny_aplic_o         (fab_deny_aplic),
      .deny_busy_o          (fab_deny_busy),
      .resumed_o            (fab_resumed),
      .busy_o               (fab_busy),
      .ingress_idle_i       (ingress_idle_i),
      .aplic_idle_i         (aplic_idle_i),
      .notifier_idle_i      (notifier_idle_i),
      .router_idle_i        (router_idle_i),
      .msi_master_idle_i    (msi_master_idle_i),
      .bank_idle_i          (bank_idle_i),
      .top_idle_i           (top_idle_i),
      .idc_idle_i           (idc_idle_i),
      .cluster_idle_i       (cluster_idle_i),
      .cluster_rest_i       (fab_cluster_rest),
      .rst_release_pending_o(fab_rst_release_pending),
      .hold_o               (hold_o),
      .imsic_req_pending_i  (imsic_req_pending_i),
      .aplic_req_pending_i  (aplic_req_pending_i),
      .gw_resume_o          (gw_resume_o),
      .gw_wait_resume_i     (gw_wait_resume_i),
      .gw_resume_done_i     (gw_resume_done_i),
      .aon_qstate_s_i       (fab_qstate),
      .aon_denied_s_i       (fab_denied),
      .aon_cause_s_i        (fab_cause),
      .gates_closed_i       (gates_closed),
      .pwr_qstate_o         (pwr_qstate_o),
      .pwr_light_idle_o     (pwr_light_idle_o),
      .pwr_denied_o         (pwr_denied_o),
      .pwr_deny_cause_o     (pwr_deny_cause_o)
  );

  esk_power_cluster #(
      .Cfg(Cfg)
  ) i_cluster (
      .clk_i                (clk_fabric_i),
      .rst_ni               (rst_fabric_ni),
      .wr_i                 (sleep_wr_i),
      .wdata_i              (sleep_wdata_i),
      .sleep_o              (cl_sleep_o),
      .set_req_o            (fab_set_req),
      .clr_req_o            (fab_clr_req),
      .wr_ack_s_i           (fab_wr_ack),
      .sleep_s_i            (fab_sleep),
      .rst_release_pending_i(fab_rst_release_pending),
      .quiesce_req_i        (cluster_quiesce_req_o),
      .quiesce_ack_i        (cluster_quiesce_ack_i),
      .meip_i               (fab_meip_i),
      .seip_i               (fab_seip_i),
      .sgeip_i              (fab_sgeip_i),
      .line_o               (fab_line),
      .rest_o               (fab_cluster_rest)
  );

  // clstatus.PENDING: the registered line OR, a fabric flop.
  assign cl_pending_o = fab_line;

  // ---------------------------------------------------------------------------------------------
  // Light-idle clock gates. Each enable is the OR of the unit's clk_req and the inverted pwrctrl
  // flop: flops of the ungated fabric clock and reset, or a few gates from them (the units'
  // contract), and no term of another clock or reset domain; each gate's latch captures its
  // enable at the rising edge, so the enable settles within the cycle and never cuts a pulse.
  // ---------------------------------------------------------------------------------------------
  logic                   bank_en;
  logic                   notifier_en;
  logic [NumClusters-1:0] cluster_en;

  always_comb begin : p_gate_en
    bank_en      = bank_clk_req_i || !light_idle_en_i;
    notifier_en  = notifier_clk_req_i || !light_idle_en_i;
    cluster_en   = cluster_clk_req_i | {NumClusters{!light_idle_en_i}};
    gates_closed = !test_en_i && !(bank_en && notifier_en && (&cluster_en));
  end

  esk_clk_gate i_gate_bank (
      .clk_i    (clk_fabric_i),
      .en_i     (bank_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_bank_o)
  );

  esk_clk_gate i_gate_notifier (
      .clk_i    (clk_fabric_i),
      .en_i     (notifier_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_notifier_o)
  );

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster_gate
    esk_clk_gate i_gate (
        .clk_i    (clk_fabric_i),
        .en_i     (cluster_en[c]),
        .test_en_i(test_en_i),
        .clk_o    (clk_cluster_o[c])
    );
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_power %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  // Each gate's latched enable changes only while its clock is low: it is stable while the
  // clock is high, so the gated clock never carries a cut or a late pulse.
  always @(i_gate_bank.en_latched) begin : p_chk_gate_bank
    if (rst_fabric_ni) begin
      a_gate_bank_stable : assert (!clk_fabric_i);
    end
  end
  always @(i_gate_notifier.en_latched) begin : p_chk_gate_notifier
    if (rst_fabric_ni) begin
      a_gate_notifier_stable : assert (!clk_fabric_i);
    end
  end
  for (genvar c = 0; c < NumClusters; c++) begin : gen_chk_gate
    always @(gen_cluster_gate[c].i_gate.en_latched) begin : p_chk_gate_cluster
      if (rst_fabric_ni) begin
        a_gate_cluster_stable : assert (!clk_fabric_i);
      end
    end
  end

  // Each gate enable is built from flops of the ungated fabric clock: with zero-delay flops it
  // changes only in the time step of a rising edge of clk_fabric_i (or with the fabric reset's
  // assertion). A term of another clock, or an asynchronous reset of another domain, would
  // change it at another time.
  longint unsigned chk_fab_rise_time;
  // Blocking on purpose: the time of the edge is recorded before the flops it clocks update.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_fabric_i) begin : p_chk_fab_rise
    chk_fab_rise_time = $time;
  end
  /* verilator lint_on BLKSEQ */
  always @(bank_en or notifier_en or cluster_en) begin : p_chk_gate_en_source
    if (rst_fabric_ni === 1'b1 && $time != 0) begin
      a_gate_en_from_fabric_flops :
      assert (clk_fabric_i === 1'b1 && chk_fab_rise_time == $time)
      else $error("%m: a clock-gate enable changed outside a rising edge of the fabric clock");
    end
  end

  // Known outputs after reset.
  a_known_fab :
  assert property (@(posedge clk_fabric_i) disable iff (!rst_fabric_ni) !$isunknown(
      {hold_o, gw_resume_o, cluster_quiesce_req_o, cl_sleep_o, cl_asleep_o, cl_wake_o, cl_pending_o}
  ));
  a_known_aon :
  assert property (@(posedge clk_aon_i) disable iff (!rst_aon_ni) !$isunknown(
      {qacceptn_o, qdeny_o, qactive_o, wake_req_o, gw_arm_o, gw_freeze_o}
  ));
`endif

endmodule
`default_nettype wire
