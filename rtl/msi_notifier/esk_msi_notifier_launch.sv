`default_nettype none
// esk_msi_notifier_launch: the MSI notifier's launch stage, from the domains' candidates and the
// genmsi registers to the address stage.
// Function: a round robin (esk_rr_arb) over the domains' candidates that are not stale and the
// genmsi requester, one launch per cycle, under the registered launch room (a free tag and
// room in the launch queue, computed in the previous cycle from the next state of the tags and
// the queue, so the tag state does not reach the target read port in the same cycle). A source
// candidate presents its target read; a genmsi needs none. A read presented and not accepted
// is locked: the arbiter then sees only that requester, so valid and payload hold until ready.
// A launch takes the lowest free tag (alloc_*) and enters the launch queue, whose head is
// joined with its target response for the address stage (esk_msi_notifier_queue).
// Latency: a candidate registered in cycle t is launched in t (room and read port ready); its
// response, in t + 1, reaches the address stage in t + 1.
// Handshakes: tgt_rd valid/ready (valid and payload held until ready); cand_take_o and
// gm_launch_o only for a valid requester; out valid/ready to the address stage.
module esk_msi_notifier_launch #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               tgt_rd_req_t = logic,
    parameter  type               tgt_rd_rsp_t = logic,
    // Derived, do not override.
    localparam int unsigned       NumSources   = Cfg.NumSources,
    localparam int unsigned       NumDomains   = Cfg.NumDomains,
    localparam int unsigned       SrcW         = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW         = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW         = esk_pkg::msi_tag_w(Cfg)
) (
    input logic clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Scans: the domains' candidates, taken or locked by the launch
    input logic [NumDomains-1:0] cand_valid_i,
    input logic [NumDomains-1:0][SrcW-1:0] cand_src_i,
    input logic [NumDomains-1:0] cand_ok_i,
    output logic [NumDomains-1:0] cand_take_o,
    output logic [NumDomains-1:0] cand_lock_o,
    // genmsi registers: the offered genmsi and its launch
    input logic gm_req_i,
    input logic [DomW-1:0] gm_dom_i,
    input logic [esk_pkg::HartIndexW-1:0] gm_hart_index_i,
    input logic [esk_pkg::EiidW-1:0] gm_eiid_i,
    output logic gm_launch_o,
    // Tags: the lowest free tag, and whether one is free in the next cycle; the allocation
    input logic tag_free_valid_i,
    input logic [TagW-1:0] tag_free_i,
    input logic tag_free_next_i,
    output logic alloc_o,
    output logic alloc_gm_o,
    output logic [DomW-1:0] alloc_dom_o,
    output logic [SrcW-1:0] alloc_src_o,
    output logic alloc_ok_o,  // the launched candidate is not stale (always for a genmsi)
    // APLIC: target reads and their responses, in order
    output tgt_rd_req_t tgt_rd_req_o,
    output logic tgt_rd_valid_o,
    input logic tgt_rd_ready_i,
    input tgt_rd_rsp_t tgt_rd_rsp_i,
    input logic tgt_rd_rsp_valid_i,
    // Address stage: the launched message joined with its target
    output logic out_valid_o,
    input logic out_ready_i,
    output logic out_gm_o,
    output logic [DomW-1:0] out_dom_o,
    output logic [SrcW-1:0] out_src_o,
    output logic [TagW-1:0] out_tag_o,
    output logic [esk_pkg::HartIndexW-1:0] out_hart_index_o,
    output logic [esk_pkg::GuestIndexW-1:0] out_guest_o,
    output logic [esk_pkg::EiidW-1:0] out_eiid_o
);

  localparam int unsigned HartIndexW = esk_pkg::HartIndexW;
  localparam int unsigned EiidW = esk_pkg::EiidW;
  // Launch requesters: the domains' candidates, then genmsi.
  localparam int unsigned NumReq = NumDomains + 1;
  localparam int unsigned ReqW = esk_pkg::bits_for(NumReq);
  localparam int unsigned GmReq = NumDomains;
  // Launched messages awaiting their target (launch to address stage). Two entries keep one
  // launch per cycle when the APLIC answers in the next cycle.
  localparam int unsigned CtxDepth = 2;
  localparam int unsigned CtxCntW = $clog2(CtxDepth + 1);

  // A launched message.
  typedef struct packed {
    logic                  gm;
    logic [DomW-1:0]       dom;
    logic [SrcW-1:0]       src;
    logic [TagW-1:0]       tag;
    logic [HartIndexW-1:0] gm_hart_index;
    logic [EiidW-1:0]      gm_eiid;
  } ctx_t;

  // ---------------------------------------------------------------------------------------------
  // Launch: round robin over the domains' candidates and genmsi, one per cycle. Room (a free tag
  // and room in the launch queue) is registered from the next state of the tags and the queue,
  // so the tag state does not reach the target read port in the same cycle. A target read
  // presented and not accepted is locked: the arbiter then sees only that requester, so valid
  // and payload hold until ready.
  // ---------------------------------------------------------------------------------------------
  logic               ctx_push_ready;
  logic [CtxCntW-1:0] ctx_count;
  logic [CtxCntW-1:0] ctx_count_next;
  logic               room_d;
  logic               room_q;
  logic [ NumReq-1:0] launch_req;
  logic [ NumReq-1:0] arb_req;
  logic [ NumReq-1:0] arb_gnt;
  logic [   ReqW-1:0] arb_gnt_idx;
  logic               arb_gnt_valid;
  logic               launch;
  logic               gnt_gm;
  logic               lock_d;
  logic               lock_q;
  logic [   ReqW-1:0] lock_idx_d;
  logic [   ReqW-1:0] lock_idx_q;
  logic [   DomW-1:0] gnt_dom;
  ctx_t               ctx_push;

  always_comb begin : p_launch_req
    for (int unsigned d = 0; d < NumDomains; d++) begin
      launch_req[d] = cand_valid_i[d] & cand_ok_i[d];
    end
    launch_req[GmReq] = gm_req_i;
    arb_req           = room_q ? launch_req : '0;
    if (lock_q) begin
      arb_req             = '0;
      arb_req[lock_idx_q] = 1'b1;
    end
  end

  esk_rr_arb #(
      .N(NumReq)
  ) i_launch_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (arb_req),
      .ack_i      (launch),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (arb_gnt_idx),
      .gnt_valid_o(arb_gnt_valid)
  );

  assign gnt_gm         = arb_gnt[GmReq];
  assign gnt_dom        = DomW'(arb_gnt_idx);
  assign tgt_rd_valid_o = arb_gnt_valid & ~gnt_gm;
  assign launch         = arb_gnt_valid & (gnt_gm | tgt_rd_ready_i);
  assign gm_launch_o    = launch & gnt_gm;
  assign cand_take_o    = launch ? arb_gnt[NumDomains-1:0] : '0;
  assign cand_lock_o    = lock_q ? arb_gnt[NumDomains-1:0] : '0;

  always_comb begin : p_lock_next
    lock_d     = tgt_rd_valid_o & ~tgt_rd_ready_i;
    lock_idx_d = arb_gnt_idx;
  end

  // Room next cycle: a tag free after this cycle's take, release and dones, and the launch
  // queue below its depth after this cycle's push and pop.
  always_comb begin : p_room_next
    ctx_count_next = ctx_count + CtxCntW'(launch) - CtxCntW'(out_valid_o & out_ready_i);
    room_d         = tag_free_next_i & (ctx_count_next < CtxCntW'(CtxDepth));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_lock_reg
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_idx_q <= '0;
      room_q     <= 1'b0;
    end else begin
      lock_q     <= lock_d;
      lock_idx_q <= lock_idx_d;
      room_q     <= room_d;
    end
  end

  always_comb begin : p_tgt_rd_req
    tgt_rd_req_o     = '0;
    tgt_rd_req_o.src = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (arb_gnt[d]) begin
        tgt_rd_req_o.src = cand_src_i[d];
      end
    end
  end

  always_comb begin : p_ctx_push
    ctx_push               = '0;
    ctx_push.gm            = gnt_gm;
    ctx_push.dom           = gnt_gm ? gm_dom_i : gnt_dom;
    ctx_push.src           = gnt_gm ? '0 : tgt_rd_req_o.src;
    ctx_push.tag           = tag_free_i;
    ctx_push.gm_hart_index = gm_hart_index_i;
    ctx_push.gm_eiid       = gm_eiid_i;
  end


  assign alloc_o     = launch;
  assign alloc_gm_o  = ctx_push.gm;
  assign alloc_dom_o = ctx_push.dom;
  assign alloc_src_o = ctx_push.src;
  assign alloc_ok_o  = gnt_gm | cand_ok_i[gnt_dom];

  // ---------------------------------------------------------------------------------------------
  // Launch queue and target responses (esk_msi_notifier_queue), joined for the address stage
  // ---------------------------------------------------------------------------------------------
  esk_msi_notifier_queue #(
      .Cfg         (Cfg),
      .ctx_t       (ctx_t),
      .tgt_rd_rsp_t(tgt_rd_rsp_t),
      .Depth       (CtxDepth)
  ) i_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (launch),
      .push_ready_o    (ctx_push_ready),
      .push_i          (ctx_push),
      .count_o         (ctx_count),
      .rsp_i           (tgt_rd_rsp_i),
      .rsp_valid_i     (tgt_rd_rsp_valid_i),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_gm_o        (out_gm_o),
      .out_dom_o       (out_dom_o),
      .out_src_o       (out_src_o),
      .out_tag_o       (out_tag_o),
      .out_hart_index_o(out_hart_index_o),
      .out_guest_o     (out_guest_o),
      .out_eiid_o      (out_eiid_o)
  );

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_launch %m: illegal configuration: %s", CfgError);
    end
    if ($bits(tgt_rd_req_o.src) != SrcW) begin
      $fatal(1, "esk_msi_notifier_launch %m: tgt_rd_req_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // No launch without a free tag and queue room; the registered room matches them.
  a_launch_needs_room :
  assert property (launch |-> tag_free_valid_i && ctx_push_ready);
  a_room_as_next :
  assert property (room_q |-> tag_free_valid_i && ctx_push_ready);
  // Handshake: valid held and payload stable until ready.
  a_tgt_rd_stable :
  assert property (tgt_rd_valid_o && !tgt_rd_ready_i |=> tgt_rd_valid_o && $stable(tgt_rd_req_o));
  // One-hot grants and takes; a locked read keeps its room; only valid requesters launch.
  a_gnt_onehot0 :
  assert property ($onehot0(arb_gnt));
  a_take_onehot0 :
  assert property ($onehot0(cand_take_o));
  a_take_valid :
  assert property ((cand_take_o & ~cand_valid_i) == '0);
  a_gm_launch_req :
  assert property (gm_launch_o |-> gm_req_i);
  a_lock_room :
  assert property (lock_q |-> room_q && arb_gnt_valid && !gnt_gm);
  a_tgt_rd_src_legal :
  assert property (tgt_rd_valid_o |-> (tgt_rd_req_o.src != '0) &&
                   (32'(tgt_rd_req_o.src) <= NumSources));
  a_known :
  assert property (!$isunknown(
      {tgt_rd_valid_o, gm_launch_o, cand_take_o, cand_lock_o, alloc_o, out_valid_o}
  ));
  a_tgt_rd_known :
  assert property (tgt_rd_valid_o |-> !$isunknown(tgt_rd_req_o));
`endif

endmodule
`default_nettype wire
