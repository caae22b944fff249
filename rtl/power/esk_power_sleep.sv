`default_nettype none
// esk_power_sleep: the per-cluster sleep state of the power and quiesce controller, in the
// always-on clock and reset, so that a fabric reset loses none of it.
// Function: for each cluster c, clctrl.SLEEP (sleep_o[c]) is written by a four-phase request
// from the fabric half (set_req_s_i or clr_req_s_i, answered by wr_ack_o); SLEEP runs the
// cluster quiesce handshake with the CSR channel (ClAwake, ClQuiesce, ClAsleep, ClRelease);
// ASLEEP from the acknowledge after SLEEP = 1 until the acknowledge falls after SLEEP = 0.
// wake_cond_o[c] (the wake condition): the cluster is ASLEEP (in every state from the acknowledge until it is awake again)
// and one of its harts has an interrupt line high (line_s_i); asleep_o also masks the cluster's
// CSR request activity.
// Latency: every registered output is loaded from the next state: a write request seen at A0
// sets SLEEP, the acknowledge and the quiesce request at A0; wake_cond_o is combinational from the
// state and the synchronized line, so the wake request flop follows one cycle later.
// Handshakes: set/clr request against wr_ack_o, four-phase; quiesce_req_o against
// quiesce_ack_s_i four-phase (rise only with the acknowledge low, fall only after it was high).
// A fabric reset (rst_release_pending_i) clears the CSR channel's side of the handshake: no
// transition is taken on the acknowledge while its release is pending, and a release in progress
// is quiesced again.
module esk_power_sleep #(
    parameter int unsigned NumClusters = 1
) (
    // Always-on clock and reset
    input  logic                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Fabric half, synchronized: clctrl write requests (SLEEP = 1, SLEEP = 0); acknowledge
    input  logic [NumClusters-1:0] set_req_s_i,
    input  logic [NumClusters-1:0] clr_req_s_i,
    output logic [NumClusters-1:0] wr_ack_o,
    // clctrl.SLEEP (flops)
    output logic [NumClusters-1:0] sleep_o,
    // CSR channel, synchronized acknowledge; quiesce request (flops, synchronized there)
    output logic [NumClusters-1:0] quiesce_req_o,
    input  logic [NumClusters-1:0] quiesce_ack_s_i,
    // Fabric half is rst_release_pending from a fabric reset (esk_power_aon)
    input  logic                   rst_release_pending_i,
    // Interrupt line OR of each cluster's harts, synchronized
    input  logic [NumClusters-1:0] line_s_i,
    // ASLEEP (flops); wake condition (combinational from flops)
    output logic [NumClusters-1:0] asleep_o,
    output logic [NumClusters-1:0] wake_cond_o
);

  typedef enum logic [1:0] {
    ClAwake   = 2'd0,  // running: no quiesce request
    ClQuiesce = 2'd1,  // SLEEP = 1 (or a release lost to a fabric reset): request high
    ClAsleep  = 2'd2,  // drained and held in reset: ASLEEP
    ClRelease = 2'd3   // SLEEP = 0: request low, waiting for both halves to leave reset
  } cl_state_e;

  cl_state_e                   state_d   [NumClusters];
  cl_state_e                   state_q   [NumClusters];
  logic      [NumClusters-1:0] sleep_d;
  logic      [NumClusters-1:0] sleep_q;
  logic      [NumClusters-1:0] wr_ack_d;
  logic      [NumClusters-1:0] wr_ack_q;
  logic      [NumClusters-1:0] req_d;
  logic      [NumClusters-1:0] req_q;
  logic      [NumClusters-1:0] asleep_d;
  logic      [NumClusters-1:0] asleep_q;
  // The acknowledge was low in the previous cycle too: a fall caused by a fabric reset reaches
  // this side at most one cycle before rst_release_pending_i, so two cycles low with no reset
  // release pending is a real release.
  logic      [NumClusters-1:0] ack_low_q;

  // clctrl writes: one request at a time per cluster; the value is the request wire.
  always_comb begin : p_write_next
    for (int unsigned c = 0; c < NumClusters; c++) begin
      sleep_d[c]  = sleep_q[c];
      wr_ack_d[c] = wr_ack_q[c];
      if (!wr_ack_q[c] && set_req_s_i[c]) begin
        sleep_d[c]  = 1'b1;
        wr_ack_d[c] = 1'b1;
      end else if (!wr_ack_q[c] && clr_req_s_i[c]) begin
        sleep_d[c]  = 1'b0;
        wr_ack_d[c] = 1'b1;
      end else if (wr_ack_q[c] && !set_req_s_i[c] && !clr_req_s_i[c]) begin
        wr_ack_d[c] = 1'b0;
      end
    end
  end

  always_comb begin : p_state_next
    for (int unsigned c = 0; c < NumClusters; c++) begin
      state_d[c] = state_q[c];
      unique case (state_q[c])
        ClAwake: begin
          if (sleep_d[c] && !quiesce_ack_s_i[c] && !rst_release_pending_i) state_d[c] = ClQuiesce;
        end
        ClQuiesce: if (quiesce_ack_s_i[c] && !rst_release_pending_i) state_d[c] = ClAsleep;
        // The request falls only after the acknowledge, also after a fabric reset repeated the
        // quiesce (the CSR channel's timeout ends it without a hart clock).
        ClAsleep: begin
          if (!sleep_q[c] && quiesce_ack_s_i[c] && !rst_release_pending_i) state_d[c] = ClRelease;
        end
        ClRelease: begin
          // A fabric reset ends the CSR channel's release without its halves exit_phase reset:
          // quiesce again and release once more, so that the exit still waits for them.
          if (rst_release_pending_i) state_d[c] = ClQuiesce;
          else if (!quiesce_ack_s_i[c] && ack_low_q[c]) state_d[c] = ClAwake;
        end
        default:   state_d[c] = ClAwake;
      endcase
      req_d[c] = (state_d[c] == ClQuiesce) || (state_d[c] == ClAsleep);
      // ASLEEP stays through a quiesce that repeats a release.
      asleep_d[c] = (state_d[c] == ClAsleep) || (state_d[c] == ClRelease) ||
                    ((state_d[c] == ClQuiesce) && asleep_q[c]);
    end
  end

  always_comb begin : p_wake_cond
    for (int unsigned c = 0; c < NumClusters; c++) begin
      wake_cond_o[c] = asleep_q[c] && line_s_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= ClAwake;
      sleep_q   <= '0;
      wr_ack_q  <= '0;
      req_q     <= '0;
      asleep_q  <= '0;
      ack_low_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumClusters; c++) state_q[c] <= state_d[c];
      sleep_q   <= sleep_d;
      wr_ack_q  <= wr_ack_d;
      req_q     <= req_d;
      asleep_q  <= asleep_d;
      ack_low_q <= ~quiesce_ack_s_i;
    end
  end

  assign sleep_o       = sleep_q;
  assign wr_ack_o      = wr_ack_q;
  assign quiesce_req_o = req_q;
  assign asleep_o      = asleep_q;

  initial begin : p_param_check
    if (NumClusters < 1 || NumClusters > 32) begin
      $fatal(1, "esk_power_sleep %m: NumClusters must be 1..32");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < NumClusters; c++) begin : gen_chk
    // Write handshake: never both requests at once; the acknowledge rises only on a request
    // and falls only with both requests low.
    a_wr_one_req :
    assert property (!(set_req_s_i[c] && clr_req_s_i[c]));
    a_wr_ack_rise :
    assert property ($rose(wr_ack_o[c]) |-> $past(set_req_s_i[c] || clr_req_s_i[c]));
    a_wr_ack_fall :
    assert property ($fell(wr_ack_o[c]) |-> $past(!set_req_s_i[c] && !clr_req_s_i[c]));
    // SLEEP changes only with a write request taken.
    a_sleep_by_write :
    assert property (!$stable(sleep_o[c]) |-> $rose(wr_ack_o[c]));
    // Cluster quiesce four-phase order.
    a_req_rise :
    assert property ($rose(
        quiesce_req_o[c]
    ) |-> $past(
        !quiesce_ack_s_i[c] || rst_release_pending_i
    ));
    a_req_fall :
    assert property ($fell(
        quiesce_req_o[c]
    ) |-> $past(
        quiesce_ack_s_i[c] && !rst_release_pending_i
    ));
    // ASLEEP only after an acknowledge; it ends only in ClAwake.
    a_asleep_rise :
    assert property ($rose(asleep_o[c]) |-> $past(quiesce_ack_s_i[c]));
    a_asleep_fall :
    assert property ($fell(asleep_o[c]) |-> state_q[c] == ClAwake);
    // The wake condition only while ASLEEP, never in ClAwake.
    a_wake_cond_phase :
    assert property (wake_cond_o[c] |-> asleep_o[c] && state_q[c] != ClAwake);
  end

  a_known :
  assert property (!$isunknown({sleep_o, wr_ack_o, quiesce_req_o, asleep_o, wake_cond_o}));
`endif

endmodule
`default_nettype wire
