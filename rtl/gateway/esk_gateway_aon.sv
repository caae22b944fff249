`default_nettype none
// esk_gateway_aon: always-on slice of the wired-source gateway; bit j is source j + 1.
//
// Function: while armed (arm_i) and once the fabric detector is held (fab_held_i), the slice
// keeps per source the last always-on sample (prev_q) and a flag of two or more transitions
// (cnt_two_q) in the sequence "fabric's frozen sample (fab_sample_i), own samples". One or more
// transitions is not stored: it is (last sample != frozen sample) or two or more, since an odd
// count changes the value and an even one keeps it. The first recording cycle (StStart) takes
// the difference between the frozen sample and the first own sample. Frozen (freeze_i) it holds
// both; disarmed it clears the flag. activity_o = registered OR over active sources of a
// transition seen in this arming (the frozen-to-first difference, then each own transition),
// held until the disarm; activity_next_o is its D input, for the power controller's QACTIVE
// flop; both come from flops only (state, samples, flags).
// Latency: an input edge captured at A1 and A2 (synchronizer) sets activity_o at A3. Recording
// starts two cycles after the held flag arrives (StWait, StStart). The cycle in which freeze_i
// is first seen still counts, so the last counted sample is two cycles older than that edge.
// activity_o falls one cycle after the disarm is seen.
// Handshakes: arm_i rises while the fabric clock runs and stays high until the fabric has
// resumed; freeze_i only while arm_i. armed_o, frozen_o, aon_sample_o and cnt_two_o are flops
// read by the fabric through esk_sync: cnt_two_q and prev_q change last at the clock edge where
// frozen_o rises. A new arming waits until the fabric's held flag from the previous one has
// cleared (the fabric has seen the disarm).
module esk_gateway_aon #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources
) (
    // Always-on clock and reset
    input  logic                  clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Inputs synchronized in the always-on clock
    input  logic [NumSources-1:0] irq_sync_i,
    // From the fabric slice, through esk_sync: frozen raw sample, edge or level mode, held
    input  logic [NumSources-1:0] fab_sample_i,
    input  logic [NumSources-1:0] fab_active_i,
    input  logic                  fab_held_i,
    // Power controller: record events, stop recording and hold; event recorded
    input  logic                  arm_i,
    input  logic                  freeze_i,
    output logic                  activity_o,
    // Power controller: next value of activity_o (its QACTIVE flop takes it at the same edge);
    // recording (StStart or StRecord), from the state flop
    output logic                  activity_next_o,
    output logic                  recording_o,
    // To the fabric slice, registered (read there through esk_sync): last sample, two or more
    // transitions, armed, frozen
    output logic [NumSources-1:0] aon_sample_o,
    output logic [NumSources-1:0] aon_cnt_two_o,
    output logic                  armed_o,
    output logic                  frozen_o
);

  typedef enum logic [2:0] {
    StIdle   = 3'd0,  // disarmed, flags zero
    StWait   = 3'd1,  // armed, waiting for the fabric detector to hold
    StStart  = 3'd2,  // first recording cycle: compare with the fabric's frozen sample
    StRecord = 3'd3,  // recording
    StFrozen = 3'd4   // holding the flags and the last sample for the fabric
  } aon_state_e;

  aon_state_e                  state_d;
  aon_state_e                  state_q;
  logic                        armed_d;
  logic                        armed_q;
  logic                        frozen_d;
  logic                        frozen_q;
  logic                        activity_d;
  logic                        activity_q;
  logic       [NumSources-1:0] cnt_two_d;
  logic       [NumSources-1:0] cnt_two_q;
  logic                        prev_en;
  logic       [NumSources-1:0] prev_d;
  logic       [NumSources-1:0] prev_q;

  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (arm_i && !fab_held_i) state_d = StWait;
      end
      // A freeze waits for the held flag too, so that the last sample handed to the fabric is
      // its frozen sample (the held flag and the sample cross in one synchronizer bank).
      StWait: begin
        if (!arm_i) state_d = StIdle;
        else if (fab_held_i && freeze_i) state_d = StFrozen;
        else if (fab_held_i) state_d = StStart;
      end
      StStart: begin
        if (!arm_i) state_d = StIdle;
        else if (freeze_i) state_d = StFrozen;
        else state_d = StRecord;
      end
      StRecord: begin
        if (!arm_i) state_d = StIdle;
        else if (freeze_i) state_d = StFrozen;
      end
      StFrozen: begin
        if (!arm_i) state_d = StIdle;
      end
      default: state_d = StIdle;
    endcase
    armed_d  = state_d != StIdle;
    frozen_d = state_d == StFrozen;
  end

  // ---------------------------------------------------------------------------------------------
  // Transitions and flags. StStart and StRecord count in every cycle, the freeze cycle and the
  // cycle of the disarm included, so cnt_two_q and prev_q change last at the edge where frozen_q
  // rises (the fabric waits two cycles of the flag before it reads them). Everything here comes
  // from the state flop, the samples and the flags, not from arm_i or freeze_i: activity_next_o
  // is an output, and no input may reach an output without a flop.
  // ---------------------------------------------------------------------------------------------
  logic                  count_en;
  // prev_q and cnt_two_q hold a recording (StStart, StRecord, StFrozen)
  logic                  counted;
  // One or more transitions up to prev_q. It reads the fabric's sample in every recording
  // cycle; that sample moves only for a source whose mode changed while held (which the take
  // leaves alone) and in a fabric reset (after which every source is Inactive at the take).
  logic [NumSources-1:0] cnt_one;
  logic [NumSources-1:0] trans_fab;  // fabric's frozen sample to the first own sample
  logic [NumSources-1:0] trans;  // prev_q to this cycle's sample

  always_comb begin : p_trans
    count_en  = (state_q == StStart) || (state_q == StRecord);
    counted   = count_en || (state_q == StFrozen);
    cnt_one   = {NumSources{counted}} & ((prev_q ^ fab_sample_i) | cnt_two_q);
    trans_fab = {NumSources{state_q == StStart}} & (prev_q ^ fab_sample_i);
    trans     = {NumSources{count_en}} & (prev_q ^ irq_sync_i);
  end

  always_comb begin : p_cnt_next
    cnt_two_d = cnt_two_q;
    if (!arm_i || (state_q == StIdle) || (state_q == StWait)) begin
      cnt_two_d = '0;
    end else if (count_en) begin
      cnt_two_d = cnt_two_q | (cnt_one & trans);
    end
  end

  // Before recording prev_q follows the fabric's sample (a freeze before the start then hands
  // the fabric its own sample back, with no transition recorded); in the cycle the held flag
  // arrives it takes the first own sample captured after the hold; while recording, each own
  // sample.
  always_comb begin : p_prev_next
    prev_en = 1'b0;
    prev_d  = irq_sync_i;
    unique case (state_q)
      StIdle: begin
        prev_en = 1'b1;
        prev_d  = fab_sample_i;
      end
      StWait: begin
        prev_en = 1'b1;
        prev_d  = (arm_i && !freeze_i && fab_held_i) ? irq_sync_i : fab_sample_i;
      end
      StStart, StRecord: prev_en = count_en;
      default:           prev_en = 1'b0;
    endcase
  end

  // Held within an arming: once an active source has a transition, activity stays until the
  // disarm. The fabric's sample is read for it in StStart only.
  assign activity_d = counted && (activity_q || |(fab_active_i & (trans_fab | trans)));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      state_q    <= StIdle;
      armed_q    <= 1'b0;
      frozen_q   <= 1'b0;
      activity_q <= 1'b0;
      cnt_two_q  <= '0;
    end else begin
      state_q    <= state_d;
      armed_q    <= armed_d;
      frozen_q   <= frozen_d;
      activity_q <= activity_d;
      cnt_two_q  <= cnt_two_d;
    end
  end

  // Datapath: loaded before every use (StIdle and StWait load it every cycle), no reset.
  always_ff @(posedge clk_i) begin : p_prev_reg
    if (prev_en) begin
      prev_q <= prev_d;
    end
  end

  assign activity_o      = activity_q;
  assign activity_next_o = activity_d;
  assign recording_o     = count_en;
  assign aon_sample_o    = prev_q;
  assign aon_cnt_two_o   = cnt_two_q;
  assign armed_o         = armed_q;
  assign frozen_o        = frozen_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_gateway_aon %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  // Cycles spent in StWait: the fabric clock must run until the detector holds.
  int unsigned chk_wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_wait
    if (!rst_ni) begin
      chk_wait_cycles <= 0;
    end else if (state_q == StWait) begin
      chk_wait_cycles <= chk_wait_cycles + 1;
    end else begin
      chk_wait_cycles <= 0;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // No transitions outside recording.
  a_cnt_idle :
  assert property ((state_q == StIdle || state_q == StWait) |-> (cnt_two_q == '0));
  // Frozen: flags and last sample held.
  a_frozen_hold :
  assert property (state_q == StFrozen && arm_i |=> $stable(cnt_two_q) && $stable(prev_q));
  // The flags follow the state.
  a_flags :
  assert property (armed_q == (state_q != StIdle) && frozen_q == (state_q == StFrozen));
  // Activity only while recording or frozen, and it does not fall before the disarm.
  a_activity_scope :
  assert property (activity_q |-> $past(counted));
  a_activity_sticky :
  assert property (activity_q && counted |-> activity_d);
  // The power controller freezes only while armed.
  a_freeze_armed :
  assert property (freeze_i |-> arm_i);
  // The fabric detector holds within eight cycles of the arming: the fabric clock was running.
  a_hold_in_time :
  assert property (chk_wait_cycles <= 8);
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {activity_o, activity_next_o, recording_o, aon_cnt_two_o, armed_o, frozen_o}
  ));
  a_known_sample :
  assert property (state_q != StIdle |-> !$isunknown(aon_sample_o));
`endif

endmodule
`default_nettype wire
