`default_nettype none
// esk_gateway: the wired-source gateway: synchronizers, rectification and rising-edge detection
// per source for the APLIC, and the always-on slice that records input transitions while the
// fabric clock is stopped and hands them back to the fabric on resume. irq_i[k] is source k + 1;
// bit 0 of every per-source output is zero (no source 0). Every input and every signal between
// esk_gateway_fab (fabric clock) and esk_gateway_aon (always-on clock) crosses through esk_sync.
// Latency: rect_level_o and rect_rise_o are combinational from flops (no input port reaches
// an output without a flop; the source mode is registered in the fabric slice and followed one
// cycle after src_mode_chg_i): an edge captured at F1 and F2 is on rect_rise_o in the cycle after
// F2, so the APLIC sets pending at F3. aon_activity_o rises at A3 after an input transition while
// armed (A1, A2 synchronizer); aon_activity_next_o is its D input, from always-on flops only.
// Handshakes (power controller): raise aon_arm_i while the fabric clock runs, at least four
// always-on cycles after it last fell; the fabric detector holds within four fabric cycles of
// the next always-on edge. From three always-on cycles after the arm the clock may stop. Once
// it runs again (or, without a stop, from that point): one fab_resume_i pulse, then
// aon_freeze_i; fab_resume_done_o pulses when the recorded events are taken; then aon_freeze_i
// and aon_arm_i fall. Inputs hold each level four always-on periods while armed.
// Constraints: irq_i is asynchronous (false path into both synchronizers); the flop-to-flop
// crossings into the first stage of i_aon_sync_fab and i_fab_sync_aon need a datapath-only
// max delay of one receiving-clock period, so that bits of one crossing arrive at most one cycle
// apart (the handover relies on it).
module esk_gateway #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources
) (
    // Fabric clock and reset
    input  logic                              clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Always-on clock and reset
    input  logic                              clk_aon_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_aon_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Wired inputs, asynchronous: irq_i[k] is source k + 1
    input  logic             [NumSources-1:0] irq_i,
    // APLIC (fabric): registered source mode of the owner, and the pulse of a new mode or owner
    input  esk_pkg::esk_sm_e                  src_mode_i         [NumSources:0],
    input  logic             [  NumSources:0] src_mode_chg_i,
    // APLIC (fabric): rectified input and rising rectified edge, combinational from flops
    output logic             [  NumSources:0] rect_level_o,
    output logic             [  NumSources:0] rect_rise_o,
    // Power controller, always-on domain: record events; stop recording and hold; an event
    // was recorded (registered)
    input  logic                              aon_arm_i,
    input  logic                              aon_freeze_i,
    output logic                              aon_activity_o,
    // Power controller, always-on domain: next value of aon_activity_o (combinational, for the
    // QACTIVE flop); the always-on slice records (from its state flop)
    output logic                              aon_activity_next_o,
    output logic                              aon_recording_o,
    // Power controller, fabric domain: take the recorded events and resume; done pulse; the
    // fabric detector is held and has not taken a resume yet (from its state flop)
    input  logic                              fab_resume_i,
    output logic                              fab_resume_done_o,
    output logic                              fab_wait_resume_o
);

  // ---------------------------------------------------------------------------------------------
  // Fabric domain
  // ---------------------------------------------------------------------------------------------
  logic             [NumSources-1:0] fab_irq_sync;
  esk_pkg::esk_sm_e [NumSources-1:0] fab_mode;
  logic             [NumSources-1:0] fab_mode_chg;
  logic             [NumSources-1:0] fab_rect_level;
  logic             [NumSources-1:0] fab_rect_rise;
  logic             [NumSources-1:0] fab_sample;
  logic             [NumSources-1:0] fab_active;
  logic                              fab_held;
  logic             [NumSources-1:0] fab_aon_sample;
  logic             [NumSources-1:0] fab_aon_cnt_two;
  logic                              fab_aon_armed;
  logic                              fab_aon_frozen;

  // ---------------------------------------------------------------------------------------------
  // Always-on domain
  // ---------------------------------------------------------------------------------------------
  logic             [NumSources-1:0] aon_irq_sync;
  logic             [NumSources-1:0] aon_fab_sample;
  logic             [NumSources-1:0] aon_fab_active;
  logic                              aon_fab_held;
  logic             [NumSources-1:0] aon_sample;
  logic             [NumSources-1:0] aon_cnt_two;
  logic                              aon_armed;
  logic                              aon_frozen;

  // Two-flop synchronizers everywhere; the crossings between the slices carry the fabric's
  // held flag, sample and active bits, and the always-on frozen and armed flags, two-or-more
  // flags and last sample.
  localparam int unsigned SyncStages = 2;
  localparam int unsigned FabToAonW = 2 * NumSources + 1;
  localparam int unsigned AonToFabW = 2 * NumSources + 2;
  // Every synchronizer resets to zero: inputs low, flags low, no transition, samples zero.
  localparam logic [NumSources-1:0] IrqSyncReset = '0;
  localparam logic [FabToAonW-1:0] FabToAonReset = '0;
  localparam logic [AonToFabW-1:0] AonToFabReset = '0;

  for (genvar j = 0; j < NumSources; j++) begin : gen_mode
    assign fab_mode[j] = src_mode_i[j+1];
  end
  assign fab_mode_chg = src_mode_chg_i[NumSources:1];

  // Inputs into each clock domain.
  esk_sync #(
      .Width     (NumSources),
      .Stages    (SyncStages),
      .ResetValue(IrqSyncReset)
  ) i_fab_sync_irq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (fab_irq_sync)
  );

  esk_sync #(
      .Width     (NumSources),
      .Stages    (SyncStages),
      .ResetValue(IrqSyncReset)
  ) i_aon_sync_irq (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   (irq_i),
      .q_o   (aon_irq_sync)
  );

  // Fabric flops to the always-on slice: quasi-static while the detector is held.
  esk_sync #(
      .Width     (FabToAonW),
      .Stages    (SyncStages),
      .ResetValue(FabToAonReset)
  ) i_aon_sync_fab (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   ({fab_held, fab_active, fab_sample}),
      .q_o   ({aon_fab_held, aon_fab_active, aon_fab_sample})
  );

  // Always-on flops to the fabric slice: the two-or-more flags and samples are static once
  // frozen.
  esk_sync #(
      .Width     (AonToFabW),
      .Stages    (SyncStages),
      .ResetValue(AonToFabReset)
  ) i_fab_sync_aon (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({aon_frozen, aon_armed, aon_cnt_two, aon_sample}),
      .q_o   ({fab_aon_frozen, fab_aon_armed, fab_aon_cnt_two, fab_aon_sample})
  );

  esk_gateway_fab #(
      .Cfg(Cfg)
  ) i_fab (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .irq_sync_i       (fab_irq_sync),
      .mode_i           (fab_mode),
      .mode_chg_i       (fab_mode_chg),
      .rect_level_o     (fab_rect_level),
      .rect_rise_o      (fab_rect_rise),
      .fab_sample_o     (fab_sample),
      .fab_active_o     (fab_active),
      .fab_held_o       (fab_held),
      .aon_sample_i     (fab_aon_sample),
      .aon_cnt_two_i    (fab_aon_cnt_two),
      .aon_armed_i      (fab_aon_armed),
      .aon_frozen_i     (fab_aon_frozen),
      .fab_resume_i     (fab_resume_i),
      .fab_resume_done_o(fab_resume_done_o),
      .fab_wait_resume_o(fab_wait_resume_o)
  );

  esk_gateway_aon #(
      .Cfg(Cfg)
  ) i_aon (
      .clk_i          (clk_aon_i),
      .rst_ni         (rst_aon_ni),
      .irq_sync_i     (aon_irq_sync),
      .fab_sample_i   (aon_fab_sample),
      .fab_active_i   (aon_fab_active),
      .fab_held_i     (aon_fab_held),
      .arm_i          (aon_arm_i),
      .freeze_i       (aon_freeze_i),
      .activity_o     (aon_activity_o),
      .activity_next_o(aon_activity_next_o),
      .recording_o    (aon_recording_o),
      .aon_sample_o   (aon_sample),
      .aon_cnt_two_o  (aon_cnt_two),
      .armed_o        (aon_armed),
      .frozen_o       (aon_frozen)
  );

  assign rect_level_o = {fab_rect_level, 1'b0};
  assign rect_rise_o  = {fab_rect_rise, 1'b0};

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_gateway %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Source 0 does not exist: its mode is Inactive, it never changes, its outputs are zero.
  a_src0_in :
  assert property (src_mode_i[0] == esk_pkg::SmInactive && !src_mode_chg_i[0]);
  a_src0_out :
  assert property (!rect_level_o[0] && !rect_rise_o[0]);
  // A rise only for an edge mode, or for a level mode with a high rectified level.
  for (genvar k = 1; k <= NumSources; k++) begin : gen_chk_src
    // In the cycle of a mode change the outputs still follow the old mode (the APLIC ignores
    // that cycle).
    a_rise_mode :
    assert property (rect_rise_o[k] && !src_mode_chg_i[k] |-> src_mode_i[k][2]
                     && (!src_mode_i[k][1] || rect_level_o[k]));
  end
  // Known outputs after reset.
  a_known_fab :
  assert property (!$isunknown({rect_level_o, rect_rise_o, fab_resume_done_o, fab_wait_resume_o}));
  a_known_aon :
  assert property (@(posedge clk_aon_i) disable iff (!rst_aon_ni) !$isunknown(
      {aon_activity_o, aon_activity_next_o, aon_recording_o}
  ));
`endif

endmodule
`default_nettype wire
