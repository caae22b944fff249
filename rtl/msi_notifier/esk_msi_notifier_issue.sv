`default_nettype none
// esk_msi_notifier_issue: the MSI notifier's issue stage (the commit point) and output register.
// Function: the stage evaluates the checked message of stage C whenever its output register is
// free and always takes it (in_ready_o = evaluated). It re-checks the source against this
// cycle's eligibility (pending, enabled, active in the same domain, IE and DM) and this cycle's
// configuration pulses, with the tag's staleness flag, and decides one outcome: a source
// message is sent when fresh, routable and its path has room (internal: always; external: a
// free external entry), held when fresh and refused by the route check, deferred when fresh
// and routable but external without a free entry, dropped otherwise; a genmsi is sent when
// routable with room, refused when not routable, and returned to its holding register when
// external without room. A sent message rises on msg_valid_o with msi_sent_valid_o (source
// messages only); one that the router does not take at once (an internal message waiting for a
// direct-channel credit) waits in the output register. An external message carries its
// external entry as its tag. A refusal pulses route_err one cycle later (registered).
// Timing: the re-check is a registered one-hot AND-OR over msi_pend_i, a domain AND-OR and two
// gate levels; it drives outputs and register inputs only, never the stall of earlier stages.
// Latency: decision in the cycle of evaluation; route_err_valid_o one cycle later.
// Handshakes: in valid/ready from stage C; msg valid/ready to the router (valid held with a
// stable payload until ready).
module esk_msi_notifier_issue #(
    parameter  esk_pkg::esk_cfg_t Cfg         = esk_pkg::EskCfgTensorArray,
    parameter  type               msg_t       = logic,
    parameter  type               route_err_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumSources  = Cfg.NumSources,
    localparam int unsigned       NumDomains  = Cfg.NumDomains,
    localparam int unsigned       SrcW        = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW        = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW        = esk_pkg::msi_tag_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Stage C: the checked message
    input logic in_valid_i,
    output logic in_ready_o,
    input msg_t in_msg_i,
    input logic in_route_ok_i,
    input logic in_gm_i,
    input logic [DomW-1:0] in_dom_i,
    input logic [SrcW-1:0] in_src_i,
    input logic [NumSources:0] in_src_onehot_i,
    input logic [NumDomains-1:0] in_dom_onehot_i,
    input logic in_tag_ok_i,  // the message's tag has seen no configuration change
    // APLIC: this cycle's eligibility, domain IE and DM, configuration pulses
    input logic [NumSources:0] msi_pend_i[NumDomains],
    input logic [NumDomains-1:0] dom_ie_i,
    input logic [NumDomains-1:0] dom_dm_i,
    input logic src_cfg_wr_valid_i,
    input logic [SrcW-1:0] src_cfg_wr_src_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // External entries: one is free (registered), and the lowest free one
    input logic ext_room_i,
    input logic [TagW-1:0] ext_free_tag_i,
    // Outcome of this cycle's evaluation
    output logic eval_o,
    output logic send_o,
    output logic drop_o,  // not sent (its tag is released)
    output logic defer_o,
    output logic hold_o,
    output logic gm_refused_o,
    output logic gm_back_o,
    output logic gm_leave_o,
    // Router and APLIC
    output msg_t msg_o,
    output logic msg_valid_o,
    input logic msg_ready_i,
    output logic msi_sent_valid_o,
    output logic [SrcW-1:0] msi_sent_src_o,
    // Route refusal record (registered pulse)
    output logic route_err_valid_o,
    output route_err_t route_err_o,
    // Status: a sent message waits for the router
    output logic out_valid_o
);

  logic                  out_valid_d;
  logic                  out_valid_q;  // msg_valid_o waits for ready with out_msg_q
  msg_t                  out_msg_q;
  msg_t                  msg_out;
  logic                  eval;
  logic                  internal;
  logic                  hit;
  logic                  eligible;
  logic                  fresh;
  logic                  path;
  logic                  send;
  logic                  defer;
  logic                  hold;
  logic                  gm_refused;
  logic                  gm_back;
  logic [NumDomains-1:0] dom_eligible;

  assign internal   = in_msg_i.internal;
  assign eval       = in_valid_i & ~out_valid_q;
  assign in_ready_o = eval;

  // The re-check reads this cycle's eligibility. The source and domain selects are registered
  // one-hot vectors, so the NumSources-wide select is one AND level and an OR tree per domain,
  // in parallel, then a NumDomains-wide AND-OR with IE and DM.
  always_comb begin : p_recheck
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_eligible[d] = |(msi_pend_i[d] & in_src_onehot_i);
    end
    hit = (src_cfg_wr_valid_i & (src_cfg_wr_src_i == in_src_i)) |
        (|(dom_cfg_wr_i & in_dom_onehot_i));
    eligible = |(in_dom_onehot_i & dom_eligible & dom_ie_i & dom_dm_i);
    fresh = in_tag_ok_i & ~hit & eligible;
  end

  always_comb begin : p_issue
    path       = internal | ext_room_i;
    send       = eval & in_route_ok_i & (in_gm_i | fresh) & path;
    defer      = eval & ~in_gm_i & fresh & in_route_ok_i & ~path;
    hold       = eval & ~in_gm_i & fresh & ~in_route_ok_i;
    gm_refused = eval & in_gm_i & ~in_route_ok_i;
    gm_back    = eval & in_gm_i & in_route_ok_i & ~path;
  end

  // An external message carries its external entry as its tag (and AXI ID slot).
  always_comb begin : p_msg_out
    msg_out = in_msg_i;
    if (!internal) begin
      msg_out.tag = ext_free_tag_i;
    end
  end

  assign out_valid_d = (out_valid_q | send) & ~msg_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_out_ctrl_reg
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
    end
  end

  // Datapath: loaded whenever the stage evaluates (an enable from registers); used only when
  // the evaluated message was sent and not taken.
  always_ff @(posedge clk_i) begin : p_out_data_reg
    if (eval) begin
      out_msg_q <= msg_out;
    end
  end

  assign msg_o            = out_valid_q ? out_msg_q : msg_out;
  assign msg_valid_o      = out_valid_q | send;
  assign msi_sent_valid_o = send & ~in_gm_i;
  assign msi_sent_src_o   = in_src_i;
  assign eval_o           = eval;
  assign send_o           = send;
  assign drop_o           = eval & ~send;
  assign defer_o          = defer;
  assign hold_o           = hold;
  assign gm_refused_o     = gm_refused;
  assign gm_back_o        = gm_back;
  assign gm_leave_o       = eval & in_gm_i & ~gm_back;
  assign out_valid_o      = out_valid_q;

  // Route refusals, registered: one pulse per refused source message or genmsi.
  logic       route_err_valid_q;
  route_err_t route_err_d;
  route_err_t route_err_q;

  always_comb begin : p_route_err_next
    route_err_d        = '0;
    route_err_d.src    = in_gm_i ? '0 : in_src_i;
    route_err_d.dom    = in_dom_i;
    route_err_d.genmsi = in_gm_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_route_err_ctrl_reg
    if (!rst_ni) begin
      route_err_valid_q <= 1'b0;
    end else begin
      route_err_valid_q <= hold | gm_refused;
    end
  end

  always_ff @(posedge clk_i) begin : p_route_err_data_reg
    if (hold || gm_refused) begin
      route_err_q <= route_err_d;
    end
  end

  assign route_err_valid_o = route_err_valid_q;
  assign route_err_o       = route_err_q;

  initial begin : p_param_check
    if (esk_pkg::cfg_error(Cfg) != "") begin
      $fatal(1, "esk_msi_notifier_issue %m: illegal configuration: %s", esk_pkg::cfg_error(Cfg));
    end
    if ($bits(
            msg_o.tag
        ) != TagW || $bits(
            route_err_o.src
        ) != SrcW || $bits(
            route_err_o.dom
        ) != DomW) begin
      $fatal(1, "esk_msi_notifier_issue %m: msg_t or route_err_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // An external message only with a free entry, and it never waits for the router, so the
  // output register only ever holds an internal message waiting for a direct-channel credit.
  a_ext_needs_entry :
  assert property (send && !internal |-> ext_room_i);
  a_ext_never_waits :
  assert property (msg_valid_o && !msg_o.internal |-> msg_ready_i);
  a_out_internal :
  assert property (out_valid_q |-> out_msg_q.internal);
  // The outcomes are exclusive.
  a_outcome_onehot :
  assert property (eval |-> $onehot(
      {
        send,
        hold,
        defer,
        gm_refused,
        gm_back,
        eval & ~send & ~hold & ~defer & ~gm_refused & ~gm_back
      }
  ));
  // Valid held and payload stable until ready.
  a_msg_stable :
  assert property (msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(msg_o));
  // The commit point: msi_sent only with the first cycle of a source message.
  a_sent_with_msg :
  assert property (msi_sent_valid_o |-> msg_valid_o && !out_valid_q && !in_gm_i);
  a_sent_src_legal :
  assert property (msi_sent_valid_o |-> (msi_sent_src_o != '0) &&
                   (32'(msi_sent_src_o) <= NumSources));
  a_known :
  assert property (!$isunknown(
      {in_ready_o, msg_valid_o, msi_sent_valid_o, route_err_valid_o, out_valid_o}
  ));
  a_route_err_known :
  assert property (route_err_valid_o |-> !$isunknown(route_err_o));
`endif

endmodule
`default_nettype wire
