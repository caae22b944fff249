`default_nettype none
// esk_msi_notifier_queue: the MSI notifier's launch queue and target-response join.
// Function: every launched message (ctx_t: genmsi flag, domain, source, tag, genmsi hart index
// and EIID) enters a registered launch queue; the APLIC's target responses, which come back in
// launch order, enter a fall-through response queue of the same depth, so they never overflow
// it (a read is launched only with room in the launch queue) and are always taken. The head of
// the launch queue is joined with its response (a genmsi needs none) and offered to the address
// stage with the target's hart index, guest index and EIID (register specification, section
// "target[i]"); a genmsi carries its own hart index and EIID and guest index 0.
// Latency: a response in cycle t is at the output in t (fall-through) when the launch queue's
// head is its message; a launch in t is at the head from t + 1.
// Handshakes: push valid/ready (ready = not full, a register); responses valid only; out
// valid/ready (valid held until ready). count_o is the launch queue's fill level.
module esk_msi_notifier_queue #(
    parameter  esk_pkg::esk_cfg_t Cfg          = esk_pkg::EskCfgTensorArray,
    parameter  type               ctx_t        = logic,
    parameter  type               tgt_rd_rsp_t = logic,
    // Launch queue depth: two keep one launch per cycle when the APLIC answers in the next cycle.
    parameter  int unsigned       Depth        = 2,
    // Derived, do not override.
    localparam int unsigned       CntW         = $clog2(Depth + 1),
    localparam int unsigned       SrcW         = esk_pkg::src_w(Cfg),
    localparam int unsigned       DomW         = esk_pkg::dom_w(Cfg),
    localparam int unsigned       TagW         = esk_pkg::msi_tag_w(Cfg)
) (
    input  logic                                   clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Launch: the launched message
    input  logic                                   push_valid_i,
    output logic                                   push_ready_o,
    input  ctx_t                                   push_i,
    output logic        [                CntW-1:0] count_o,
    // APLIC: target responses, in launch order, always taken
    input  tgt_rd_rsp_t                            rsp_i,
    input  logic                                   rsp_valid_i,
    // Address stage: the joined message
    output logic                                   out_valid_o,
    input  logic                                   out_ready_i,
    output logic                                   out_gm_o,
    output logic        [                DomW-1:0] out_dom_o,
    output logic        [                SrcW-1:0] out_src_o,
    output logic        [                TagW-1:0] out_tag_o,
    output logic        [ esk_pkg::HartIndexW-1:0] out_hart_index_o,
    output logic        [esk_pkg::GuestIndexW-1:0] out_guest_o,
    output logic        [      esk_pkg::EiidW-1:0] out_eiid_o
);

  localparam int unsigned HartIndexW = esk_pkg::HartIndexW;
  localparam int unsigned GuestIndexW = esk_pkg::GuestIndexW;
  localparam int unsigned EiidW = esk_pkg::EiidW;
  // Target register fields (register specification, section "target[i]").
  localparam int unsigned TgtHartLsb = 18;
  localparam int unsigned TgtGuestLsb = 12;
  // The launch queue's head is registered; the response queue falls through, so a response is
  // joined in the cycle it arrives. Neither is ever flushed.
  localparam bit CtxFallThrough = 1'b0;
  localparam bit RspFallThrough = 1'b1;
  localparam logic QueueFlush = 1'b0;

  ctx_t                   ctx_head;
  logic                   ctx_head_valid;
  logic                   ctx_pop;
  logic                   rsp_push_ready;
  logic                   rsp_head_valid;
  logic                   rsp_pop;
  tgt_rd_rsp_t            rsp_head;
  logic        [CntW-1:0] rsp_count;

  esk_fifo #(
      .Depth      (Depth),
      .data_t     (ctx_t),
      .FallThrough(CtxFallThrough)
  ) i_ctx_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_i),
      .pop_valid_o (ctx_head_valid),
      .pop_ready_i (ctx_pop),
      .pop_data_o  (ctx_head),
      .count_o     (count_o)
  );

  esk_fifo #(
      .Depth      (Depth),
      .data_t     (tgt_rd_rsp_t),
      .FallThrough(RspFallThrough)
  ) i_rsp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (QueueFlush),
      .push_valid_i(rsp_valid_i),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp_i),
      .pop_valid_o (rsp_head_valid),
      .pop_ready_i (rsp_pop),
      .pop_data_o  (rsp_head),
      .count_o     (rsp_count)
  );

  // Join: a source message waits for its response; a genmsi passes alone.
  assign out_valid_o = ctx_head_valid & (ctx_head.gm | rsp_head_valid);
  assign ctx_pop     = out_valid_o & out_ready_i;
  assign rsp_pop     = ctx_pop & ~ctx_head.gm;

  always_comb begin : p_out
    out_gm_o         = ctx_head.gm;
    out_dom_o        = ctx_head.dom;
    out_src_o        = ctx_head.src;
    out_tag_o        = ctx_head.tag;
    out_hart_index_o = rsp_head.target[TgtHartLsb+:HartIndexW];
    out_guest_o      = rsp_head.target[TgtGuestLsb+:GuestIndexW];
    out_eiid_o       = rsp_head.target[EiidW-1:0];
    if (ctx_head.gm) begin
      out_hart_index_o = ctx_head.gm_hart_index;
      out_guest_o      = '0;
      out_eiid_o       = ctx_head.gm_eiid;
    end
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_msi_notifier_queue %m: illegal configuration: %s", CfgError);
    end
    if (Depth < 1) begin
      $fatal(1, "esk_msi_notifier_queue %m: Depth must be at least 1");
    end
    if ($bits(rsp_i.src) != SrcW || $bits(rsp_i.target) != 32) begin
      $fatal(1, "esk_msi_notifier_queue %m: tgt_rd_rsp_t does not match the configuration");
    end
  end

`ifndef SYNTHESIS
  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Target responses: never more than the launch queue holds, in launch order.
  a_rsp_room :
  assert property (rsp_valid_i |-> rsp_push_ready);
  a_rsp_order :
  assert property (rsp_pop |-> rsp_head.src == ctx_head.src);
  a_rsp_count :
  assert property (rsp_count <= count_o);
  // Valid held until ready.
  a_out_stable :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o);
  a_known :
  assert property (!$isunknown({push_ready_o, count_o, out_valid_o}));
`endif

endmodule
`default_nettype wire
