`default_nettype none
// esk_msi_notifier_issue: the MSI notifier's issue stage (the commit point) and output queue.
// Function: the stage evaluates the checked message of stage C whenever its output queue has
// room and always takes it (in_ready_o = evaluated). A source message is offered to the APLIC
// (offer_*: valid, one-hot source and domain, source number) when its tag saw no configuration
// change, it is routable and its path has room (internal: always; external: a free external
// entry); the one-hot selects are stage C's registers, the valid a flop loaded from the next
// state of stage C, the tags, the output queue and the external entries. The commit is the
// offer with the source still eligible in its domain in this cycle's msi_pend_i, IE and DM set,
// and no configuration pulse of the source or the domain in this cycle: the APLIC evaluates
// the same condition per source from the offer and clears the pending bit at the end of the
// cycle; this stage registers its own decision. A committed message, and a routable genmsi with
// room, enters the output queue and reaches msg_valid_o in the next cycle, with
// msi_sent_valid_o (source messages). Otherwise a source message is held (route refusal),
// deferred (external, no free entry) or dropped; a genmsi is refused or returned to its
// holding register (external, no room).
// Timing: the re-check's one-hot AND-OR over msi_pend_i feeds registers only; every output is
// a register. Latency: decision in the cycle of evaluation; msg_valid_o, msi_sent_valid_o and
// route_err one cycle later. Handshakes: in valid/ready from stage C; msg valid/ready to the
// router with one ready per path (valid and payload from the queue's registers).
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
    // Stage C's next state and the next tag flag and external room, for the registered offer
    input logic next_valid_i,
    input logic next_offerable_i,  // a routable source message
    input logic next_internal_i,
    input logic next_tag_ok_i,
    input logic ext_room_next_i,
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
    // APLIC: the offer of this cycle; it commits where the source is still eligible
    output logic offer_valid_o,
    output logic [SrcW-1:0] offer_src_o,
    output logic [NumSources:0] offer_src_onehot_o,
    output logic [NumDomains-1:0] offer_dom_onehot_o,
    // APLIC: the source whose message committed in the previous cycle (registered)
    output logic msi_sent_valid_o,
    output logic [SrcW-1:0] msi_sent_src_o,
    // Router: one ready per path; the queue head's path selects it
    output msg_t msg_o,
    output logic msg_valid_o,
    input logic msg_int_ready_i,
    input logic msg_ext_ready_i,
    // Route refusal record (registered pulse)
    output logic route_err_valid_o,
    output route_err_t route_err_o,
    // Status: a sent message waits in the output queue
    output logic out_valid_o
);

  // Output queue: two entries keep one message per cycle with a registered room flag.
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCntW = $clog2(OutDepth + 1);
  // The queue's head is registered, so msg_valid_o and msg_o come from flops; never flushed.
  localparam bit OutFallThrough = 1'b0;
  localparam logic OutFlush = 1'b0;

  logic                  out_room;
  logic [   OutCntW-1:0] out_count;
  logic                  out_pop;
  msg_t                  msg_out;
  logic                  eval;
  logic                  internal;
  logic                  hit;
  logic                  eligible;
  logic                  still_eligible;
  logic                  path;
  logic                  offer;
  logic                  commit;
  logic                  send;
  logic                  defer;
  logic                  hold;
  logic                  gm_refused;
  logic                  gm_back;
  logic [NumDomains-1:0] dom_eligible;

  assign internal   = in_msg_i.internal;
  assign eval       = in_valid_i & out_room;
  assign in_ready_o = eval;
  assign path       = internal | ext_room_i;

  // The offer, registered: computed in the cycle before from the next state of stage C, the
  // output queue's room, the tag's staleness flag and the external room, so the APLIC's clear
  // logic starts at a flop. a_offer_registered checks it against its definition, eval, a
  // routable source message, the tag's flag and the path's room in the offer's own cycle.
  logic offer_d;
  logic offer_q;
  logic out_room_next;

  always_comb begin : p_offer_next
    out_room_next = (out_count + OutCntW'(send) - OutCntW'(msg_valid_o & out_pop)) <
        OutCntW'(OutDepth);
    offer_d = next_valid_i & next_offerable_i & out_room_next & next_tag_ok_i &
        (next_internal_i | ext_room_next_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_offer_reg
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= offer_d;
    end
  end

  assign offer = offer_q;

  // The re-check reads this cycle's eligibility, exactly as the APLIC's per-source commit does:
  // the source's bit in the offered domain, that domain's IE and DM, and no configuration pulse
  // of the source or the domain in this cycle. The selects are registered one-hot vectors, so
  // the NumSources-wide select is one AND level and an OR tree per domain, in parallel, then a
  // NumDomains-wide AND-OR; its result reaches registers only.
  always_comb begin : p_recheck
    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_eligible[d] = |(msi_pend_i[d] & in_src_onehot_i);
    end
    hit = (src_cfg_wr_valid_i & (src_cfg_wr_src_i == in_src_i)) |
        (|(dom_cfg_wr_i & in_dom_onehot_i));
    eligible = |(in_dom_onehot_i & dom_eligible & dom_ie_i & dom_dm_i);
    still_eligible = in_tag_ok_i & ~hit & eligible;
    commit = offer & eligible & ~hit;
  end

  always_comb begin : p_issue
    send       = commit | (eval & in_gm_i & in_route_ok_i & path);
    defer      = eval & ~in_gm_i & still_eligible & in_route_ok_i & ~path;
    hold       = eval & ~in_gm_i & still_eligible & ~in_route_ok_i;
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

  // Output queue: registered head, so msg_valid_o and msg_o come from registers; its room is
  // registered too (push_ready is "not full"). Messages leave in commit order.
  assign out_pop = msg_o.internal ? msg_int_ready_i : msg_ext_ready_i;

  esk_fifo #(
      .Depth      (OutDepth),
      .data_t     (msg_t),
      .FallThrough(OutFallThrough)
  ) i_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (OutFlush),
      .push_valid_i(send),
      .push_ready_o(out_room),
      .push_data_i (msg_out),
      .pop_valid_o (msg_valid_o),
      .pop_ready_i (out_pop),
      .pop_data_o  (msg_o),
      .count_o     (out_count)
  );

  // The sent notice, registered: the APLIC already cleared the pending bit in the commit cycle.
  logic            sent_valid_q;
  logic [SrcW-1:0] sent_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_sent_ctrl_reg
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
    end else begin
      sent_valid_q <= commit;
    end
  end

  always_ff @(posedge clk_i) begin : p_sent_data_reg
    if (commit) begin
      sent_src_q <= in_src_i;
    end
  end

  assign offer_valid_o      = offer;
  assign offer_src_o        = in_src_i;
  assign offer_src_onehot_o = in_src_onehot_i;
  assign offer_dom_onehot_o = in_dom_onehot_i;
  assign msi_sent_valid_o   = sent_valid_q;
  assign msi_sent_src_o     = sent_src_q;
  assign eval_o             = eval;
  assign send_o             = send;
  assign drop_o             = eval & ~send;
  assign defer_o            = defer;
  assign hold_o             = hold;
  assign gm_refused_o       = gm_refused;
  assign gm_back_o          = gm_back;
  assign gm_leave_o         = eval & in_gm_i & ~gm_back;
  assign out_valid_o        = msg_valid_o;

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

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_issue %m: illegal configuration: %s", CfgError);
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

  // An external message only with a free entry; at the head of the queue it never waits for
  // the router (the AXI master takes every message of a free entry).
  a_ext_needs_entry :
  assert property (send && !internal |-> ext_room_i);
  a_ext_never_waits :
  assert property (msg_valid_o && !msg_o.internal |-> msg_ext_ready_i);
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
  // The registered offer is its definition in its own cycle.
  a_offer_registered :
  assert property (offer_q == (eval & ~in_gm_i & in_route_ok_i & in_tag_ok_i & path));
  // A commit only with an offer; the offer's selects are one-hot when it is valid.
  a_commit_offered :
  assert property (commit |-> offer && !in_gm_i);
  a_offer_onehot :
  assert property (offer |-> $onehot(
      in_src_onehot_i
  ) && $onehot(
      in_dom_onehot_i
  ) && in_src_onehot_i[in_src_i] && !in_src_onehot_i[0]);
  // Valid held and payload stable until ready.
  a_msg_stable :
  assert property (msg_valid_o && !out_pop |=> msg_valid_o && $stable(msg_o));
  // The sent notice follows the commit by one cycle and its message is in the queue then.
  a_sent_after_commit :
  assert property (commit |=> msi_sent_valid_o && msi_sent_src_o == $past(in_src_i) && msg_valid_o);
  a_sent_src_legal :
  assert property (msi_sent_valid_o |-> (msi_sent_src_o != '0) &&
                   (32'(msi_sent_src_o) <= NumSources));
  a_out_count :
  assert property (32'(out_count) <= OutDepth);
  a_known :
  assert property (!$isunknown(
      {in_ready_o, msg_valid_o, msi_sent_valid_o, route_err_valid_o, out_valid_o, offer_valid_o}
  ));
  a_offer_known :
  assert property (offer_valid_o |-> !$isunknown(
      {offer_src_o, offer_src_onehot_o, offer_dom_onehot_o}
  ));
  a_route_err_known :
  assert property (route_err_valid_o |-> !$isunknown(route_err_o));
`endif

endmodule
`default_nettype wire
