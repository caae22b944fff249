`default_nettype none
// esk_power_cluster: the per-cluster sleep state machines of the power and quiesce controller,
// in the fabric clock.
// Function: for each cluster c, clctrl.SLEEP (sleep_i[c]) runs the four-phase cluster quiesce
// handshake with the CSR channel (ClAwake, ClQuiesce, ClAsleep, ClRelease); ASLEEP from the
// acknowledge after SLEEP = 1 until the acknowledge falls after SLEEP = 0. The wake condition
// want_o[c] = ClAsleep and an interrupt line of one of the cluster's harts high (meip, seip, or
// sgeip: a guest line whose hgeie bit is set); pending_o[c] the line OR alone.
// Latency: every output is a flop loaded from the next state and the current lines: a line high
// in cycle F0 makes want_o high at F1; SLEEP = 1 raises the quiesce request one cycle later.
// Handshakes: cluster_quiesce_req_o / cluster_quiesce_ack_i four-phase: the request rises only
// while the acknowledge is low and falls only after it was high. sleeping_o and want_o are read
// by the always-on half through esk_sync.
module esk_power_cluster #(
    parameter  esk_pkg::esk_cfg_t Cfg             = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumClusters     = Cfg.NumClusters,
    localparam int unsigned       NumHarts        = Cfg.NumHarts,
    localparam int unsigned       HartsPerCluster = Cfg.HartsPerCluster
) (
    // Fabric clock (ungated) and reset
    input  logic                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Control and status page: clctrl.SLEEP per cluster
    input  logic [NumClusters-1:0] sleep_i,
    // CSR channel: cluster quiesce request (flops) and acknowledge
    output logic [NumClusters-1:0] quiesce_req_o,
    input  logic [NumClusters-1:0] quiesce_ack_i,
    // Interrupt lines of every hart, fabric domain
    input  logic [   NumHarts-1:0] meip_i,
    input  logic [   NumHarts-1:0] seip_i,
    input  logic [   NumHarts-1:0] sgeip_i,
    // clstatus ASLEEP and PENDING; sleep period and wake condition for the always-on half
    output logic [NumClusters-1:0] asleep_o,
    output logic [NumClusters-1:0] pending_o,
    output logic [NumClusters-1:0] sleeping_o,
    output logic [NumClusters-1:0] want_o
);

  typedef enum logic [1:0] {
    ClAwake   = 2'd0,  // running: no quiesce request
    ClQuiesce = 2'd1,  // SLEEP = 1: request high, waiting for the drain and reset
    ClAsleep  = 2'd2,  // drained and held in reset: ASLEEP, wake rule active
    ClRelease = 2'd3   // SLEEP = 0: request low, waiting for both halves to leave reset
  } cl_state_e;

  cl_state_e                   state_d    [NumClusters];
  cl_state_e                   state_q    [NumClusters];
  logic      [NumClusters-1:0] line_any;
  logic      [NumClusters-1:0] req_d;
  logic      [NumClusters-1:0] req_q;
  logic      [NumClusters-1:0] asleep_d;
  logic      [NumClusters-1:0] asleep_q;
  logic      [NumClusters-1:0] sleeping_d;
  logic      [NumClusters-1:0] sleeping_q;
  logic      [NumClusters-1:0] want_d;
  logic      [NumClusters-1:0] want_q;
  logic      [NumClusters-1:0] pending_q;

  // Hart h = c * HartsPerCluster + j is in cluster c.
  always_comb begin : p_lines
    for (int unsigned c = 0; c < NumClusters; c++) begin
      line_any[c] = |(meip_i[c*HartsPerCluster+:HartsPerCluster] |
                      seip_i[c*HartsPerCluster+:HartsPerCluster] |
                      sgeip_i[c*HartsPerCluster+:HartsPerCluster]);
    end
  end

  always_comb begin : p_state_next
    for (int unsigned c = 0; c < NumClusters; c++) begin
      state_d[c] = state_q[c];
      unique case (state_q[c])
        ClAwake:   if (sleep_i[c] && !quiesce_ack_i[c]) state_d[c] = ClQuiesce;
        ClQuiesce: if (quiesce_ack_i[c]) state_d[c] = ClAsleep;
        ClAsleep:  if (!sleep_i[c]) state_d[c] = ClRelease;
        ClRelease: if (!quiesce_ack_i[c]) state_d[c] = ClAwake;
        default:   state_d[c] = ClAwake;
      endcase
      req_d[c]      = (state_d[c] == ClQuiesce) || (state_d[c] == ClAsleep);
      asleep_d[c]   = (state_d[c] == ClAsleep) || (state_d[c] == ClRelease);
      sleeping_d[c] = state_d[c] == ClAsleep;
      want_d[c]     = sleeping_d[c] && line_any[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= ClAwake;
      req_q      <= '0;
      asleep_q   <= '0;
      sleeping_q <= '0;
      want_q     <= '0;
      pending_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= state_d[c];
      req_q      <= req_d;
      asleep_q   <= asleep_d;
      sleeping_q <= sleeping_d;
      want_q     <= want_d;
      pending_q  <= line_any;
    end
  end

  assign quiesce_req_o = req_q;
  assign asleep_o      = asleep_q;
  assign sleeping_o    = sleeping_q;
  assign want_o        = want_q;
  assign pending_o     = pending_q;

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_power_cluster %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < NumClusters; c++) begin : gen_chk
    // Cluster quiesce four-phase order.
    a_req_rise :
    assert property ($rose(quiesce_req_o[c]) |-> $past(!quiesce_ack_i[c]));
    a_req_fall :
    assert property ($fell(quiesce_req_o[c]) |-> $past(quiesce_ack_i[c]));
    // The wake condition only while asleep; ASLEEP covers the sleep period.
    a_want_sleeping :
    assert property (want_o[c] |-> sleeping_o[c] && asleep_o[c]);
  end

  a_known :
  assert property (!$isunknown({quiesce_req_o, asleep_o, sleeping_o, want_o, pending_o}));
`endif

endmodule
`default_nettype wire
