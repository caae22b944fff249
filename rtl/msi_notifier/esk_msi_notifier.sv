`default_nettype none
// esk_msi_notifier: MSI notifier, from the APLIC's eligible sources to messages for the router.
// Function: per-domain round-robin scans over msi_pend_i[d] less the masked sources
// (esk_msi_notifier_mask); a round-robin launch over the candidates and the per-domain genmsi
// registers (esk_msi_notifier_gm) to the target read port, with a tag (esk_msi_notifier_tags);
// the launch queue and response join (esk_msi_notifier_queue); address formation and route
// check (esk_msi_notifier_form); the issue stage (esk_msi_notifier_issue). Commit point: the
// issue stage offers a source message that is not stale, routable and has room (msi_offer_*,
// registered one-hot source and domain); it commits where the source is still eligible in its
// domain with IE and DM set and no configuration pulse of it or its domain comes in that cycle.
// The APLIC clears the pending bit from the offer itself; msg_valid_o and msi_sent_valid_o rise
// in the next cycle. Internal messages keep their tag until msg_done_i; external ones hold an
// external entry (esk_msi_notifier_ext) until the AXI master's B or retirement.
// Latency: msi_pend_i rising in F4: summary F4, candidate F5, target read F6, address F7, check
// F8, offer and commit F9, msg_valid_o F10, when idle and target reads answer next cycle.
// Handshakes: tgt_rd, msg (one ready per path) and genmsi valid/ready; target responses,
// msg_done_i, ext_cpl and ext_to valid only. Every output is from registers; clk_req_o is the
// registered need, and the block adds its inputs' registered valids (unit page "Clock request").
module esk_msi_notifier #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               tgt_rd_req_t = logic,
    parameter  type               tgt_rd_rsp_t = logic,
    parameter  type               genmsi_req_t = logic,
    parameter  type               msg_t        = logic,
    parameter  type               msi_err_t    = logic,
    parameter  type               route_err_t  = logic,
    // Derived, do not override.
    localparam int unsigned       NumSources   = Cfg.NumSources,
    localparam int unsigned       NumDomains   = Cfg.NumDomains,
    localparam int unsigned       MsiInFlight  = Cfg.MsiInFlight,
    localparam int unsigned       SrcW         = esk_pkg::src_w(Cfg),
    localparam int unsigned       TagW         = esk_pkg::msi_tag_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // APLIC: eligible sources per domain, registered
    input logic [NumSources:0] msi_pend_i[NumDomains],
    // APLIC: target reads
    output tgt_rd_req_t tgt_rd_req_o,
    output logic tgt_rd_valid_o,
    input logic tgt_rd_ready_i,
    input tgt_rd_rsp_t tgt_rd_rsp_i,
    input logic tgt_rd_rsp_valid_i,
    // APLIC: address configuration, domain IE and DM, configuration-change pulses
    input esk_pkg::msi_addr_cfg_t msi_addr_cfg_i,
    input logic [NumDomains-1:0] dom_ie_i,
    input logic [NumDomains-1:0] dom_dm_i,
    input logic src_cfg_wr_valid_i,
    input logic [SrcW-1:0] src_cfg_wr_src_i,
    input logic [NumDomains-1:0] dom_cfg_wr_i,
    // APLIC: genmsi
    input genmsi_req_t genmsi_req_i,
    input logic genmsi_valid_i,
    output logic genmsi_ready_o,
    output logic [NumDomains-1:0] genmsi_done_o,
    // APLIC: the issue stage's offer (the commit point): the APLIC clears the pending bit of
    // the offered source where it is still eligible in the offered domain
    output logic msi_offer_valid_o,
    output logic [SrcW-1:0] msi_offer_src_o,
    output logic [NumSources:0] msi_offer_src_onehot_o,
    output logic [NumDomains-1:0] msi_offer_dom_onehot_o,
    // APLIC: the source whose message committed in the previous cycle (registered notice)
    output logic msi_sent_valid_o,
    output logic [SrcW-1:0] msi_sent_src_o,
    // Router: messages and their completion; one ready per path
    output msg_t msg_o,
    output logic msg_valid_o,
    input logic msg_int_ready_i,
    input logic msg_ext_ready_i,
    input logic [MsiInFlight-1:0] msg_done_i,  // bit t: internal message tagged t committed
    // AXI master: B of the external message tagged ext_cpl_tag_i, and its timeout report
    input logic ext_cpl_valid_i,
    input logic [TagW-1:0] ext_cpl_tag_i,
    input logic [1:0] ext_cpl_resp_i,
    input logic ext_to_valid_i,
    input logic [TagW-1:0] ext_to_tag_i,
    // AXI master: per write slot, both AXI IDs held by retired writes (registered)
    input logic [Cfg.AxiMstOutstanding-1:0] ext_blocked_i,
    // Control and status page: error and route records (one-cycle pulses)
    output logic msi_err_valid_o,
    output msi_err_t msi_err_o,
    output logic route_err_valid_o,
    output route_err_t route_err_o,
    // APLIC: re-pend a source of domain msi_repend_dom_o whose external MSI write failed
    output logic msi_repend_valid_o,
    output logic [SrcW-1:0] msi_repend_src_o,
    output logic [esk_pkg::dom_w(Cfg)-1:0] msi_repend_dom_o,
    // Power controller
    output logic clk_req_o,  // registered: the notifier's state needs its clock in this cycle
    output logic idle_o  // nothing in the pipeline or in flight
);

  localparam int unsigned DomW = esk_pkg::dom_w(Cfg);
  localparam int unsigned HartIndexW = esk_pkg::HartIndexW;
  localparam int unsigned GuestIndexW = esk_pkg::GuestIndexW;
  localparam int unsigned EiidW = esk_pkg::EiidW;

  // ---------------------------------------------------------------------------------------------
  // Configuration-change pulses of the previous cycle (a summary used in this cycle was built
  // from last cycle's eligibility)
  // ---------------------------------------------------------------------------------------------
  logic                  prev_src_valid_q;
  logic [      SrcW-1:0] prev_src_q;
  logic [NumDomains-1:0] prev_dom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_prev_ctrl_reg
    if (!rst_ni) begin
      prev_src_valid_q <= 1'b0;
      prev_dom_q       <= '0;
    end else begin
      prev_src_valid_q <= src_cfg_wr_valid_i;
      prev_dom_q       <= dom_cfg_wr_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_prev_src_reg
    if (src_cfg_wr_valid_i) begin
      prev_src_q <= src_cfg_wr_src_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Scan mask and per-domain scans
  // ---------------------------------------------------------------------------------------------
  logic [  NumSources:0]           scan_mask;
  logic [  NumSources:0]           busy;
  logic [  NumSources:0]           held;
  logic                            release_due;
  logic [NumDomains-1:0]           cand_valid;
  logic [NumDomains-1:0][SrcW-1:0] cand_src;
  logic [NumDomains-1:0]           cand_ok;
  logic [NumDomains-1:0]           cand_take;
  logic [NumDomains-1:0]           cand_lock;
  logic [NumDomains-1:0]           scan_any;
  logic [NumDomains-1:0]           scan_choose;
  logic [NumDomains-1:0][SrcW-1:0] scan_choose_src;
  logic [NumDomains-1:0]           scan_drop;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_scan
    esk_msi_notifier_scan #(
        .Cfg(Cfg)
    ) i_scan (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .pend_i              (msi_pend_i[d]),
        .mask_i              (scan_mask),
        .hit_src_valid_i     (src_cfg_wr_valid_i),
        .hit_src_i           (src_cfg_wr_src_i),
        .hit_dom_i           (dom_cfg_wr_i[d]),
        .hit_prev_src_valid_i(prev_src_valid_q),
        .hit_prev_src_i      (prev_src_q),
        .hit_prev_dom_i      (prev_dom_q[d]),
        .cand_valid_o        (cand_valid[d]),
        .cand_src_o          (cand_src[d]),
        .cand_ok_o           (cand_ok[d]),
        .take_i              (cand_take[d]),
        .lock_i              (cand_lock[d]),
        .choose_o            (scan_choose[d]),
        .choose_src_o        (scan_choose_src[d]),
        .drop_o              (scan_drop[d]),
        .any_o               (scan_any[d])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // genmsi holding registers, one per domain (esk_msi_notifier_gm): an external genmsi that
  // finds no free external entry waits in its own domain's register, so it holds neither
  // internal genmsi nor other domains' genmsi.
  // ---------------------------------------------------------------------------------------------
  logic                   gm_launch_req;
  logic [       DomW-1:0] gm_launch_dom;
  logic [ HartIndexW-1:0] gm_launch_hart_index;
  logic [      EiidW-1:0] gm_launch_eiid;
  logic                   gm_launch;
  logic                   gm_back;  // the issue stage returns the genmsi: no free external entry
  logic                   gm_leave;  // the issue stage issues or refuses the genmsi
  logic [ NumDomains-1:0] gm_in_pipe;
  logic                   gm_idle;
  logic                   ext_room;


  // ---------------------------------------------------------------------------------------------
  // Launch (esk_msi_notifier_launch): round robin over the candidates and genmsi, target read,
  // tag allocation, launch queue and response join for the address stage
  // ---------------------------------------------------------------------------------------------
  logic                   tag_free_valid;
  logic                   tag_free_next;
  logic [       TagW-1:0] tag_free;
  logic                   launch;
  logic                   launch_gm;
  logic [       DomW-1:0] launch_dom;
  logic [       SrcW-1:0] launch_src;
  logic                   launch_ok;
  logic                   form_in_valid;
  logic                   form_in_ready;
  logic                   form_gm;
  logic [       DomW-1:0] form_dom;
  logic [       SrcW-1:0] form_src;
  logic [       TagW-1:0] form_tag;
  logic [ HartIndexW-1:0] form_hart_index;
  logic [GuestIndexW-1:0] form_guest;
  logic [      EiidW-1:0] form_eiid;

  esk_msi_notifier_launch #(
      .Cfg         (Cfg),
      .tgt_rd_req_t(tgt_rd_req_t),
      .tgt_rd_rsp_t(tgt_rd_rsp_t)
  ) i_launch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cand_valid_i      (cand_valid),
      .cand_src_i        (cand_src),
      .cand_ok_i         (cand_ok),
      .cand_take_o       (cand_take),
      .cand_lock_o       (cand_lock),
      .gm_req_i          (gm_launch_req),
      .gm_dom_i          (gm_launch_dom),
      .gm_hart_index_i   (gm_launch_hart_index),
      .gm_eiid_i         (gm_launch_eiid),
      .gm_launch_o       (gm_launch),
      .tag_free_valid_i  (tag_free_valid),
      .tag_free_i        (tag_free),
      .tag_free_next_i   (tag_free_next),
      .alloc_o           (launch),
      .alloc_gm_o        (launch_gm),
      .alloc_dom_o       (launch_dom),
      .alloc_src_o       (launch_src),
      .alloc_ok_o        (launch_ok),
      .tgt_rd_req_o      (tgt_rd_req_o),
      .tgt_rd_valid_o    (tgt_rd_valid_o),
      .tgt_rd_ready_i    (tgt_rd_ready_i),
      .tgt_rd_rsp_i      (tgt_rd_rsp_i),
      .tgt_rd_rsp_valid_i(tgt_rd_rsp_valid_i),
      .out_valid_o       (form_in_valid),
      .out_ready_i       (form_in_ready),
      .out_gm_o          (form_gm),
      .out_dom_o         (form_dom),
      .out_src_o         (form_src),
      .out_tag_o         (form_tag),
      .out_hart_index_o  (form_hart_index),
      .out_guest_o       (form_guest),
      .out_eiid_o        (form_eiid)
  );

  logic                  iss_valid;
  logic                  iss_ready;
  msg_t                  iss_msg;
  logic                  iss_route_ok;
  logic                  iss_gm;
  logic [      DomW-1:0] iss_dom;
  logic [      SrcW-1:0] iss_src;
  logic [  NumSources:0] iss_src_onehot;
  logic [NumDomains-1:0] iss_dom_onehot;
  logic                  iss_next_valid;
  logic                  iss_next_offerable;
  logic                  iss_next_internal;
  logic [      TagW-1:0] iss_next_tag;

  // ---------------------------------------------------------------------------------------------
  // Address formation and route check
  // ---------------------------------------------------------------------------------------------
  esk_msi_notifier_form #(
      .Cfg  (Cfg),
      .msg_t(msg_t)
  ) i_form (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .msi_addr_cfg_i  (msi_addr_cfg_i),
      .in_valid_i      (form_in_valid),
      .in_ready_o      (form_in_ready),
      .in_gm_i         (form_gm),
      .in_dom_i        (form_dom),
      .in_src_i        (form_src),
      .in_tag_i        (form_tag),
      .in_hart_index_i (form_hart_index),
      .in_guest_i      (form_guest),
      .in_eiid_i       (form_eiid),
      .out_valid_o     (iss_valid),
      .out_ready_i     (iss_ready),
      .out_msg_o       (iss_msg),
      .out_route_ok_o  (iss_route_ok),
      .out_gm_o        (iss_gm),
      .out_dom_o       (iss_dom),
      .out_src_o       (iss_src),
      .out_src_onehot_o(iss_src_onehot),
      .out_dom_onehot_o(iss_dom_onehot),
      .next_valid_o    (iss_next_valid),
      .next_offerable_o(iss_next_offerable),
      .next_internal_o (iss_next_internal),
      .next_tag_o      (iss_next_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Issue stage (esk_msi_notifier_issue): offer, re-check, commit, output queue, route record
  // ---------------------------------------------------------------------------------------------
  logic [MsiInFlight-1:0]           tag_ok;
  logic [MsiInFlight-1:0]           tag_ok_next;
  logic                             ext_room_next;
  logic [MsiInFlight-1:0]           tag_in_use;
  logic [MsiInFlight-1:0]           tag_live;
  logic [MsiInFlight-1:0][SrcW-1:0] tag_src;
  logic                             out_valid_q;
  logic                             iss_eval;
  logic                             iss_int;
  logic                             iss_send;
  logic                             iss_drop;
  logic                             iss_defer;
  logic                             hold_event;
  logic                             gm_refused;
  logic [       TagW-1:0]           iss_tag;
  logic [       TagW-1:0]           ext_free_tag;
  logic                             route_err_valid_q;

  assign iss_tag = iss_msg.tag;
  assign iss_int = iss_msg.internal;

  esk_msi_notifier_issue #(
      .Cfg        (Cfg),
      .msg_t      (msg_t),
      .route_err_t(route_err_t)
  ) i_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .in_valid_i        (iss_valid),
      .in_ready_o        (iss_ready),
      .in_msg_i          (iss_msg),
      .in_route_ok_i     (iss_route_ok),
      .in_gm_i           (iss_gm),
      .in_dom_i          (iss_dom),
      .in_src_i          (iss_src),
      .in_src_onehot_i   (iss_src_onehot),
      .in_dom_onehot_i   (iss_dom_onehot),
      .in_tag_ok_i       (tag_ok[iss_tag]),
      .next_valid_i      (iss_next_valid),
      .next_offerable_i  (iss_next_offerable),
      .next_internal_i   (iss_next_internal),
      .next_tag_ok_i     (tag_ok_next[iss_next_tag]),
      .ext_room_next_i   (ext_room_next),
      .msi_pend_i        (msi_pend_i),
      .dom_ie_i          (dom_ie_i),
      .dom_dm_i          (dom_dm_i),
      .src_cfg_wr_valid_i(src_cfg_wr_valid_i),
      .src_cfg_wr_src_i  (src_cfg_wr_src_i),
      .dom_cfg_wr_i      (dom_cfg_wr_i),
      .ext_room_i        (ext_room),
      .ext_free_tag_i    (ext_free_tag),
      .eval_o            (iss_eval),
      .send_o            (iss_send),
      .drop_o            (iss_drop),
      .defer_o           (iss_defer),
      .hold_o            (hold_event),
      .gm_refused_o      (gm_refused),
      .gm_back_o         (gm_back),
      .gm_leave_o        (gm_leave),
      .offer_valid_o     (msi_offer_valid_o),
      .offer_src_o       (msi_offer_src_o),
      .offer_src_onehot_o(msi_offer_src_onehot_o),
      .offer_dom_onehot_o(msi_offer_dom_onehot_o),
      .msi_sent_valid_o  (msi_sent_valid_o),
      .msi_sent_src_o    (msi_sent_src_o),
      .msg_o             (msg_o),
      .msg_valid_o       (msg_valid_o),
      .msg_int_ready_i   (msg_int_ready_i),
      .msg_ext_ready_i   (msg_ext_ready_i),
      .route_err_valid_o (route_err_valid_q),
      .route_err_o       (route_err_o),
      .out_valid_o       (out_valid_q)
  );

  assign route_err_valid_o = route_err_valid_q;

  // genmsi holding registers (their launch signals are declared above).
  esk_msi_notifier_gm #(
      .Cfg         (Cfg),
      .genmsi_req_t(genmsi_req_t)
  ) i_gm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .genmsi_req_i       (genmsi_req_i),
      .genmsi_valid_i     (genmsi_valid_i),
      .genmsi_ready_o     (genmsi_ready_o),
      .launch_req_o       (gm_launch_req),
      .launch_dom_o       (gm_launch_dom),
      .launch_hart_index_o(gm_launch_hart_index),
      .launch_eiid_o      (gm_launch_eiid),
      .launch_i           (gm_launch),
      .gm_back_i          (gm_back),
      .gm_leave_i         (gm_leave),
      .issue_dom_i        (iss_dom),
      .ext_room_i         (ext_room),
      .dom_cfg_wr_i       (dom_cfg_wr_i),
      .in_pipe_o          (gm_in_pipe),
      .idle_o             (gm_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Tags, external entries and genmsi completion
  // ---------------------------------------------------------------------------------------------
  logic [NumDomains-1:0] gm_armed;
  logic [NumDomains-1:0] gm_ext_pending;
  logic                  ext_err_hold_valid;
  logic [      SrcW-1:0] ext_err_hold_src;
  logic                  ext_freed;
  logic                  ext_idle;

  esk_msi_notifier_tags #(
      .Cfg(Cfg)
  ) i_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .free_valid_o      (tag_free_valid),
      .free_tag_o        (tag_free),
      .alloc_i           (launch),
      .alloc_gm_i        (launch_gm),
      .alloc_dom_i       (launch_dom),
      .alloc_src_i       (launch_src),
      .alloc_ok_i        (launch_ok),
      .src_cfg_wr_valid_i(src_cfg_wr_valid_i),
      .src_cfg_wr_src_i  (src_cfg_wr_src_i),
      .dom_cfg_wr_i      (dom_cfg_wr_i),
      .issue_i           (iss_send & iss_int),
      .issue_tag_i       (iss_tag),
      .drop_i            (iss_drop | (iss_send & ~iss_int)),
      .drop_tag_i        (iss_tag),
      .gm_end_i          (gm_leave),
      .gm_end_issued_i   (iss_send & iss_int),
      .gm_end_dom_i      (iss_dom),
      .gm_end_tag_i      (iss_tag),
      .msg_done_i        (msg_done_i),
      .gm_ext_pending_i  (gm_ext_pending),
      .free_next_o       (tag_free_next),
      .ok_o              (tag_ok),
      .ok_next_o         (tag_ok_next),
      .in_use_o          (tag_in_use),
      .live_o            (tag_live),
      .src_o             (tag_src),
      .gm_armed_o        (gm_armed),
      .genmsi_done_o     (genmsi_done_o)
  );

  esk_msi_notifier_ext #(
      .Cfg      (Cfg),
      .msi_err_t(msi_err_t)
  ) i_ext (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .room_o            (ext_room),
      .room_next_o       (ext_room_next),
      .free_tag_o        (ext_free_tag),
      .alloc_i           (iss_send & ~iss_int),
      .alloc_gm_i        (iss_gm),
      .alloc_dom_i       (iss_dom),
      .alloc_src_i       (iss_src),
      .alloc_addr_i      (iss_msg.addr),
      .gm_end_i          (gm_leave),
      .gm_end_dom_i      (iss_dom),
      .gm_pending_o      (gm_ext_pending),
      .src_cfg_wr_valid_i(src_cfg_wr_valid_i),
      .src_cfg_wr_src_i  (src_cfg_wr_src_i),
      .dom_cfg_wr_i      (dom_cfg_wr_i),
      .blocked_i         (ext_blocked_i),
      .cpl_valid_i       (ext_cpl_valid_i),
      .cpl_tag_i         (ext_cpl_tag_i),
      .cpl_resp_i        (ext_cpl_resp_i),
      .to_valid_i        (ext_to_valid_i),
      .to_tag_i          (ext_to_tag_i),
      .msi_err_valid_o   (msi_err_valid_o),
      .msi_err_o         (msi_err_o),
      .msi_repend_valid_o(msi_repend_valid_o),
      .msi_repend_src_o  (msi_repend_src_o),
      .msi_repend_dom_o  (msi_repend_dom_o),
      .err_hold_valid_o  (ext_err_hold_valid),
      .err_hold_src_o    (ext_err_hold_src),
      .freed_o           (ext_freed),
      .idle_o            (ext_idle)
  );

  esk_msi_notifier_mask #(
      .Cfg(Cfg)
  ) i_mask (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .msi_pend_i        (msi_pend_i),
      .src_cfg_wr_valid_i(src_cfg_wr_valid_i),
      .src_cfg_wr_src_i  (src_cfg_wr_src_i),
      .dom_cfg_wr_i      (dom_cfg_wr_i),
      .choose_i          (scan_choose),
      .choose_src_i      (scan_choose_src),
      .drop_i            (scan_drop),
      .cand_src_i        (cand_src),
      .msg_done_i        (msg_done_i),
      .tag_live_i        (tag_live),
      .tag_src_i         (tag_src),
      .iss_src_onehot_i  (iss_src_onehot),
      .iss_release_i     ((iss_drop | (iss_send & ~iss_int)) & ~iss_gm),
      .iss_hold_i        (hold_event),
      .iss_defer_i       (iss_defer),
      .err_hold_valid_i  (ext_err_hold_valid),
      .err_hold_src_i    (ext_err_hold_src),
      .ext_freed_i       (ext_freed),
      .ext_room_i        (ext_room),
      .mask_o            (scan_mask),
      .busy_o            (busy),
      .held_o            (held),
      .release_due_o     (release_due)
  );

  // Idle: no candidate, no tag in use, no genmsi waiting or completing, no external entry or
  // record, no message waiting for the router, and no eligible source in the last summary.
  assign idle_o = ~|cand_valid & ~|tag_in_use & gm_idle & ~|gm_armed &
      ~|scan_any & ext_idle & ~out_valid_q & ~route_err_valid_q;

  // Clock request. The notifier needs its clock while any state is not idle, for an eligible
  // source, a held or deferred source whose release the next edge may take, an input valid or
  // pulse of this cycle, and a pulse of the previous cycle (the address configuration copy and
  // the scans' staleness use it): that is busy_d. clk_req_o is busy_d registered, so no input
  // reaches it in the same cycle. Work present in cycle t was present in t - 1 or arrived in
  // t - 1, so busy_q covers it; the clock runs one cycle longer than the work. New work that
  // arrives while the notifier is idle opens the gate in its own cycle through terms the block
  // adds from registers of the senders (unit page, section "Clock request"): the APLIC's
  // registered any-eligible flags, its genmsi and src_cfg_wr registers, its idle level in place
  // of dom_cfg_wr_i, and the completion registers of the router and the AXI master.
  logic any_msi_pend;
  logic busy_d;
  logic busy_q;

  always_comb begin : p_clk_req
    any_msi_pend = 1'b0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      any_msi_pend = any_msi_pend | (|msi_pend_i[d]);
    end
    busy_d = ~idle_o | any_msi_pend | release_due | genmsi_valid_i | src_cfg_wr_valid_i |
        (|dom_cfg_wr_i) | prev_src_valid_q | (|prev_dom_q) | (|msg_done_i) | ext_cpl_valid_i |
        ext_to_valid_i;
  end

  assign clk_req_o = busy_q;

  // The registered clock request; set by reset, so the first cycles after reset are clocked.
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_busy_reg
    if (!rst_ni) begin
      busy_q <= 1'b1;
    end else begin
      busy_q <= busy_d;
    end
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier %m: illegal configuration: %s", CfgError);
    end
    if ($bits(
            tgt_rd_req_o.src
        ) != SrcW || $bits(
            tgt_rd_rsp_i.src
        ) != SrcW || $bits(
            tgt_rd_rsp_i.target
        ) != 32) begin
      $fatal(1, "esk_msi_notifier %m: tgt_rd_req_t/tgt_rd_rsp_t do not match the configuration");
    end
    if ($bits(
            genmsi_req_i.dom
        ) != DomW || $bits(
            genmsi_req_i.hart_index
        ) != HartIndexW || $bits(
            genmsi_req_i.eiid
        ) != EiidW) begin
      $fatal(1, "esk_msi_notifier %m: genmsi_req_t does not match the configuration");
    end
    if ($bits(
            msg_o.tag
        ) != TagW || $bits(
            msg_o.addr
        ) != esk_pkg::AxiAddrW || $bits(
            msg_o.data
        ) != 32) begin
      $fatal(1, "esk_msi_notifier %m: msg_t does not match the configuration");
    end
    if ($bits(route_err_o.src) != SrcW || $bits(route_err_o.dom) != DomW) begin
      $fatal(1, "esk_msi_notifier %m: route_err_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  // Checker of the held set, written from the specification's rules and apart from the mask
  // unit: a source message that is not stale (tag ok, no configuration pulse of its source or
  // domain, eligible in its domain with IE and DM set) that fails the route check in its
  // issue-stage cycle holds its source; the hold ends with a src_cfg_wr of the source, a
  // dom_cfg_wr of a domain in which it is eligible, or a cycle in which it is eligible in no
  // domain.
  logic [NumSources:0] chk_held_d;
  logic [NumSources:0] chk_held_q;
  logic [NumSources:0] chk_pend_any;
  logic [NumSources:0] chk_dom_release;
  logic [NumSources:0] chk_busy;
  logic                chk_iss_elig;
  logic                chk_iss_hit;
  logic                chk_hold;

  always_comb begin : p_chk_hold
    chk_iss_elig = msi_pend_i[iss_dom][iss_src] & dom_ie_i[iss_dom] & dom_dm_i[iss_dom];
    chk_iss_hit = (src_cfg_wr_valid_i & (src_cfg_wr_src_i == iss_src)) | dom_cfg_wr_i[iss_dom];
    chk_hold = iss_eval & ~iss_gm & ~iss_route_ok & tag_ok[iss_tag] & ~chk_iss_hit & chk_iss_elig;
  end

  always_comb begin : p_chk_held_next
    chk_pend_any    = '0;
    chk_dom_release = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      chk_pend_any = chk_pend_any | msi_pend_i[d];
      if (dom_cfg_wr_i[d]) begin
        chk_dom_release = chk_dom_release | msi_pend_i[d];
      end
    end
    chk_held_d = chk_held_q & chk_pend_any & ~chk_dom_release;
    if (src_cfg_wr_valid_i && (32'(src_cfg_wr_src_i) <= NumSources)) begin
      chk_held_d[src_cfg_wr_src_i] = 1'b0;
    end
    if (chk_hold) begin
      chk_held_d[iss_src] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_chk_held_reg
    if (!rst_ni) begin
      chk_held_q <= '0;
    end else begin
      chk_held_q <= chk_held_d;
    end
  end

  // The busy mask as the specification defines it: the domains' candidates and the sources of
  // the tags in use, by comparators (the mask unit keeps it in a register).
  always_comb begin : p_chk_busy
    chk_busy = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (cand_valid[d] && (32'(cand_src[d]) <= NumSources)) begin
        chk_busy[cand_src[d]] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < MsiInFlight; t++) begin
      if (tag_live[t] && (32'(tag_src[t]) <= NumSources)) begin
        chk_busy[tag_src[t]] = 1'b1;
      end
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Tag bounds; no launch without a free tag and queue room.
  a_launch_tag_free :
  assert property (launch |-> tag_free_valid && !tag_in_use[tag_free]);
  a_done_in_use :
  assert property ((msg_done_i & ~tag_in_use) == '0);
  // The tag split: an internal message carries a notifier tag in use (an external one carries
  // its external entry).
  a_int_tag_in_use :
  assert property (msg_valid_o && msg_o.internal |->
                   32'(msg_o.tag) < MsiInFlight && tag_in_use[msg_o.tag]);
  // Handshakes: valid held and payload stable until ready (genmsi checks the APLIC; tgt_rd is
  // checked in the launch stage, msg in the issue stage).
  a_genmsi_stable :
  assert property (genmsi_valid_i && !genmsi_ready_o |=> genmsi_valid_i && $stable(genmsi_req_i));
  // The sent notice names a legal source.
  a_sent_src_legal :
  assert property (msi_sent_valid_o |-> (msi_sent_src_o != '0) &&
                   (32'(msi_sent_src_o) <= NumSources));
  // A held source is never sent, and a source is never held and in the pipeline at once.
  a_held_not_sent :
  assert property (msi_sent_valid_o |-> !held[msi_sent_src_o]);
  a_held_not_busy :
  assert property ((held & busy) == '0);
  // The registered busy mask is the candidates and tags.
  a_busy_as_specified :
  assert property (busy == chk_busy);
  // The held set is the specification's, and a held source is never read again without a
  // release between.
  a_held_as_specified :
  assert property (held == chk_held_q);
  a_tgt_rd_not_held :
  assert property (tgt_rd_valid_o |-> !chk_held_q[tgt_rd_req_o.src]);
  // A refused genmsi leaves the pipeline (it is not retried).
  a_gm_refused_leaves :
  assert property (gm_refused |-> gm_leave && !gm_back);
  // A genmsi at the issue stage belongs to a domain whose genmsi is in the pipeline.
  a_gm_in_pipe :
  assert property (iss_valid && iss_gm |-> gm_in_pipe[iss_dom]);
  // Clock request: the request the block builds (this unit's registered need and its inputs'
  // valids; dom_cfg_wr_i stands for the APLIC's busy level, which covers it at the top level)
  // covers every valid-only output and any state.
  logic chk_clk_req;

  assign chk_clk_req = busy_q | any_msi_pend | genmsi_valid_i | src_cfg_wr_valid_i |
      (|dom_cfg_wr_i) | (|msg_done_i) | ext_cpl_valid_i | ext_to_valid_i;

  a_clk_req :
  assert property (!chk_clk_req |-> idle_o && !msg_valid_o && !tgt_rd_valid_o &&
                   !msi_offer_valid_o && !msi_sent_valid_o && genmsi_done_o == '0 &&
                   !msi_err_valid_o && !route_err_valid_o && !msi_repend_valid_o);
  // The registered request covers the previous cycle's full condition, and a target response
  // comes only while the registered request is high.
  a_clk_req_busy :
  assert property (busy_d |=> clk_req_o);
  a_clk_req_rsp :
  assert property (tgt_rd_rsp_valid_i |-> clk_req_o);
  // Known outputs after reset; payloads known while valid.
  a_known :
  assert property (!$isunknown(
      {
        tgt_rd_valid_o,
        genmsi_ready_o,
        genmsi_done_o,
        msi_offer_valid_o,
        msi_sent_valid_o,
        msg_valid_o,
        idle_o,
        clk_req_o,
        msi_err_valid_o,
        route_err_valid_o,
        msi_repend_valid_o
      }
  ));
  a_tgt_rd_known :
  assert property (tgt_rd_valid_o |-> !$isunknown(tgt_rd_req_o));
  a_msg_known :
  assert property (msg_valid_o |-> !$isunknown(msg_o));
  a_sent_known :
  assert property (msi_sent_valid_o |-> !$isunknown(msi_sent_src_o));
`endif

endmodule
`default_nettype wire
