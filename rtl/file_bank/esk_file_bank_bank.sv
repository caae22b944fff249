`default_nettype none
// esk_file_bank_bank: one bank of the interrupt file bank: queues, holding registers,
// scheduler and the read-modify-write pipeline (esk_file_bank_rmw) with the bank's RAMs.
// Function: port-0 and port-1 set queues (BankQueueDepth entries, bypassed when empty) and
// one-entry claim, CSR and rescan holding registers feed the scheduler (esk_file_bank_sched),
// which issues at most one operation per cycle into S1 while the bank's port is free. A held
// claim issues first, from the cycle after its capture; no set issues while a claim is held, so
// every set issued after the capture cycle is applied after the claim. A rescan read reaching an
// empty holding register can issue in its own cycle. The CSR holding register stays occupied
// until its operation leaves S2. A CSR response that the top's arbiter does not take in its S3
// cycle waits in a one-entry buffer; no CSR operation issues while the buffer is full.
// Latency: a set pushed into an empty queue is read in the same cycle (S1); its row event and
// done leave two cycles later (S3). A claim captured in cycle t is read at t + 1 (at most one
// eviction slot later); its row event and claim done leave at t + 3. A rescan read
// offered in t is read in t at the earliest, its row event at t + 2. A CSR operation captured in
// t is read at t + 1 at the earliest; its row event, and its CSR response unless another bank's
// response is taken first, leave at t + 3.
// Handshakes: pushes and captures are valid/ready with ready from registers only (queue not
// full, holding register free; claim_ready_o also low while a starvation guard is active); the
// row event, the dones and the CSR response are valid-only; csr_rsp_gnt_i takes the offered
// response in that cycle.
module esk_file_bank_bank #(
    parameter  esk_pkg::esk_cfg_t Cfg            = esk_pkg::EskCfgTensorArray,
    parameter  type               set_req_t      = logic,
    parameter  type               bank_csr_req_t = logic,
    parameter  type               bank_csr_rsp_t = logic,
    parameter  type               claim_req_t    = logic,
    parameter  type               row_evt_t      = logic,
    parameter  type               rescan_req_t   = logic,
    // Derived, do not override.
    // Bits of the sweep's RAM row (esk_file_bank_ram).
    localparam int unsigned       InitW          = $clog2(esk_pkg::bank_ram_rows(Cfg)),
    localparam int unsigned       TagW           = esk_pkg::set_tag_w(Cfg),
    localparam int unsigned       HartW          = esk_pkg::hart_w(Cfg)
) (
    input  logic                      clk_i,
    // Also read by the assertions' disable iff, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Post-reset clear sweep, driven by the top for all banks at once
    input  logic                      init_i,
    input  logic          [InitW-1:0] init_addr_i,
    // Port-0 set queue push
    input  logic                      set0_valid_i,
    output logic                      set0_ready_o,
    input  set_req_t                  set0_req_i,
    // Port-1 set queue push
    input  logic                      set1_valid_i,
    output logic                      set1_ready_o,
    input  set_req_t                  set1_req_i,
    // Claim capture
    input  logic                      claim_valid_i,
    output logic                      claim_ready_o,
    input  claim_req_t                claim_req_i,
    // CSR row operation capture
    input  logic                      csr_valid_i,
    output logic                      csr_ready_o,
    input  bank_csr_req_t             csr_req_i,
    // CSR response, offered to the top's arbiter
    output logic                      csr_rsp_valid_o,
    output bank_csr_rsp_t             csr_rsp_o,
    input  logic                      csr_rsp_gnt_i,
    // Rescan read capture
    input  logic                      rescan_valid_i,
    output logic                      rescan_ready_o,
    input  rescan_req_t               rescan_req_i,
    // Row event of the operation in S3
    output row_evt_t                  row_evt_o,
    output logic                      row_evt_valid_o,
    // Set completion in S3: port and tag
    output logic                      done_valid_o,
    output logic                      done_port_o,
    output logic          [ TagW-1:0] done_tag_o,
    // Claim completion in S3: the claim's row was written; the hart that claimed
    output logic                      claim_done_o,
    output logic          [HartW-1:0] claim_done_hart_o,
    // Nothing queued, held or in flight in this bank
    output logic                      idle_o
);

  localparam int unsigned RowBits = esk_pkg::RowBits;
  localparam int unsigned FileW = esk_pkg::file_w(Cfg);
  localparam int unsigned RowW = esk_pkg::row_w(Cfg);
  localparam int unsigned BitW = $clog2(RowBits);
  localparam int unsigned QueueDepth = Cfg.BankQueueDepth;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  // The starvation guards of the CSR path and of set traffic (architecture specification,
  // "Scheduling rule").
  localparam int unsigned CsrWaitLimit = 32;
  localparam int unsigned SetWaitLimit = 8;

  // ---------------------------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------------------------
  logic                     q0_valid;
  logic                     q0_pop;
  set_req_t                 q0_head;
  logic     [QueueCntW-1:0] q0_count;
  logic                     q1_valid;
  logic                     q1_pop;
  set_req_t                 q1_head;
  logic     [QueueCntW-1:0] q1_count;

  // Bypassed when empty: a push is at the head, and can issue, in its own cycle. The queues are
  // never flushed: a request in them is always applied.
  localparam bit SetQueueBypass = 1'b1;
  logic set_queue_flush;

  assign set_queue_flush = 1'b0;

  esk_fifo #(
      .Depth      (QueueDepth),
      .data_t     (set_req_t),
      .FallThrough(SetQueueBypass)
  ) i_set0_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (set_queue_flush),
      .push_valid_i(set0_valid_i),
      .push_ready_o(set0_ready_o),
      .push_data_i (set0_req_i),
      .pop_valid_o (q0_valid),
      .pop_ready_i (q0_pop),
      .pop_data_o  (q0_head),
      .count_o     (q0_count)
  );

  esk_fifo #(
      .Depth      (QueueDepth),
      .data_t     (set_req_t),
      .FallThrough(SetQueueBypass)
  ) i_set1_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (set_queue_flush),
      .push_valid_i(set1_valid_i),
      .push_ready_o(set1_ready_o),
      .push_data_i (set1_req_i),
      .pop_valid_o (q1_valid),
      .pop_ready_i (q1_pop),
      .pop_data_o  (q1_head),
      .count_o     (q1_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Holding registers and the response buffer
  // ---------------------------------------------------------------------------------------------
  // Claim: held from capture until issued; it issues from the cycle after the capture, when the
  // claim notice leaves, so the notice comes at least two cycles before the claim's row event.
  // Sets issued in the capture cycle are applied before the claim (forwarding from S3 to S2).
  claim_req_t    claim_hold_d;
  claim_req_t    claim_hold_q;
  logic          claim_busy_d;
  logic          claim_busy_q;
  logic          claim_capture;
  logic          guard_active;
  // CSR: busy from capture until the operation leaves S2, pending from capture until issued.
  bank_csr_req_t csr_hold_d;
  bank_csr_req_t csr_hold_q;
  logic          csr_busy_d;
  logic          csr_busy_q;
  logic          csr_pend_d;
  logic          csr_pend_q;
  logic          csr_capture;
  logic          csr_release;
  // Rescan: a read offered while the holding register is empty issues in its own cycle when the
  // scheduler grants it (bypass) and is captured otherwise; busy from capture until issued.
  rescan_req_t   rescan_hold_d;
  rescan_req_t   rescan_hold_q;
  logic          rescan_busy_d;
  logic          rescan_busy_q;
  logic          rescan_offer;
  logic          rescan_capture;
  rescan_req_t   rescan_head;
  // CSR response that lost the top's arbitration in its S3 cycle.
  bank_csr_rsp_t rsp_buf_d;
  bank_csr_rsp_t rsp_buf_q;
  logic          rsp_buf_valid_d;
  logic          rsp_buf_valid_q;
  bank_csr_rsp_t s3_rsp;
  logic          s3_rsp_valid;
  // Scheduler
  logic          slot_free;
  logic          gnt_claim;
  logic          gnt_rescan;
  logic          gnt_set0;
  logic          gnt_set1;
  logic          gnt_csr;
  logic          s1_issue;

  assign claim_ready_o  = ~claim_busy_q & ~guard_active;
  assign claim_capture  = claim_valid_i & claim_ready_o;
  assign csr_ready_o    = ~csr_busy_q;
  assign rescan_ready_o = ~rescan_busy_q;
  assign csr_capture    = csr_valid_i & ~csr_busy_q;
  assign rescan_offer   = rescan_valid_i & ~rescan_busy_q;
  assign rescan_capture = rescan_offer & ~gnt_rescan;
  assign rescan_head    = rescan_busy_q ? rescan_hold_q : rescan_req_i;

  always_comb begin : p_csr_hold_next
    csr_hold_d = csr_hold_q;
    csr_busy_d = csr_busy_q;
    csr_pend_d = csr_pend_q;
    if (csr_capture) begin
      csr_hold_d = csr_req_i;
      csr_busy_d = 1'b1;
      csr_pend_d = 1'b1;
    end else begin
      if (gnt_csr) begin
        csr_pend_d = 1'b0;
      end
      if (csr_release) begin
        csr_busy_d = 1'b0;
      end
    end
  end

  always_comb begin : p_claim_hold_next
    claim_hold_d = claim_hold_q;
    claim_busy_d = claim_busy_q;
    if (claim_capture) begin
      claim_hold_d = claim_req_i;
      claim_busy_d = 1'b1;
    end else if (gnt_claim) begin
      claim_busy_d = 1'b0;
    end
  end

  always_comb begin : p_rescan_hold_next
    rescan_hold_d = rescan_hold_q;
    rescan_busy_d = rescan_busy_q;
    if (rescan_capture) begin
      rescan_hold_d = rescan_req_i;
      rescan_busy_d = 1'b1;
    end else if (gnt_rescan) begin
      rescan_busy_d = 1'b0;
    end
  end

  // A CSR operation issues only while the buffer is empty, and the bank's CSR operations are at
  // least three cycles apart (the holding register is freed after S2), so the buffer is empty
  // whenever a response reaches S3: responses of one bank leave in order.
  always_comb begin : p_rsp_buf_next
    rsp_buf_d       = rsp_buf_q;
    rsp_buf_valid_d = rsp_buf_valid_q;
    if (rsp_buf_valid_q && csr_rsp_gnt_i) begin
      rsp_buf_valid_d = 1'b0;
    end else if (s3_rsp_valid && !csr_rsp_gnt_i) begin
      rsp_buf_d       = s3_rsp;
      rsp_buf_valid_d = 1'b1;
    end
  end

  assign csr_rsp_valid_o = rsp_buf_valid_q | s3_rsp_valid;
  assign csr_rsp_o       = rsp_buf_valid_q ? rsp_buf_q : s3_rsp;

  // ---------------------------------------------------------------------------------------------
  // S1: scheduler and the granted operation
  // ---------------------------------------------------------------------------------------------
  esk_file_bank_sched #(
      .CsrWaitLimit(CsrWaitLimit),
      .SetWaitLimit(SetWaitLimit)
  ) i_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_free_i   (slot_free),
      .claim_valid_i (claim_busy_q),
      .rescan_valid_i(rescan_busy_q | rescan_offer),
      .set0_valid_i  (q0_valid),
      .set1_valid_i  (q1_valid),
      .csr_valid_i   (csr_pend_q),
      .csr_allowed_i (~rsp_buf_valid_q),
      .gnt_claim_o   (gnt_claim),
      .gnt_rescan_o  (gnt_rescan),
      .gnt_set0_o    (gnt_set0),
      .gnt_set1_o    (gnt_set1),
      .gnt_csr_o     (gnt_csr),
      .issue_o       (s1_issue),
      .guard_active_o(guard_active)
  );

  assign q0_pop = gnt_set0;
  assign q1_pop = gnt_set1;

  set_req_t             s1_set;
  logic                 s1_we;
  logic     [HartW-1:0] s1_hart;
  logic     [FileW-1:0] s1_file;
  logic     [ RowW-1:0] s1_row;
  logic     [ BitW-1:0] s1_bit;

  assign s1_set = gnt_set1 ? q1_head : q0_head;

  // Row of the granted operation; a set's or a claim's row is its identity without the bit
  // field.
  always_comb begin : p_s1_select
    s1_we   = 1'b1;
    s1_hart = s1_set.hart;
    s1_file = s1_set.file;
    s1_row  = RowW'(32'(s1_set.id) >> BitW);
    s1_bit  = s1_set.id[BitW-1:0];
    if (gnt_claim) begin
      s1_hart = claim_hold_q.hart;
      s1_file = claim_hold_q.file;
      s1_row  = RowW'(32'(claim_hold_q.id) >> BitW);
      s1_bit  = claim_hold_q.id[BitW-1:0];
    end else if (gnt_rescan) begin
      s1_we   = 1'b0;
      s1_hart = rescan_head.hart;
      s1_file = rescan_head.file;
      s1_row  = rescan_head.row;
    end else if (gnt_csr) begin
      s1_we   = csr_hold_q.func != esk_pkg::BankFuncRead;
      s1_hart = csr_hold_q.hart;
      s1_file = csr_hold_q.file;
      s1_row  = csr_hold_q.row;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S1 read, S2 modify, S3 write back
  // ---------------------------------------------------------------------------------------------
  logic               rmw_busy;
  logic [  HartW-1:0] s3_rsp_hart;
  logic [RowBits-1:0] s3_rsp_rdata;
  // The CSR operand over the row: the XLEN-bit data repeated, the mask from the half enables.
  logic [RowBits-1:0] csr_row_data;
  logic [RowBits-1:0] csr_row_mask;

  assign csr_row_data = {(RowBits / $bits(csr_hold_q.data)) {csr_hold_q.data}};
  assign csr_row_mask = {
    {(RowBits / 2) {csr_hold_q.half_en[1]}}, {(RowBits / 2) {csr_hold_q.half_en[0]}}
  };

  esk_file_bank_rmw #(
      .Cfg      (Cfg),
      .row_evt_t(row_evt_t)
  ) i_rmw (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_i),
      .init_addr_i    (init_addr_i),
      .issue_i        (s1_issue),
      .issue_csr_i    (gnt_csr),
      .issue_claim_i  (gnt_claim),
      .issue_rescan_i (gnt_rescan),
      .issue_we_i     (s1_we),
      .issue_eie_i    (gnt_csr & csr_hold_q.eie),
      .issue_port_i   (gnt_set1),
      .issue_hart_i   (s1_hart),
      .issue_file_i   (s1_file),
      .issue_row_i    (s1_row),
      .issue_bit_i    (s1_bit),
      .issue_tag_i    (s1_set.tag),
      .slot_free_o    (slot_free),
      .csr_in_s2_o    (csr_release),
      .csr_func_i     (csr_hold_q.func),
      .csr_data_i     (csr_row_data),
      .csr_mask_i     (csr_row_mask),
      .row_evt_o      (row_evt_o),
      .row_evt_valid_o(row_evt_valid_o),
      .done_valid_o   (done_valid_o),
      .done_port_o    (done_port_o),
      .done_tag_o     (done_tag_o),
      .claim_done_o   (claim_done_o),
      .rsp_valid_o    (s3_rsp_valid),
      .rsp_hart_o     (s3_rsp_hart),
      .rsp_rdata_o    (s3_rsp_rdata),
      .busy_o         (rmw_busy)
  );

  assign claim_done_hart_o = s3_rsp_hart;

  always_comb begin : p_s3_rsp
    s3_rsp       = '0;
    s3_rsp.hart  = s3_rsp_hart;
    s3_rsp.rdata = s3_rsp_rdata;
  end

  assign idle_o = (q0_count == '0) & (q1_count == '0) & ~claim_busy_q & ~csr_busy_q &
      ~rescan_busy_q & ~rmw_busy & ~rsp_buf_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      claim_busy_q    <= 1'b0;
      csr_busy_q      <= 1'b0;
      csr_pend_q      <= 1'b0;
      rescan_busy_q   <= 1'b0;
      rsp_buf_valid_q <= 1'b0;
    end else begin
      claim_busy_q    <= claim_busy_d;
      csr_busy_q      <= csr_busy_d;
      csr_pend_q      <= csr_pend_d;
      rescan_busy_q   <= rescan_busy_d;
      rsp_buf_valid_q <= rsp_buf_valid_d;
    end
  end

  // Datapath registers: no reset; each holds unless captured (see the _d blocks).
  always_ff @(posedge clk_i) begin : p_data_regs
    claim_hold_q  <= claim_hold_d;
    csr_hold_q    <= csr_hold_d;
    rescan_hold_q <= rescan_hold_d;
    rsp_buf_q     <= rsp_buf_d;
  end

  localparam string CfgError = esk_pkg::cfg_error(Cfg);

  initial begin : p_param_check
    if (CfgError != "") begin
      $fatal(1, "esk_file_bank_bank %m: illegal configuration: %s", CfgError);
    end
    if (RowBits != 64 || ($bits(csr_hold_q.data) != 32 && $bits(csr_hold_q.data) != 64)) begin
      $fatal(1, "esk_file_bank_bank %m: bank_csr_req_t data must be 32 or 64 bits of a 64-bit row");
    end
  end

`ifndef SYNTHESIS
  // Checker state: cycles the pending CSR operation has waited for its grant (saturating).
  logic [7:0] csr_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_csr_age
    if (!rst_ni) begin
      csr_age_q <= '0;
    end else if (!csr_pend_q || gnt_csr) begin
      csr_age_q <= '0;
    end else if (csr_age_q != '1) begin
      csr_age_q <= csr_age_q + 8'd1;
    end
  end

  default clocking cb_assert @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Checker state: cycles the held claim has waited for its grant.
  logic [3:0] claim_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_claim_age
    if (!rst_ni) begin
      claim_age_q <= '0;
    end else if (!claim_busy_q || gnt_claim) begin
      claim_age_q <= '0;
    end else if (claim_age_q != '1) begin
      claim_age_q <= claim_age_q + 4'd1;
    end
  end

  // Claims: captured only when free, not issued in the capture cycle, issued within three cycles
  // of the capture (the capture cycle and at most one eviction slot: an eviction cycle issues
  // nothing, so it is never followed by another), stable while held.
  a_claim_capture_free :
  assert property (claim_capture |-> !claim_busy_q);
  a_claim_not_at_capture :
  assert property (claim_capture |-> !gnt_claim);
  a_claim_grant_held :
  assert property (gnt_claim |-> claim_busy_q);
  a_claim_issue_bounded :
  assert property (32'(claim_age_q) <= 2);
  a_claim_hold_stable :
  assert property (claim_busy_q && !gnt_claim |=> $stable(claim_hold_q));
  a_claim_id_nonzero :
  assert property (claim_valid_i |-> claim_req_i.id != '0);
  if (Cfg.NumIds + 1 < (1 << $bits(claim_req_i.id))) begin : gen_claim_id_range
    a_claim_id_range :
    assert property (claim_valid_i |-> 32'(claim_req_i.id) <= Cfg.NumIds);
  end
  // Holding registers
  a_csr_capture_free :
  assert property (csr_capture |-> !csr_busy_q && !csr_pend_q);
  a_csr_pend_busy :
  assert property (csr_pend_q |-> csr_busy_q);
  a_csr_release_after_issue :
  assert property (csr_release |-> csr_busy_q && !csr_pend_q);
  a_csr_grant_pending :
  assert property (gnt_csr |-> csr_pend_q && !rsp_buf_valid_q);
  a_csr_hold_stable :
  assert property (csr_busy_q && !csr_release |=> $stable(csr_hold_q));
  // The guard makes the operation urgent after CsrWaitLimit cycles; then it waits at most for
  // the response buffer (the top's round-robin over NumBanks banks), a claim already held (no
  // new one is captured while the guard is active) and eviction slots.
  a_csr_wait_bounded :
  assert property (32'(csr_age_q) <= CsrWaitLimit + Cfg.NumBanks + 6);
  // A rescan grant takes the held read, or else the offered one (bypass); an offered read is
  // either issued or captured.
  a_rescan_grant_pending :
  assert property (gnt_rescan |-> rescan_busy_q || rescan_offer);
  a_rescan_offer_taken :
  assert property (rescan_offer |-> gnt_rescan || rescan_capture);
  a_rescan_hold_stable :
  assert property (rescan_busy_q |=> $stable(rescan_hold_q));
  // Queue bounds (the queues check their own pointers)
  a_queue0_in_range :
  assert property (32'(q0_count) <= QueueDepth);
  a_queue1_in_range :
  assert property (32'(q1_count) <= QueueDepth);
  // Response buffer: never overwritten, never taken when empty, stable while it waits.
  a_rsp_buf_no_overflow :
  assert property (!(rsp_buf_valid_q && s3_rsp_valid));
  a_rsp_gnt_needs_valid :
  assert property (csr_rsp_gnt_i |-> csr_rsp_valid_o);
  a_rsp_buf_stable :
  assert property (rsp_buf_valid_q && !csr_rsp_gnt_i |=> rsp_buf_valid_q && $stable(rsp_buf_q));
  // Known outputs after reset, known payloads with their valid.
  a_known_after_reset :
  assert property (!$isunknown(
      {
        set0_ready_o,
        set1_ready_o,
        claim_ready_o,
        csr_ready_o,
        rescan_ready_o,
        row_evt_valid_o,
        done_valid_o,
        claim_done_o,
        csr_rsp_valid_o,
        idle_o
      }
  ));
  a_known_rsp :
  assert property (csr_rsp_valid_o |-> !$isunknown(csr_rsp_o));
`endif

endmodule
`default_nettype wire
