`default_nettype none
// esk_gateway_fab: fabric slice of the wired-source gateway (rectification, edge detection and
// the fabric half of the gating handover), one bit per source; bit j is source j + 1.
//
// Function: rect_level_o = the synchronized input rectified by the source mode (inverted for
// Edge0/Level0, zero for Inactive, Detached and the reserved modes); rect_rise_o = a rising
// rectified edge against the raw reference ref_q (the previous sample), both rectified with the
// mode registered here (mode_q, one cycle after the APLIC's). A mode change restarts the source
// from the current input (ref_q loaded), so it never makes an edge. Handover: while the always-on
// slice is armed the detector holds (ref_q frozen and exported, no rises); once a resume was asked
// for and the always-on slice is frozen, one cycle (StTake) drives the rises recorded there and
// loads ref_q with the always-on last sample; then detection resumes until the disarm.
// Latency: rect_level_o and rect_rise_o are combinational from flops only (synchronizer, ref_q,
// mode_q, state, the synchronized always-on values), never from an input port: an input edge
// captured at F1 and F2 is on rect_rise_o in the cycle after F2, so the APLIC sets pending at
// F3. In the cycle of mode_chg_i the outputs follow the old mode (the APLIC ignores it). StTake
// comes two cycles after the frozen flag is first seen (if the resume was asked for by then);
// fab_resume_done_o pulses in the cycle after StTake.
// Handshakes: fab_resume_i is a pulse while held; fab_resume_done_o answers every pulse once
// (at once, with nothing taken, when the detector is not held).
module esk_gateway_fab #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources
) (
    input  logic                              clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Inputs synchronized in the fabric clock
    input  logic             [NumSources-1:0] irq_sync_i,
    // APLIC: registered source mode and its change pulse
    input  esk_pkg::esk_sm_e [NumSources-1:0] mode_i,
    input  logic             [NumSources-1:0] mode_chg_i,
    // APLIC: rectified level and rising edge, combinational from flops
    output logic             [NumSources-1:0] rect_level_o,
    output logic             [NumSources-1:0] rect_rise_o,
    // To the always-on slice, registered (read there through esk_sync): the raw reference, the
    // source is in an edge or level mode, the detector is out of StRun (held, taking, or resumed
    // and waiting for the disarm)
    output logic             [NumSources-1:0] fab_sample_o,
    output logic             [NumSources-1:0] fab_active_o,
    output logic                              fab_held_o,
    // From the always-on slice, through esk_sync: last sample, at least two transitions since
    // the frozen sample ref_q, armed, frozen
    input  logic             [NumSources-1:0] aon_sample_i,
    input  logic             [NumSources-1:0] aon_cnt_two_i,
    input  logic                              aon_armed_i,
    input  logic                              aon_frozen_i,
    // Power controller: take the recorded events and resume; done pulse
    input  logic                              fab_resume_i,
    output logic                              fab_resume_done_o,
    // Power controller: held and no resume taken yet (StHeld), from the state flop
    output logic                              fab_wait_resume_o
);

  typedef enum logic [1:0] {
    StRun     = 2'd0,  // detecting
    StHeld    = 2'd1,  // held: the always-on slice records; ref_q frozen
    StTake    = 2'd2,  // one cycle: recorded rises out, ref_q loaded from the always-on slice
    StResumed = 2'd3   // detecting, until the always-on slice is disarmed
  } fab_state_e;

  fab_state_e                        state_d;
  fab_state_e                        state_q;
  logic                              held_d;
  logic                              held_q;
  logic                              req_d;
  logic                              req_q;
  logic                              done_d;
  logic                              done_q;
  logic                              frozen_q;
  logic             [NumSources-1:0] ref_d;
  logic             [NumSources-1:0] ref_q;
  // The APLIC's mode, registered here: no path runs from mode_i to the outputs.
  esk_pkg::esk_sm_e [NumSources-1:0] mode_q;
  logic             [NumSources-1:0] chg_held_d;
  logic             [NumSources-1:0] chg_held_q;

  // ---------------------------------------------------------------------------------------------
  // Source mode decode of the registered mode: bit 2 set for Edge1, Edge0, Level1, Level0; bit 1
  // level; bit 0 inverted. In the cycle of mode_chg_i the outputs still follow the old mode (the
  // APLIC ignores that cycle); the reference restarts in that cycle, so from the next cycle on
  // the source detects in the new mode from the input as it was at the change.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ModeActBit = 2;
  localparam int unsigned ModeLvlBit = 1;
  localparam int unsigned ModeInvBit = 0;

  logic [NumSources-1:0] mode_act;
  logic [NumSources-1:0] mode_lvl;
  logic [NumSources-1:0] mode_inv;

  always_comb begin : p_mode
    for (int unsigned j = 0; j < NumSources; j++) begin
      mode_act[j] = mode_q[j][ModeActBit];
      mode_lvl[j] = mode_q[j][ModeLvlBit];
      mode_inv[j] = mode_q[j][ModeInvBit];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Control: hold, take, resume answer
  // ---------------------------------------------------------------------------------------------
  logic hold;  // held this cycle (no detection, except restarted sources)
  logic take;
  logic take_ok;  // a resume is asked for and the frozen flags have settled
  logic take_next;
  logic in_hold_d;  // next state is StHeld or StTake

  assign hold      = ((state_q == StRun) && aon_armed_i) || (state_q == StHeld);
  assign take      = state_q == StTake;
  // The frozen flag and the counts cross in separate synchronizer bits that may arrive one cycle
  // apart; the counts stopped changing when the flag was set, so two cycles of the flag suffice.
  assign take_ok   = (req_q || fab_resume_i) && aon_frozen_i && frozen_q;
  assign take_next = (state_q == StHeld) && aon_armed_i && take_ok;

  always_comb begin : p_state_next
    state_d = state_q;
    unique case (state_q)
      StRun: begin
        if (aon_armed_i) state_d = StHeld;
      end
      StHeld: begin
        // Disarmed without a resume (not part of the power controller's protocol): detection
        // restarts from the frozen ref_q and what the always-on slice recorded is dropped.
        if (!aon_armed_i) state_d = StRun;
        else if (take_next) state_d = StTake;
      end
      StTake:  state_d = StResumed;
      StResumed: begin
        if (!aon_armed_i) state_d = StRun;
      end
      default: state_d = StRun;
    endcase
  end

  // The held flag stays high until the fabric has seen the disarm, so that the always-on slice
  // cannot start a new recording from a reference that is still moving.
  always_comb begin : p_resume_next
    held_d    = state_d != StRun;
    in_hold_d = (state_d == StHeld) || (state_d == StTake);
    req_d     = (state_q == StHeld) && !take_next && (req_q || fab_resume_i);
    done_d    = take || ((state_q != StHeld) && (state_q != StTake) && (req_q || fab_resume_i));
  end

  // ---------------------------------------------------------------------------------------------
  // Per source: rectification, detection, recorded rises, reference
  // ---------------------------------------------------------------------------------------------
  logic [NumSources-1:0] run;  // detecting this cycle
  logic [NumSources-1:0] rect_now;  // rectified synchronized input
  logic [NumSources-1:0] rise_run;
  logic [NumSources-1:0] rect_last;  // rectified always-on last sample
  logic [NumSources-1:0] take_edge;  // recorded rising edge, edge mode
  logic [NumSources-1:0] take_level;  // recorded rise to a high level, level mode
  logic [NumSources-1:0] take_sel;  // the one of the two for the source's mode
  logic [NumSources-1:0] rise_take;

  always_comb begin : p_detect
    run      = {NumSources{!hold && !take}} | chg_held_q;
    rect_now = mode_act & (irq_sync_i ^ mode_inv);
    rise_run = run & rect_now & (irq_sync_i ^ ref_q);
  end

  // The always-on slice counted the transitions of "ref_q (frozen), its own samples"; an odd
  // count changes the value and an even one keeps it, so one or more transitions is
  // (last sample != ref_q) or two or more. Edge mode: two or more transitions, or one ending at
  // a rectified 1. Level mode: a rectified 1 after at least one transition (the frozen sample
  // was 0, or two or more transitions). A level that has fallen again since (rect_now) is not
  // reported, as the APLIC would drop it. A source with no recorded transition takes nothing.
  logic [NumSources-1:0] aon_cnt_one;

  always_comb begin : p_take
    aon_cnt_one = (aon_sample_i ^ ref_q) | aon_cnt_two_i;
    rect_last   = aon_sample_i ^ mode_inv;
    take_edge   = aon_cnt_two_i | (aon_cnt_one & rect_last);
    take_level  = aon_cnt_one & rect_last & rect_now;
    take_sel    = (~mode_lvl & take_edge) | (mode_lvl & take_level);
    rise_take   = {NumSources{take}} & ~chg_held_q & mode_act & take_sel;
  end

  // A mode change restarts the source from the current input; one while held also lets the
  // source detect again at once, and the take then leaves it alone. The take loads the always-on
  // last sample where a transition was recorded (elsewhere it equals the frozen ref_q).
  always_comb begin : p_ref_next
    for (int unsigned j = 0; j < NumSources; j++) begin
      ref_d[j] = ref_q[j];
      if (mode_chg_i[j] || run[j]) begin
        ref_d[j] = irq_sync_i[j];
      end else if (take && aon_cnt_one[j]) begin
        ref_d[j] = aon_sample_i[j];
      end
    end
    chg_held_d = {NumSources{in_hold_d}} & (chg_held_q | (mode_chg_i & {NumSources{hold}}));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      state_q    <= StRun;
      held_q     <= 1'b0;
      req_q      <= 1'b0;
      done_q     <= 1'b0;
      frozen_q   <= 1'b0;
      ref_q      <= '0;
      mode_q     <= {NumSources{esk_pkg::SmInactive}};
      chg_held_q <= '0;
    end else begin
      state_q    <= state_d;
      held_q     <= held_d;
      req_q      <= req_d;
      done_q     <= done_d;
      frozen_q   <= aon_frozen_i;
      ref_q      <= ref_d;
      mode_q     <= mode_i;
      chg_held_q <= chg_held_d;
    end
  end

  assign rect_level_o      = rect_now;
  assign rect_rise_o       = rise_run | rise_take;
  assign fab_sample_o      = ref_q;
  assign fab_active_o      = mode_act;
  assign fab_held_o        = held_q;
  assign fab_resume_done_o = done_q;
  assign fab_wait_resume_o = state_q == StHeld;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_gateway_fab %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A rise only for an edge mode, or a level mode whose rectified level is high.
  a_rise_mode :
  assert property ((rect_rise_o & ~(mode_act & (~mode_lvl | rect_level_o))) == '0);
  // No rise while held, outside sources restarted by a mode change.
  a_rise_held :
  assert property (hold |-> (rect_rise_o & ~chg_held_q) == '0);
  // Recorded events are taken only from a frozen always-on slice, once per hold.
  a_take_frozen :
  assert property (take |-> aon_frozen_i && frozen_q && $past(state_q == StHeld));
  a_take_once :
  assert property (take |=> !take);
  // The power controller asks for a resume only while the detector is held, once.
  a_resume_held :
  assert property (fab_resume_i |-> state_q == StHeld && !req_q);
  // The resume is asked for before the frozen flag arrives, so that the take follows the freeze
  // by a fixed number of cycles (the window in which a short pulse can be missed stays bounded).
  // After a fabric reset the detector may hold again on an arming that the power controller is
  // abandoning, whose resume and freeze came before the reset: the rule applies from the first
  // disarm seen once the synchronizers carry values sampled after the reset.
  // chk_rst_cycles_q counts the cycles since the reset up to ChkSyncSettled, when every
  // synchronizer holds values sampled after the reset; chk_arm_before_rst_q is set until a disarm
  // is seen from then on.
  localparam logic [1:0] ChkSyncSettled = 2'd3;
  logic [1:0] chk_rst_cycles_q;
  logic       chk_arm_before_rst_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_arm_before_rst
    if (!rst_ni) begin
      chk_rst_cycles_q     <= '0;
      chk_arm_before_rst_q <= 1'b1;
    end else begin
      if (chk_rst_cycles_q != ChkSyncSettled) chk_rst_cycles_q <= chk_rst_cycles_q + 2'd1;
      if ((chk_rst_cycles_q == ChkSyncSettled) && !aon_armed_i) chk_arm_before_rst_q <= 1'b0;
    end
  end
  a_resume_first :
  assert property (state_q == StHeld && aon_frozen_i && !frozen_q && !chk_arm_before_rst_q
                   |-> req_q || fab_resume_i);
  // Every resume is answered once.
  a_done_pulse :
  assert property (done_q |=> !done_q);
  a_held_flag :
  assert property (held_q == (state_q != StRun));
  a_chg_held_scope :
  assert property ((state_q == StRun || state_q == StResumed) |-> chg_held_q == '0);
  // Known outputs after reset.
  a_known :
  assert property (!$isunknown(
      {
        rect_level_o,
        rect_rise_o,
        fab_sample_o,
        fab_active_o,
        fab_held_o,
        fab_resume_done_o,
        fab_wait_resume_o
      }
  ));
`endif

endmodule
`default_nettype wire
