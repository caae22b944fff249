`default_nettype none
// esk_gateway_aon: always-on slice of the wired-source gateway; bit j is source j + 1.
//
// Function: while armed (arm_i) and once the fabric detector is held (fab_held_i), the slice
// keeps per source the previous always-on sample (prev_q) and a saturating transition count
// 0, 1, 2+ in thermometer code (cnt_one_q, cnt_two_q). The start (StStart) counts, besides the
// first own transition, a difference between the fabric's frozen sample and the first own
// sample taken after the hold. Frozen (freeze_i) it holds both; disarmed it clears the counts.
// activity_o = registered OR over active sources of (count != 0 or a transition this cycle);
// activity_next_o is its D input, for the power controller's QACTIVE flop.
// Latency: an input edge captured at A1 and A2 (synchronizer) sets activity_o at A3. Recording
// starts two cycles after the held flag arrives (StWait, StStart). The cycle in which freeze_i
// is first seen still counts, so the last counted sample is two cycles older than that edge.
// Handshakes: arm_i rises while the fabric clock runs and stays high until the fabric has
// resumed; freeze_i only while arm_i. armed_o, frozen_o, aon_sample_o and the counts are flops
// read by the fabric through esk_sync: the counts and prev_q change last at the clock edge where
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
    // To the fabric slice, registered (read there through esk_sync)
    output logic [NumSources-1:0] aon_sample_o,
    output logic [NumSources-1:0] aon_cnt_one_o,
    output logic [NumSources-1:0] aon_cnt_two_o,
    output logic                  armed_o,
    output logic                  frozen_o
);

  typedef enum logic [2:0] {
    StIdle   = 3'd0,  // disarmed, counts zero
    StWait   = 3'd1,  // armed, waiting for the fabric detector to hold
    StStart  = 3'd2,  // first recording cycle: compare with the fabric's frozen sample
    StRecord = 3'd3,  // recording
    StFrozen = 3'd4   // holding the counts and the last sample for the fabric
  } aon_state_e;

  aon_state_e                  state_d;
  aon_state_e                  state_q;
  logic                        armed_d;
  logic                        armed_q;
  logic                        frozen_d;
  logic                        frozen_q;
  logic                        activity_d;
  logic                        activity_q;
  logic       [NumSources-1:0] cnt_one_d;
  logic       [NumSources-1:0] cnt_one_q;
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
      StWait: begin
        if (!arm_i) state_d = StIdle;
        else if (freeze_i) state_d = StFrozen;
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
  // Transitions and counts. StStart and StRecord count in every armed cycle, the freeze cycle
  // included, so the counts and prev_q change last at the edge where frozen_q rises (the fabric
  // waits two cycles of the flag before it reads them).
  // ---------------------------------------------------------------------------------------------
  logic                  count_en;
  logic [NumSources-1:0] trans_fab;  // fabric's frozen sample to the first own sample
  logic [NumSources-1:0] trans_own;  // previous own sample to this one
  logic [NumSources-1:0] trans_any;

  always_comb begin : p_trans
    count_en  = arm_i && ((state_q == StStart) || (state_q == StRecord));
    trans_fab = {NumSources{arm_i && (state_q == StStart)}} & (prev_q ^ fab_sample_i);
    trans_own = {NumSources{count_en}} & (prev_q ^ irq_sync_i);
    trans_any = trans_fab | trans_own;
  end

  always_comb begin : p_cnt_next
    cnt_one_d = cnt_one_q;
    cnt_two_d = cnt_two_q;
    if (!arm_i || (state_q == StIdle) || (state_q == StWait)) begin
      cnt_one_d = '0;
      cnt_two_d = '0;
    end else if (count_en) begin
      cnt_one_d = cnt_one_q | trans_any;
      cnt_two_d = cnt_two_q | (cnt_one_q & trans_any) | (trans_fab & trans_own);
    end
  end

  // Before the start prev_q follows the fabric's sample (a freeze before the start then hands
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

  assign activity_d = arm_i && |(fab_active_i & (cnt_one_q | trans_any));

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      state_q    <= StIdle;
      armed_q    <= 1'b0;
      frozen_q   <= 1'b0;
      activity_q <= 1'b0;
      cnt_one_q  <= '0;
      cnt_two_q  <= '0;
    end else begin
      state_q    <= state_d;
      armed_q    <= armed_d;
      frozen_q   <= frozen_d;
      activity_q <= activity_d;
      cnt_one_q  <= cnt_one_d;
      cnt_two_q  <= cnt_two_d;
    end
  end

  // Datapath: loaded before every use (StIdle and StWait load it every cycle), no reset. The
  // fabric reads it only where a transition was counted.
  always_ff @(posedge clk_i) begin : p_prev_reg
    if (prev_en) begin
      prev_q <= prev_d;
    end
  end

  assign activity_o      = activity_q;
  assign activity_next_o = activity_d;
  assign recording_o     = (state_q == StStart) || (state_q == StRecord);
  assign aon_sample_o    = prev_q;
  assign aon_cnt_one_o   = cnt_one_q;
  assign aon_cnt_two_o   = cnt_two_q;
  assign armed_o         = armed_q;
  assign frozen_o        = frozen_q;

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_gateway_aon %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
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

  // Counts in thermometer code: two or more implies one or more; zero outside recording.
  a_cnt_code :
  assert property ((cnt_two_q & ~cnt_one_q) == '0);
  a_cnt_idle :
  assert property ((state_q == StIdle || state_q == StWait) |-> (cnt_one_q == '0));
  // Frozen: counts and last sample held.
  a_frozen_hold :
  assert property (state_q == StFrozen && arm_i |=> $stable(
      cnt_one_q
  ) && $stable(
      cnt_two_q
  ) && $stable(
      prev_q
  ));
  // The flags follow the state.
  a_flags :
  assert property (armed_q == (state_q != StIdle) && frozen_q == (state_q == StFrozen));
  // The power controller freezes only while armed.
  a_freeze_armed :
  assert property (freeze_i |-> arm_i);
  // The fabric detector holds within eight cycles of the arming: the fabric clock was running.
  a_hold_in_time :
  assert property (chk_wait_cycles <= 8);
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {activity_o, activity_next_o, recording_o, aon_cnt_one_o, aon_cnt_two_o, armed_o, frozen_o}
  ));
  a_known_sample :
  assert property (state_q != StIdle |-> !$isunknown(aon_sample_o));
`endif

endmodule
`default_nettype wire
