`default_nettype none
// esk_msi_notifier_mask: the MSI notifier's scan mask, one register bit per source and set.
//
// Function: four sets of sources that the per-domain scans skip. busy: the source is a
// domain's candidate or holds a message tag (set by a scan's choice, cleared by the scan's
// drop, by the issue stage's release of the tag, or by the done of its internal message).
// held: the route check refused the source's message (architecture specification, section
// "APLIC-to-file message path"); released by a src_cfg_wr of the source, a dom_cfg_wr of a
// domain in which it is eligible, or a cycle in which it is eligible in no domain. err_held:
// the source's external MSI write was answered SLVERR or DECERR; released only by a src_cfg_wr
// of the source or a dom_cfg_wr of any domain, so a failing target causes no retry storm.
// deferred (esk_msi_notifier_defer): the source's external message found no free external
// entry; released one at a time per ended entry in round-robin order, by the release events of
// held, or by a dom_cfg_wr of any domain.
// A set event wins over a release of the same source in the same cycle.
// Timing: every set and release is a decode of registered source numbers or one-hot vectors
// (the scan's choice is the exception: its source comes from the scan's choice stage); the
// mask is a register output, so no comparator sits in front of the scans' summary stage.
// Latency: an event in cycle t changes mask_o in t + 1.
// Handshakes: none; every input is a one-cycle event.
module esk_msi_notifier_mask #(
    parameter  esk_pkg::esk_cfg_t Cfg        = esk_pkg::EskCfgTensorArray,
    // Derived, do not override.
    localparam int unsigned       NumSources = Cfg.NumSources,
    localparam int unsigned       NumDomains = Cfg.NumDomains,
    localparam int unsigned       InFlight   = Cfg.MsiInFlight,
    localparam int unsigned       SrcW       = esk_pkg::src_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APLIC: eligibility and configuration-change pulses
    input logic [NumSources:0] msi_pend_i[NumDomains],
    input logic src_cfg_wr_valid_i,
    input logic [SrcW-1:0] src_cfg_wr_src_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // Scans: choice and drop of a candidate
    input logic [NumDomains-1:0] choose_i,
    input logic [NumDomains-1:0][SrcW-1:0] choose_src_i,
    input logic [NumDomains-1:0] drop_i,
    input logic [NumDomains-1:0][SrcW-1:0] cand_src_i,
    // Tags: done of internal source messages
    input logic [InFlight-1:0] msg_done_i,
    input logic [InFlight-1:0] tag_live_i,
    input logic [InFlight-1:0][SrcW-1:0] tag_src_i,
    // Issue stage, for the source selected by iss_src_onehot_i
    input logic [NumSources:0] iss_src_onehot_i,
    input logic iss_release_i,  // its tag is released
    input logic iss_hold_i,  // route check refused it
    input logic iss_defer_i,  // no free external entry
    // External entries: error hold and completion
    input logic err_hold_valid_i,
    input logic [SrcW-1:0] err_hold_src_i,
    input logic ext_freed_i,
    input logic ext_room_i,  // an external entry is free (registered)
    // Mask and state
    output logic [NumSources:0] mask_o,
    output logic [NumSources:0] busy_o,
    output logic [NumSources:0] held_o,
    output logic release_due_o  // a held or deferred source
                                // waits for its release
);

  logic [NumSources:0] busy_d;
  logic [NumSources:0] busy_q;
  logic [NumSources:0] held_d;
  logic [NumSources:0] held_q;
  logic [NumSources:0] err_held_d;
  logic [NumSources:0] err_held_q;
  logic [NumSources:0] defer_q;
  logic                defer_release;
  logic [NumSources:0] busy_set;
  logic [NumSources:0] busy_clr;
  logic [NumSources:0] any_pend;
  logic [NumSources:0] dom_release;
  logic [NumSources:0] src_release;
  logic [NumSources:0] err_set;
  logic                any_dom_wr;

  assign any_dom_wr  = |dom_cfg_wr_i;

  // Decodes of source numbers, one comparator per source and event: a generate loop over the
  // sources, so that no procedural loop unrolls NumSources * (NumDomains + InFlight) times.
  assign busy_set[0] = 1'b0;
  assign busy_clr[0] = 1'b0;

  for (genvar i = 1; i <= NumSources; i++) begin : gen_busy_events
    always_comb begin : p_busy_events
      busy_set[i] = 1'b0;
      busy_clr[i] = iss_release_i & iss_src_onehot_i[i];
      for (int unsigned d = 0; d < NumDomains; d++) begin
        busy_set[i] = busy_set[i] | (choose_i[d] & (choose_src_i[d] == SrcW'(i)));
        busy_clr[i] = busy_clr[i] | (drop_i[d] & (cand_src_i[d] == SrcW'(i)));
      end
      for (int unsigned t = 0; t < InFlight; t++) begin
        busy_clr[i] = busy_clr[i] | (msg_done_i[t] & tag_live_i[t] & (tag_src_i[t] == SrcW'(i)));
      end
    end
  end

  always_comb begin : p_release_events
    any_pend    = '0;
    dom_release = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      any_pend    = any_pend | msi_pend_i[d];
      dom_release = dom_release | (dom_cfg_wr_i[d] ? msi_pend_i[d] : '0);
    end
    src_release = '0;
    err_set     = '0;
    for (int unsigned i = 1; i <= NumSources; i++) begin
      src_release[i] = src_cfg_wr_valid_i & (src_cfg_wr_src_i == SrcW'(i));
      err_set[i]     = err_hold_valid_i & (err_hold_src_i == SrcW'(i));
    end
  end

  always_comb begin : p_mask_next
    busy_d = (busy_q & ~busy_clr) | busy_set;
    held_d     = (held_q & any_pend & ~dom_release & ~src_release) |
        (iss_hold_i ? iss_src_onehot_i : '0);
    err_held_d = (any_dom_wr ? '0 : (err_held_q & ~src_release)) | err_set;
    busy_d[0] = 1'b0;
    held_d[0] = 1'b0;
    err_held_d[0] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_mask_reg
    if (!rst_ni) begin
      busy_q     <= '0;
      held_q     <= '0;
      err_held_q <= '0;
    end else begin
      busy_q     <= busy_d;
      held_q     <= held_d;
      err_held_q <= err_held_d;
    end
  end

  // The deferred set and its round-robin release, one source per ended external entry.
  esk_msi_notifier_defer #(
      .Cfg(Cfg)
  ) i_defer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .defer_i       (iss_defer_i),
      .defer_onehot_i(iss_src_onehot_i),
      .keep_i        (any_pend & ~src_release),
      .clear_all_i   (any_dom_wr),
      .freed_i       (ext_freed_i),
      .room_i        (ext_room_i),
      .defer_o       (defer_q),
      .release_o     (defer_release)
  );

  assign mask_o        = busy_q | held_q | err_held_q | defer_q;
  assign busy_o        = busy_q;
  assign held_o        = held_q;
  assign release_due_o = |held_q | |defer_q;

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_mask %m: illegal configuration: %s", CfgError);
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A choice names a source that is not busy; a release names a busy one; the issue stage's
  // one-hot select is one-hot when it acts.
  a_choose_not_busy :
  assert property ((busy_set & busy_q) == '0);
  a_clear_busy :
  assert property ((busy_clr & ~busy_q) == '0);
  a_set_clear_excl :
  assert property ((busy_set & busy_clr) == '0);
  a_iss_onehot :
  assert property (iss_release_i || iss_hold_i || iss_defer_i |-> $onehot(iss_src_onehot_i));
  a_hold_defer_excl :
  assert property (!(iss_hold_i && iss_defer_i));
  a_hold_released :
  assert property (iss_hold_i || iss_defer_i |-> iss_release_i);
  a_src0 :
  assert property (!mask_o[0]);
  a_known :
  assert property (!$isunknown({mask_o, release_due_o, defer_release}));
`endif

endmodule
`default_nettype wire
